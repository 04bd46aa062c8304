# SISO lane at 533 MHz, times in picoseconds

current_design alf_siso_lane

set clk_name core_clock
set clk_period 1876
set io_max [expr {$clk_period * 0.2}]
set io_min 0

create_clock -name $clk_name -period $clk_period [get_ports clk]

# The reset comes from a release stage on the same clock, so it is timed like the other inputs
set_input_delay -max $io_max -clock $clk_name [all_inputs -no_clocks]
set_input_delay -min $io_min -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]
