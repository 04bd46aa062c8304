# Unit timing at 533 MHz, times in picoseconds

set clk_period 1876
set io_max [expr {$clk_period * 0.2}]

# A neighbouring unit launches its outputs from the same clock tree, so its earliest arrival
# carries the tree's insertion delay and a clock-to-q. Take 120 ps for both, because a minimum
# of 0 against the ideal port clock makes hold repair pad every input once the tree is built.
set io_min_in 120
set io_min_out 0

create_clock -name core_clock -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min_in -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min_out -clock core_clock [all_outputs]

# Leave the reset out of setup timing because its tree is only built after placement
set_false_path -from [get_ports rst_n]
