# two facing macro pairs, row 0 and row 1 of a column across one vertical
# channel, column 0 below and column 1 above, flipped so that the clock and
# address pins of all four meet in the middle. the input flops then sit in the
# channel beside the pins that they drive, and the register clock tree spans
# the channel rather than the die.
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set core_x0 [expr { [$core xMin] / double($dbu) }]
set core_x1 [expr { [$core xMax] / double($dbu) }]
set core_y0 [expr { [$core yMin] / double($dbu) }]
set core_y1 [expr { [$core yMax] / double($dbu) }]

# the four tiles by row and column
set tiles [dict create]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  if { ![regexp {g_row\\?\[([01])\\?\]\.g_col\\?\[([01])\\?\]} [$inst getName] -> row col] } {
    error "pnr_bank_macros: unexpected macro [$inst getName]"
  }
  dict set tiles $row,$col $inst
}
if { [dict size $tiles] != 4 } {
  error "pnr_bank_macros: expected four tiles, found [dict size $tiles]"
}

set master [[dict get $tiles 0,0] getMaster]
set width [expr { [$master getWidth] / double($dbu) }]
set height [expr { [$master getHeight] / double($dbu) }]
if { $core_x1 - $core_x0 < 2 * ($width + 2 * $halo_x) + 1 ||
     $core_y1 - $core_y0 < 2 * ($height + 2 * $halo_y) + 1 } {
  error "pnr_bank_macros: the core does not hold the two pairs with a channel"
}

# row 0 on the left with its pins on the right edge, row 1 on the right
dict for {tile inst} $tiles {
  lassign [split $tile ,] row col
  if { $row == 0 } {
    set x [expr { $core_x0 + $halo_x }]
    set orient [expr { $col == 0 ? "MY" : "R180" }]
  } else {
    set x [expr { $core_x1 - $halo_x - $width }]
    set orient [expr { $col == 0 ? "R0" : "MX" }]
  }
  if { $col == 0 } {
    set y [expr { $core_y0 + $halo_y }]
  } else {
    set y [expr { $core_y1 - $halo_y - $height }]
  }

  # place_macro keeps the pins on the routing tracks
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
}
