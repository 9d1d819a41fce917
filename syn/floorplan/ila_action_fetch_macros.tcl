set channel 10.0
set back_gap 1.0
set edge_gap 3.0

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]

# macros by RAM row and column
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeram7_2048x39"} {
    continue
  }
  if {![regexp {g_row\\\[(\d+)\\\]\.g_column\\\[(\d+)\\\]} [$inst getName] -> row column]} {
    error "unexpected action RAM instance [$inst getName]"
  }
  dict set macros $row $column $inst
}

# Column 0 is mirrored so its pins face column 1 of the same row across the channel. Rows
# stand back to back with no placement rows between them, so no point above a macro is
# further than half a macro from a channel and a clock buffer dropped there can be legalized.
foreach row [lsort -integer [dict keys $macros]] {
  foreach column {0 1} {
    set inst [dict get $macros $row $column]
    set width [ord::dbu_to_microns [[$inst getMaster] getWidth]]
    set x [expr {$core_x + $edge_gap + $row * (2 * $width + $channel + $back_gap)}]
    set orientation MY
    if {$column == 1} {
      set x [expr {$x + $width + $channel}]
      set orientation R0
    }
    place_macro -macro_name [$inst getName] -location [list $x [expr {$core_y + $edge_gap}]] \
      -orientation $orientation
  }
}
