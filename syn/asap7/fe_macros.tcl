# write data buffer macros, three columns of three facing pairs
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
set channel 28.0
# bottom edges on multiples of 0.048 um put every pin on an M4 track
set track 0.048

# Every pin of a macro is on its west edge. Column c of both pseudo-channels takes the same write data
# bits, so the two face each other across a channel of standard cells, the pseudo-channel 0 macro mirrored.
# The pairs are centred, so that cells and ports have room between the outer macros and the side edges.
set pair [expr {2 * $width + $channel}]
set array_width [expr {3 * $pair + 4 * $halo}]
set left [expr {$core_lx + ($core_ux - $core_lx - $array_width) / 2.0}]
set gap [expr {($core_uy - $core_ly - 3 * $height) / 4.0}]

for {set column 0} {$column < 9} {incr column} {
  set x [format %.3f [expr {$left + ($column % 3) * ($pair + 2 * $halo)}]]
  set x_facing [format %.3f [expr {$x + $width + $channel}]]
  set y [expr {$core_ly + $gap + ($column / 3) * ($height + $gap)}]
  set y [format %.3f [expr {ceil($y / $track) * $track}]]
  set name "u_wr.gen_pc\\\[%d\\\].u_wdb.gen_macros.gen_row\\\[0\\\].gen_col\\\[$column\\\].u_macro"

  place_macro -macro_name [format $name 0] -location [list $x $y] -orientation MY
  place_macro -macro_name [format $name 1] -location [list $x_facing $y] -orientation R0
}
