# Paths between the units of the top, on the synthesized netlist

foreach lib $::env(ALF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ALF_NETLIST)
link_design $::env(ALF_TOP)
read_sdc $::env(ALF_SDC)

# Name the unit of a pin by its top-level instance, or the top for a port or a top-level cell. A
# unit's reset stage (u_sched_reset for u_sched) counts as part of that unit.
proc unit_of { pin } {
  if { [regexp {^((g_\w+\[[0-9]+\]\.)?u_\w+)} [get_full_name $pin] -> unit] } {
    regsub {_reset$} $unit {} unit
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

# Find the units, the hierarchical cells at the top level, apart from the synchronizer and the
# reset stages
set units {}
set stages {}
foreach cell [get_cells *] {
  if { ![get_property $cell is_hierarchical] } {
    continue
  }
  set name [get_full_name $cell]
  if { [regexp {_reset$} $name] } {
    lappend stages $cell
  } elseif { $name != "u_reset_sync" } {
    lappend units $cell
  }
}
puts "timing: [llength $units] units and [llength $stages] reset stages at the top level"

# Keep the worst setup path of every pair of units, from the paths into and out of each unit. Leave
# out each unit's rst_n. Its tree is unbuffered here and is built and timed in the unit's own runs,
# and it would crowd the data paths out of the 200 paths kept per unit.
set worst [dict create]
foreach cell $units {
  set unit [get_full_name $cell]
  foreach direction {input output} {
    set pins {}
    foreach pin [get_pins -of_objects $cell -filter "direction == $direction"] {
      if { ![regexp {/rst_n$} [get_full_name $pin]] } {
        lappend pins $pin
      }
    }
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

# Time the release from the synchronizer to every reset stage
set release none
set release_rows {}
foreach cell $stages {
  set pin [get_pins -of_objects $cell -filter "direction == input && name == rst_n_in"]
  foreach path_end [find_timing_paths -through $pin -path_delay max -path_group asynchronous \
                      -group_path_count 1 -endpoint_path_count 1] {
    set start [get_full_name [get_property $path_end startpoint]]
    if { [$path_end check_role] != "recovery" || ![string match u_reset_sync* $start] } {
      continue
    }
    set slack [get_property $path_end slack]
    lappend release_rows [list [unit_of $pin] $slack $start \
      [get_full_name [get_property $path_end endpoint]]]
    if { $release == "none" || $slack < $release } {
      set release $slack
    }
  }
}
puts "timing: recovery from the synchronizer timed at [llength $release_rows] of [llength $stages] stages"
if { [llength $stages] == 0 || [llength $release_rows] != [llength $stages] } {
  set release none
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
if { $release == "none" } {
  puts $out "worst_reset_release: none"
} else {
  puts $out "worst_reset_release: [format %.1f $release]"
}
foreach row [lsort -real -index 1 $release_rows] {
  lassign $row unit slack start end
  puts $out [format "release: %-24s slack %8.1f from %s to %s" $unit $slack $start $end]
}
foreach row $rows {
  lassign $row pair slack levels start end
  puts $out [format "pair: %-40s slack %8.1f levels %3d from %s to %s" $pair $slack $levels $start $end]
}

# Report the clocked paths only, because the reset trees inside the units are unbuffered here
sta::redirect_string_begin
report_checks -path_delay max -path_group core_clock -group_path_count 10 -endpoint_path_count 1 \
  -digits 1
set text [sta::redirect_string_end]
puts $out $text
close $out
puts "timing: report written to $::env(ALF_REPORT)"
