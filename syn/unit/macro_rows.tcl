# Place the RAM macros in rows from the lower-left corner of the core

set block [ord::get_db_block]
set core [$block getCoreArea]
set left [ord::dbu_to_microns [$core xMin]]
set right [ord::dbu_to_microns [$core xMax]]
# Leave 4 um between macros unless the unit asks for wider channels
set gap 4.0
if { [info exists ::env(MACRO_ROW_GAP)] && $::env(MACRO_ROW_GAP) ne "" } {
  set gap $::env(MACRO_ROW_GAP)
}
set x $left
set y [expr { [ord::dbu_to_microns [$core yMin]] + $gap }]
set row_height 0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]

  # Start a new row when the macro does not fit
  if { $x + $gap + $width > $right } {
    set x $left
    set y [expr { $y + $row_height + $gap }]
    set row_height 0.0
  }
  set x [expr { $x + $gap }]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set x [expr { $x + $width }]
  set row_height [expr { max($row_height, $height) }]
}
