set channel 10.0

# The M5 power stripes stand 5.4 um apart. At a column pitch of 51.84 um the columns take only
# five positions against them, and from a 3.15 um edge gap none of these leaves a stripe across
# the end of a macro's M4 supply pins or of a channel row, where the power grid can place no
# via.
set edge_gap 3.15
set column_pitch 51.84
set parts {0 1 2 3}

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]

source [file join [file dirname [info script]] ila_ram_macros.tcl]
set macros [ram_macros $block mirror]
if {[lsort -integer [dict keys $macros]] ne $parts} {
  error "expected mirror parts $parts, found [lsort -integer [dict keys $macros]]"
}
set columns [dict size [dict get $macros 0]]
foreach part $parts {
  for {set column 0} {$column < $columns} {incr column} {
    if {![dict exists $macros $part $column]} {
      error "mirror part $part has no macro in column $column"
    }
  }
  if {[dict size [dict get $macros $part]] != $columns} {
    error "mirror part $part has [dict size [dict get $macros $part]] columns, part 0 has $columns"
  }
}

set master [[dict get $macros 0 0] getMaster]
set width [ord::dbu_to_microns [$master getWidth]]
if {2 * $width + $channel > $column_pitch} {
  error "a column of [expr {2 * $width + $channel}] um does not fit the $column_pitch um pitch"
}

# Every pin of fakeram7_2048x39 is on M4 at 1.776 um steps from 0.06 um, so a macro whose
# origin lies on a multiple of the M4 pitch has every pin on a track, and both rows start on
# that pitch. The rows stand 2.4 um apart, because with the rows touching the wire of each upper
# macro's lowest read pin lies within M4 spacing of the macro below, which detailed routing
# cannot clear.
set row_gap 2.4
set pitch [[[ord::get_db_tech] findLayer M4] getPitchY]
set lower [expr {[ord::microns_to_dbu [expr {$core_y + $edge_gap}]] + $pitch - 1}]
set lower [expr {$lower / $pitch * $pitch}]
set rise [expr {[$master getHeight] + [ord::microns_to_dbu $row_gap] + $pitch - 1}]
set rise [expr {$rise / $pitch * $pitch}]
set lower_y [ord::dbu_to_microns $lower]
set upper_y [ord::dbu_to_microns [expr {$lower + $rise}]]
set right [expr {$core_x + $edge_gap + ($columns - 1) * $column_pitch + 2 * $width + $channel}]
set top [expr {$upper_y + [ord::dbu_to_microns [$master getHeight]]}]
if {$right > [ord::dbu_to_microns [$core xMax]] || $top > [ord::dbu_to_microns [$core yMax]]} {
  error "the mirror macros reach ($right, $top) um, outside the core"
}

# A column holds the four macros of one 39-bit slice of the mirror word, so a data bit and its
# registers stay in one column. Parts 0 and 1 face each other in the upper row, parts 2 and 3
# in the lower row, and the left macro of each pair is mirrored to turn its pins to the channel.
dict for {part row_y} [list 0 $upper_y 1 $upper_y 2 $lower_y 3 $lower_y] {
  for {set column 0} {$column < $columns} {incr column} {
    set x [expr {$core_x + $edge_gap + $column * $column_pitch}]
    set orientation MY
    if {$part % 2} {
      set x [expr {$x + $width + $channel}]
      set orientation R0
    }
    place_macro -macro_name [[dict get $macros $part $column] getName] \
      -location [list $x $row_y] -orientation $orientation
  }
}
