yosys -import
source [file dirname [info script]]/libs.tcl
foreach lib [corner_libs $nldm SS] {
  read_liberty -ignore_miss_func $lib
}
yosys proc
write_verilog -noattr [lindex $argv 0]
