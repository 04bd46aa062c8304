# Layout summary after the final report

set report_file $::env(REPORTS_DIR)/alf_pnr.rpt
set block [ord::get_db_block]

# Read slack and area
set setup_wns [sta::worst_slack -scene WC -max]
set setup_tns [sta::total_negative_slack -scene WC -max]
set hold_wns [sta::worst_slack -scene BC -min]
set setup_wns_fast [sta::worst_slack -scene BC -max]
set hold_wns_slow [sta::worst_slack -scene WC -min]
set core_area [ord::get_db_core]
set cells 0
set design_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isFiller] && [$master getType] != "CORE_WELLTAP" } {
    incr cells
    set design_area [expr {$design_area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  }
}
set core_width [ord::dbu_to_microns [$core_area dx]]
set core_height [ord::dbu_to_microns [$core_area dy]]
set utilization [expr {100.0 * $design_area / ($core_width * $core_height)}]

# Write one value per line
set out [open $report_file w]
puts $out "setup_wns_ps: [format %.2f $setup_wns]"
puts $out "setup_tns_ps: [format %.2f $setup_tns]"
puts $out "hold_wns_ps: [format %.2f $hold_wns]"
puts $out "setup_wns_fast_ps: [format %.2f $setup_wns_fast]"
puts $out "hold_wns_slow_ps: [format %.2f $hold_wns_slow]"
puts $out "cells: $cells"
puts $out "area_um2: [format %.1f $design_area]"
puts $out "utilization_pct: [format %.1f $utilization]"
close $out
puts "alf_pnr: wrote $report_file"
