# Unit timing at 533 MHz, times in picoseconds

set clk_period 1876
set io_max [expr {$clk_period * 0.2}]

# A neighbouring unit launches its outputs from the same clock tree, so its earliest arrival
# carries the tree's insertion delay and a clock-to-q. Take 120 ps for both, because a minimum
# of 0 against the ideal port clock makes hold repair pad every input once the tree is built.
set io_min_in 120
set io_min_out 0

create_clock -name core_clock -period $clk_period [get_ports clk]

# Time the reset like the other data inputs. A unit's rst_n comes from its release stage, a
# flip-flop on the same clock, so its recovery and removal are checked against these delays.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# A unit on a pin-sized die, with spread-out macros or with box registers right behind its ports
# (ALF_PORT_REF set) grows a clock tree far deeper than 120 ps. Its neighbours hang on the same
# balanced tree, so its port delays count from the clock's arrival at one of its own registers, and
# an input's minimum is a clock-to-q alone. Before the tree is built that arrival is 0, and the
# delays are the ones above.
if {[info exists ::env(ALF_PORT_REF)] && $::env(ALF_PORT_REF) >= 1} {
  set io_min_in 20
  set ref_pin [lindex [all_registers -clock_pins] 0]
  set ref_args [list -reference_pin $ref_pin]
} else {
  set ref_args {}
}
set_input_delay -max $io_max -clock core_clock {*}$ref_args $data_inputs
set_input_delay -min $io_min_in -clock core_clock {*}$ref_args $data_inputs
set_output_delay -max $io_max -clock core_clock {*}$ref_args [all_outputs]
set_output_delay -min $io_min_out -clock core_clock {*}$ref_args [all_outputs]
