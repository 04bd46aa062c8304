# Timing repair additions for the layout runs, sourced before clock tree synthesis and before global
# route, the two steps that repair hold

# Count the port delays from the flip-flop whose clock arrives at the median of the unit's
# flip-flops, once the tree is built (ALF_PORT_REF 2). The register that the constraints take
# before the tree exists can be a macro or a register at one end of the tree.
proc alf_port_ref_median {} {
  set arrivals {}
  foreach pin [all_registers -clock_pins] {
    if {[string match "DFF*" [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend arrivals [list [get_property $pin arrival_min_rise] $pin]
    }
  }
  if {[llength $arrivals] == 0} {
    error "port_ref: no flip-flop found"
  }
  set arrivals [lsort -real -index 0 $arrivals]
  set mid [lindex $arrivals [expr {[llength $arrivals] / 2}]]
  set ref [lindex $mid 1]
  puts [format "port_ref: %d flip-flops, clock arrival %.1f to %.1f ps, median %.1f ps at %s" \
    [llength $arrivals] [lindex $arrivals 0 0] [lindex $arrivals end 0] [lindex $mid 0] \
    [get_full_name $ref]]

  # The delays of the constraints, counted from the new reference
  set period [get_property [get_clocks core_clock] period]
  set io_max [expr {$period * 0.2}]
  set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
  set_input_delay -max $io_max -clock core_clock -reference_pin $ref $data_inputs
  set_input_delay -min 20 -clock core_clock -reference_pin $ref $data_inputs
  set_output_delay -max $io_max -clock core_clock -reference_pin $ref [all_outputs]
  set_output_delay -min 0 -clock core_clock -reference_pin $ref [all_outputs]
}

# Let hold repair insert more buffers than the flow's default share of the instances
# (ALF_HOLD_BUFFER_PERCENT), and re-reference the port delays before it
if {[info commands alf_repair_timing_helper] eq ""} {
  rename repair_timing_helper alf_repair_timing_helper
}
proc repair_timing_helper {args} {
  if {$::env(ALF_PORT_REF) == 2} {
    alf_port_ref_median
  }
  if {$::env(ALF_HOLD_BUFFER_PERCENT) != 0} {
    lappend args -max_buffer_percent $::env(ALF_HOLD_BUFFER_PERCENT)
  }
  alf_repair_timing_helper {*}$args
}
