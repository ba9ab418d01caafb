# reorder buffer macros, four columns of four
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

set width 8.36
set height 28.0
set halo 2.0
set channel 24.0
# bottom edges on multiples of 0.048 um put every pin on an M4 track
set track 0.048

# Every pin of a macro is on its west edge. The outer columns face their pins into the core and the inner
# columns face theirs back at them, so each pin edge has a 24 um channel of standard cells in front of it
# and never the back of another macro.
set outer_left [expr {$core_lx + $halo}]
set inner_left [expr {$outer_left + $width + $channel}]
set outer_right [expr {$core_ux - $halo - $width}]
set inner_right [expr {$outer_right - $channel - $width}]

set gap [expr {($core_uy - $core_ly - 4 * $height) / 5.0}]
for {set row 0} {$row < 4} {incr row} {
  set y [expr {$core_ly + $gap + $row * ($height + $gap)}]
  set y [format %.3f [expr {ceil($y / $track) * $track}]]
  set high [expr {$row + 4}]
  set column0 "g_pc\\\[0\\\].u_rob.gen_macros.gen_row\\\[0\\\].gen_col"
  set column1 "g_pc\\\[1\\\].u_rob.gen_macros.gen_row\\\[0\\\].gen_col"

  # both macros of one beat column of a pseudo-channel share its capture flops
  place_macro -macro_name "${column0}\\\[$row\\\].u_macro" -location [list $outer_left $y] -orientation MY
  place_macro -macro_name "${column0}\\\[$high\\\].u_macro" -location [list $inner_left $y] -orientation R0
  place_macro -macro_name "${column1}\\\[$row\\\].u_macro" -location [list $inner_right $y] -orientation MY
  place_macro -macro_name "${column1}\\\[$high\\\].u_macro" -location [list $outer_right $y] -orientation R0
}
