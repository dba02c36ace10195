yosys -import

# UNIT names the unit, NETLIST its netlist (build/synth/UNIT/netlist.v unless
# given) and OUTPUTS the outputs whose cones are compared (all unless given)
set repo [pwd]
set unit $::env(UNIT)
set netlist $repo/build/synth/$unit/netlist.v
if { [info exists ::env(NETLIST)] && $::env(NETLIST) ne "" } {
  set netlist $::env(NETLIST)
}
set outputs {}
if { [info exists ::env(OUTPUTS)] } {
  set outputs $::env(OUTPUTS)
}
source $repo/syn/libs.tcl

# the RTL as synthesis reads it
read_liberty -lib {*}$macro_libs
set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --top $unit]
foreach dir [exec python3 $repo/syn/flist.py $repo $unit --incdirs] {
  lappend slang_args -I $dir
}
read_slang {*}$slang_args {*}[exec python3 $repo/syn/flist.py $repo $unit]
setattr -unset init
hierarchy -check -top $unit
yosys proc
yosys flatten
memory -nomap
memory_map
opt -fast
yosys rename $unit gold
design -stash gold

# the netlist with the cell functions of the Liberty files
foreach lib [corner_libs $nldm SS] {
  read_liberty -ignore_miss_func $lib
}
read_liberty -lib {*}$macro_libs
read_verilog $netlist
hierarchy -check -top $unit
yosys flatten
yosys rename $unit gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
read_liberty -lib {*}$macro_libs
if { [llength $outputs] > 0 } {
  foreach side {gold gate} {
    set dropped [list $side/o:*]
    foreach name $outputs {
      lappend dropped $side/o:$name %d
    }
    delete -port {*}$dropped
  }
}

# a macro becomes ports of its own name, its outputs shared and its inputs compared
expose -evert gold/t:fake* gate/t:fake*

# Both sides start from zero, as the flops of neither have a reset value of
# their own, and ABC proves the miter output constant by signal correspondence.
miter -equiv -flatten gold gate miter
hierarchy -top miter
memory_map
opt -fast
techmap
opt -fast
setundef -init -zero
setundef -undriven -zero
dffunmap
aigmap
opt_clean
set aig [file dirname $netlist]/equiv.aig
write_aiger -zinit $aig
set log [file dirname $netlist]/equiv.txt
catch { exec yosys-abc -c "read_aiger $aig; strash; scorr; dprove" >$log 2>@1 }
# a miter that scorr empties of flops is finished by CEC
if { ![regexp {Networks are equivalent|\nUNSATISFIABLE} [exec cat $log]] } {
  error "EQUIV_FAILED $unit, see $log"
}
puts "EQUIV_DONE $unit"
