# Bank network timing at 533 MHz

current_design alf_bank_net

set clk_period 1876
set io_max_pct 0.20
set io_min_pct 0.02

create_clock -name core_clock -period $clk_period [get_ports clk]

# Apply delays on every port but the clock
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock core_clock -max [expr {$clk_period * $io_max_pct}] $data_inputs
set_input_delay -clock core_clock -min [expr {$clk_period * $io_min_pct}] $data_inputs
set_output_delay -clock core_clock -max [expr {$clk_period * $io_max_pct}] [all_outputs]
set_output_delay -clock core_clock -min [expr {$clk_period * $io_min_pct}] [all_outputs]
