# Paths between the units of the top, on the synthesized netlist

foreach lib $::env(ALF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ALF_NETLIST)
link_design $::env(ALF_TOP)
read_sdc $::env(ALF_SDC)

# Name the unit of a pin by its top-level instance, or the top for a port or a top-level cell
proc unit_of { pin } {
  if { [regexp {^((g_\w+\[[0-9]+\]\.)?u_\w+)} [get_full_name $pin] -> unit] } {
    return $unit
  }
  return top
}

# Count the cells that a path passes after its startpoint
proc path_levels { path_end } {
  set levels 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" } {
      incr levels
    }
  }
  return [expr { max($levels - 1, 0) }]
}

# Find the units, the hierarchical cells at the top level
set units {}
foreach cell [get_cells *] {
  if { [get_property $cell is_hierarchical] } {
    lappend units $cell
  }
}
puts "timing: [llength $units] units at the top level"

# Keep the worst setup path of every pair of units, from the paths into and out of each unit
set worst [dict create]
foreach cell $units {
  set unit [get_full_name $cell]
  foreach direction {input output} {
    set pins [get_pins -of_objects $cell -filter "direction == $direction"]
    puts "timing: paths through the $direction pins of $unit"
    foreach path_end [find_timing_paths -through $pins -path_delay max -group_path_count 200 \
                        -endpoint_path_count 1 -sort_by_slack] {
      set from [unit_of [get_property $path_end startpoint]]
      set to [unit_of [get_property $path_end endpoint]]
      if { $from == $to || $from == "top" || $to == "top" } {
        continue
      }
      set pair "$from -> $to"
      set slack [get_property $path_end slack]
      if { ![dict exists $worst $pair] || $slack < [lindex [dict get $worst $pair] 0] } {
        dict set worst $pair [list $slack [path_levels $path_end] \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
      }
    }
  }
}

# Write the pairs worst first, then the worst paths of the whole netlist
set rows {}
dict for {pair row} $worst {
  lappend rows [concat [list $pair] $row]
}
set rows [lsort -real -index 1 $rows]

set out [open $::env(ALF_REPORT) w]
if { [llength $rows] == 0 } {
  puts $out "worst_between_units: none"
} else {
  puts $out "worst_between_units: [format %.1f [lindex $rows 0 1]]"
}
foreach row $rows {
  lassign $row pair slack levels start end
  puts $out [format "pair: %-40s slack %8.1f levels %3d from %s to %s" $pair $slack $levels $start $end]
}
sta::redirect_string_begin
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -digits 1
set text [sta::redirect_string_end]
puts $out $text
close $out
puts "timing: report written to $::env(ALF_REPORT)"
