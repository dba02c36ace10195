# slow (WC) and fast (BC) corner libraries, RVT, as the layout flow uses them
set flow $::env(FLOW_HOME)
set platform $flow/platforms/asap7
set nldm $platform/lib/NLDM

set macros {fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46}
set macro_libs {}
foreach macro $macros {
  lappend macro_libs $nldm/$macro.lib
}

proc corner_libs { nldm corner } {
  return [list \
    $nldm/asap7sc7p5t_AO_RVT_${corner}_nldm_211120.lib.gz \
    $nldm/asap7sc7p5t_INVBUF_RVT_${corner}_nldm_220122.lib.gz \
    $nldm/asap7sc7p5t_OA_RVT_${corner}_nldm_211120.lib.gz \
    $nldm/asap7sc7p5t_SEQ_RVT_${corner}_nldm_220123.lib \
    $nldm/asap7sc7p5t_SIMPLE_RVT_${corner}_nldm_211120.lib.gz]
}
set wc_libs [concat [corner_libs $nldm SS] $macro_libs]
set bc_libs [concat [corner_libs $nldm FF] $macro_libs]
set wc_seq_lib $nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

set dont_use_args {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}

# the clock period comes from the one constraint file
set clock_period 0
set sdc [open [file dirname [info script]]/constraint.sdc r]
foreach line [split [read $sdc] "\n"] {
  if { [regexp {^set clk_period ([0-9.]+)} $line match value] } {
    set clock_period $value
  }
}
close $sdc
