# pins of a RAM bank block beside the macros that they reach: data of column 0
# on the bottom edge, data of column 1 on the top edge, and address, enables,
# reset and clock on the left edge between the two macro pairs
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set die [$block getDieArea]
set middle [expr { ([$die yMin] + [$die yMax]) / 2.0 / $dbu }]
set width [llength [get_ports -quiet {wdata[*]}]]
if { $width == 0 || [llength [get_ports -quiet {rdata[*]}]] != $width } {
  error "pnr_bank_io: expected wdata and rdata of one width"
}

# the control pins must fall in the gap between the macro pairs
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set height 0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    set height [expr { max($height, [[$inst getMaster] getHeight] / double($dbu)) }]
  }
}
set gap [expr { ([$core yMax] - [$core yMin]) / double($dbu) - 2 * ($height + $halo_y) }]
if { $gap < 6 } {
  error "pnr_bank_io: gap of $gap um between the macro pairs"
}

set lower {}
set upper {}
for { set bit 0 } { $bit < $width } { incr bit } {
  if { $bit < $width / 2 } {
    lappend lower [get_ports "wdata\[$bit\]"] [get_ports "rdata\[$bit\]"]
  } else {
    lappend upper [get_ports "wdata\[$bit\]"] [get_ports "rdata\[$bit\]"]
  }
}
set_io_pin_constraint -region bottom:* -pin_names $lower
set_io_pin_constraint -region top:* -pin_names $upper
set_io_pin_constraint -region left:[expr { $middle - 3 }]-[expr { $middle + 3 }] \
  -pin_names [get_ports -quiet {en we addr* aclk aresetn}]
