set top $::env(STA_TOP)
set out $::env(STA_OUT)
set repair 1
if { [info exists ::env(STA_REPAIR)] } {
  set repair $::env(STA_REPAIR)
}
source [file dirname [info script]]/libs.tcl

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
foreach lib $wc_libs {
  read_liberty $lib
}
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design $top
read_sdc [file dirname [info script]]/constraint.sdc
source $platform/setRC.tcl

# The reset net reaches every flop and gets its buffer tree with placement,
# so only the layout run times it.
if { [llength [get_ports -quiet aresetn]] > 0 } {
  set_false_path -from [get_ports aresetn]
}

# The mapper sees neither macro pins nor the flops behind the reset gates,
# so high-fanout nets are buffered and gates sized first, without placement.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set unrepaired [sta::worst_slack -max]
if { $repair } {
  repair_design -pre_placement
  write_verilog $out/netlist_timed.v
}

proc pin_name { pin } {
  if { [catch { set name [get_full_name $pin] }] } {
    return "-"
  }
  return $name
}

proc path_line { path_end } {
  set slack [get_property $path_end slack]
  set start [pin_name [get_property $path_end startpoint]]
  set end [pin_name [get_property $path_end endpoint]]
  return [format "%10.1f  %s -> %s" $slack $start $end]
}

set summary [open $out/timing.txt w]
puts $summary "top $top corner WC period $clock_period"
puts $summary [format "setup worst_slack_before_repair %.1f" $unrepaired]

# Path objects are freed by the next search, so each list is printed
# before the next one is made.
puts $summary [format "setup tns %.1f" [total_negative_slack -max]]
set violators [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.001]
puts $summary "setup violating_endpoints [llength $violators]"

set paths [find_timing_paths -path_delay max -group_path_count 40 -endpoint_path_count 1 -sort_by_slack]
if { [llength $paths] == 0 } {
  puts $summary "setup worst_slack none"
} else {
  puts $summary [format "setup worst_slack %.1f" [get_property [lindex $paths 0] slack]]
}
puts $summary "worst paths (slack ps, start -> end)"
foreach path_end $paths {
  puts $summary [path_line $path_end]
}

# worst path of each class
set starts [list registers [all_registers -clock_pins] inputs [all_inputs -no_clocks]]
set ends [list registers [all_registers -data_pins] outputs [all_outputs]]
foreach {from_name from_pins} $starts {
  foreach {to_name to_pins} $ends {
    if { [llength $from_pins] == 0 || [llength $to_pins] == 0 } {
      continue
    }
    set class_paths [find_timing_paths -path_delay max -from $from_pins -to $to_pins -group_path_count 1]
    if { [llength $class_paths] > 0 } {
      puts $summary [format "class %s to %s: %s" $from_name $to_name [path_line [lindex $class_paths 0]]]
    }
  }
}

# worst path ending in each unit of the whole design
if { $top eq "fi_irx" } {
  set endpoints [all_registers -data_pins]
  puts $summary "worst path per unit (slack ps, start -> end)"
  foreach instance [get_cells *] {
    set name [get_full_name $instance]
    if { ![string match "u_*" $name] } {
      continue
    }
    set pins {}
    foreach pin $endpoints {
      if { [string match "$name/*" [get_full_name $pin]] } {
        lappend pins $pin
      }
    }
    if { [llength $pins] == 0 } {
      puts $summary [format "%-12s no registers" $name]
      continue
    }
    set unit_paths [find_timing_paths -path_delay max -to $pins -group_path_count 1]
    if { [llength $unit_paths] == 0 } {
      puts $summary [format "%-12s unconstrained" $name]
    } else {
      puts $summary [format "%-12s %s" $name [path_line [lindex $unit_paths 0]]]
    }
  }
}
close $summary

# full reports of the few worst paths
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/setup_paths.txt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $out/hold_paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.txt

set summary [open $out/timing.txt r]
puts [read $summary]
close $summary
