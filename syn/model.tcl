source [file dirname [info script]]/libs.tcl

foreach lib $wc_libs {
  read_liberty $lib
}
read_verilog $::env(MODEL_NETLIST)
link_design $::env(MODEL_TOP)
read_sdc [file dirname [info script]]/constraint.sdc
write_timing_model -library_name $::env(MODEL_TOP)_model -cell_name $::env(MODEL_TOP) $::env(MODEL_OUT)
