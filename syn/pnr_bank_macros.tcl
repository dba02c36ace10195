# four macros of a RAM bank in two facing pairs, the row 0 and row 1 tiles of
# one column across a vertical channel, column 0 at the bottom and column 1 at
# the top, flipped so that the clock and address pins of all four meet at the
# middle. The flops of each macro input sit in the channel beside the pins that
# they drive, so the register clock tree spans only the channel.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set halo 2.0
set core_x0 [expr { [$core xMin] / double($dbu) }]
set core_x1 [expr { [$core xMax] / double($dbu) }]
set core_y0 [expr { [$core yMin] / double($dbu) }]
set core_y1 [expr { [$core yMax] / double($dbu) }]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  if { ![regexp {g_row\\?\[(\d)\\?\]\.g_col\\?\[(\d)\\?\]} [$inst getName] -> row col] } {
    error "pnr_bank_macros: unexpected macro [$inst getName]"
  }
  set width [expr { [$master getWidth] / double($dbu) }]
  set height [expr { [$master getHeight] / double($dbu) }]

  # row 0 on the left with its pins on the right edge, row 1 on the right
  if { $row == 0 } {
    set x [expr { $core_x0 + $halo }]
    set orient [expr { $col == 0 ? "MY" : "R180" }]
  } else {
    set x [expr { $core_x1 - $halo - $width }]
    set orient [expr { $col == 0 ? "R0" : "MX" }]
  }
  if { $col == 0 } {
    set y [expr { $core_y0 + $halo }]
  } else {
    set y [expr { $core_y1 - $halo - $height }]
  }

  # place_macro aligns the pins with the routing tracks
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
}
