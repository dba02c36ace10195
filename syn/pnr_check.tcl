# sign-off figures of one finished layout, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set summary [open $::env(WORK_HOME)/summary.txt w]
puts $summary "block $::env(DESIGN_NICKNAME)"
puts $summary "top $::env(DESIGN_NAME)"
set pass 1

# sign-off parasitics
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  puts $summary "parasitics extracted"
} else {
  puts $summary "parasitics missing"
  set pass 0
}

# the clock of the constraint file, every port and endpoint constrained, and no
# timing exception written back by the flow
set expected_period ""
set sdc [open $::env(SDC_FILE) r]
regexp -line {^set clk_period\s+(\S+)} [read $sdc] -> expected_period
close $sdc
set clock [get_clocks -quiet aclk]
if { ![string is double -strict $expected_period] } {
  puts $summary "clock period not found in the constraint file"
  set pass 0
} elseif { [llength $clock] != 1 } {
  puts $summary "clock aclk missing"
  set pass 0
} else {
  set period [get_property $clock period]
  puts $summary [format "clock aclk period %.1f constraint %.1f" $period $expected_period]
  if { abs($period - $expected_period) > 0.01 } {
    set pass 0
  }
}

# with_output_to_variable catches an error of its body, so the result must be 1
set setup_clean [sta::with_output_to_variable setup_report {
  check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
    -multiple_clock -loops -generated_clocks
}]
set setup_lines [regexp -all -line -inline {^.*\S.*$} $setup_report]
puts $summary "constraint_warnings [llength $setup_lines]"
foreach line [lrange $setup_lines 0 19] {
  puts $summary "  [string trim $line]"
}
if { $setup_clean ne "1" || [llength $setup_lines] > 0 } {
  puts $summary "check_setup result $setup_clean"
  set pass 0
}

set final_sdc [open $::env(RESULTS_DIR)/6_final.sdc r]
set exceptions [regexp -all -line -inline \
  {^\s*(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_clock_groups|set_clock_latency|set_clock_uncertainty)\M.*$} \
  [read $final_sdc]]
close $final_sdc
puts $summary "sdc_overrides [llength $exceptions]"
if { [llength $exceptions] > 0 } {
  set pass 0
}

# timing at both corners
foreach corner {WC BC} {
  if { [sta::find_scene $corner] eq "NULL" } {
    puts $summary "corner $corner missing"
    set pass 0
    continue
  }
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  # OpenSTA returns a huge slack when nothing is constrained
  if { abs($setup) > 1e20 || abs($hold) > 1e20 } {
    puts $summary "corner $corner unconstrained"
    set pass 0
    continue
  }
  puts $summary [format "corner %s setup_wns %.1f hold_wns %.1f" $corner $setup $hold]
  if { $setup < 0 || $hold < 0 } {
    set pass 0
  }
}

# routing completeness
set block [ord::get_db_block]
set unrouted 0
set signal 0
foreach net [$block getNets] {
  if { [$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND" } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary "nets $signal unrouted $unrouted"
if { $unrouted > 0 } {
  set pass 0
}

# router violations left after the last iteration
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc 0
if { [file exists $drc_file] } {
  set handle [open $drc_file r]
  foreach line [split [read $handle] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr drc
    }
  }
  close $handle
} else {
  puts $summary "drc report missing"
  set pass 0
}
puts $summary "drc_violations $drc"
if { $drc > 0 } {
  set pass 0
}

set cells 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if { $type ne "CORE_SPACER" && $type ne "CORE_WELLTAP" } {
    incr cells
  }
}
puts $summary [format "cells %d area_um2 %.1f" $cells [expr { [rsz::design_area] * 1e12 }]]
puts $summary [format "core_utilization %.1f" [expr { 100.0 * [rsz::utilization] }]]
puts $summary [expr { $pass ? "PNR_PASS" : "PNR_FAIL" }]
close $summary
