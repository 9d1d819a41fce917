# Macros go in one or two rows of back-to-back pairs, the first row at the bottom of the die and
# the second at its top. Every pin of fakeram7_2048x39 is on its left edge, so each pair turns
# its pins outward into a channel that it shares with the next pair.
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_width [expr {double([$die dx]) / $microns}]
set die_height [expr {double([$die dy]) / $microns}]
set margin 12.0
set per_row $::env(MACROS_PER_ROW)

set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeram7_2048x39"} {
    lappend names [$inst getName]
    set master [$inst getMaster]
  }
}
set macro_width [expr {double([$master getWidth]) / $microns}]
set macro_height [expr {double([$master getHeight]) / $microns}]
set channel [expr {($die_width - $per_row * $macro_width) / ($per_row / 2 + 1)}]
set row_y [list $margin [expr {$die_height - $margin - $macro_height}]]

set index 0
foreach name [lsort -dictionary $names] {
  set row [expr {$index / $per_row}]
  set slot [expr {$index % $per_row}]
  set pair [expr {$slot / 2}]
  set x [expr {$channel + $pair * (2 * $macro_width + $channel) + ($slot % 2) * $macro_width}]
  set orientation [expr {$slot % 2 ? "MY" : "R0"}]
  place_macro -macro_name $name -location [list $x [lindex $row_y $row]] -orientation $orientation
  incr index
}
