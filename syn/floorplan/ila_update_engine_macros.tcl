# Macros stand in rows of pairs from the bottom of the core up, each pair facing across a
# channel that holds its address and data registers. Every pin of fakeram7_2048x39 is on its
# left edge, so the left macro of a pair is turned to face its partner. Pairs stand back to back
# and rows stand on each other, so no point of a macro is far from a channel where a clock buffer
# can be placed. The read data pins sit at the low end of the pin edge and the unit's ports are at
# the top of the die, so every macro is flipped upside down to bring its read data next to them.
set channel 10.0
set back_gap 1.0
set edge_gap 3.0
set per_row $::env(MACROS_PER_ROW)

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]

set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] eq "fakeram7_2048x39"} {
    lappend names [$inst getName]
    set master [$inst getMaster]
  }
}
set width [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]

set index 0
foreach name [lsort -dictionary $names] {
  set row [expr {$index / $per_row}]
  set slot [expr {$index % $per_row}]
  set pair [expr {$slot / 2}]
  set x [expr {$core_x + $edge_gap + $pair * (2 * $width + $channel + $back_gap)}]
  set orientation R180
  if {$slot % 2} {
    set x [expr {$x + $width + $channel}]
    set orientation MX
  }
  set y [expr {$core_y + $edge_gap + $row * $height}]
  place_macro -macro_name $name -location [list $x $y] -orientation $orientation
  incr index
}
