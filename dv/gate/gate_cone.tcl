yosys -import

# CONE_TOP is cut to the fan-in cone of its CONE_PORTS. CONE_NETLIST is the
# unit netlist, CONE_LIB lists Verilog files read for their port lists only
# (the part wrappers of fi_eq) and CONE_OUT is the cut netlist.
set repo [file normalize [file dirname [info script]]/../..]
set top $::env(CONE_TOP)
source $repo/syn/libs.tcl

# cells, macros and parts as boxes, for their pin directions
read_liberty -lib {*}$wc_libs
set includes {}
foreach dir $::env(CONE_INCDIRS) {
  lappend includes -I$dir
}
foreach file $::env(CONE_LIB) {
  read_verilog -lib {*}$includes $file
}
foreach file $::env(CONE_NETLIST) {
  read_verilog $file
}
hierarchy -check -top $top

# Yosys selects whole wires, so a port bus read inside the unit would pull
# the drivers of all its bits into the cone. The cone is therefore found
# with the ports split into bits and then cut from the netlist as it was.
design -save whole
splitnets -ports -format @

# watched outputs and their cone through cells, flops, macros and parts
if { [llength $::env(CONE_PORTS)] == 0 } {
  error "gate_cone: no watched output for $top"
}
set watched {}
foreach port $::env(CONE_PORTS) {
  select -assert-min 1 $top/o:$port $top/o:$port@*
  lappend watched $top/o:$port $top/o:$port@*
}
select -set watched {*}$watched
select -set cone @watched %ci*
select -write $::env(CONE_OUT).cells $top/t:* @cone %i
design -load whole
select -set cone -read $::env(CONE_OUT).cells
proc count { args } {
  regexp {([0-9]+) objects} [tee -q -s result.string select -count {*}$args] match number
  return $number
}
set total [count $top/t:*]
set kept [count $top/t:* @cone %i]

# every declaration stays, the cells outside the cone go
delete $top/t:* @cone %d
write_verilog -noattr -noexpr -nohex -nodec $::env(CONE_OUT)
puts "gate_cone $top: [llength $::env(CONE_PORTS)] watched ports, $kept of $total cells kept"
