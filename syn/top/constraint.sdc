# Top timing at 533 MHz, times in picoseconds

set clk_period 1876
set io_max [expr {$clk_period * 0.2}]
set io_min 0

create_clock -name core_clock -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# Leave the reset port out of timing, because rst_n is asynchronous to the clock and drives only
# the synchronizer. The synchronizer's output and every unit reset after it are timed as recovery
# and removal.
set_false_path -from [get_ports rst_n]
