set top $::env(STA_TOP)
set out $::env(STA_OUT)
set repair 1
if { [info exists ::env(STA_REPAIR)] } {
  set repair $::env(STA_REPAIR)
}
set models {}
if { [info exists ::env(STA_MODELS)] } {
  set models $::env(STA_MODELS)
}
source [file dirname [info script]]/libs.tcl

# Timing models of units or parts have no LEF, so a design built from them
# is timed by OpenSTA alone and only OpenROAD reads the layout views.
set layout [expr { [llength [info commands read_lef]] > 0 }]
if { $layout } {
  read_lef $platform/lef/asap7_tech_1x_201209.lef
  read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
  foreach macro $macros {
    read_lef $platform/lef/$macro.lef
  }
}
foreach lib [concat $wc_libs $models] {
  read_liberty $lib
}
foreach netlist $::env(STA_NETLISTS) {
  read_verilog $netlist
}
link_design $top
read_sdc [file dirname [info script]]/constraint.sdc
if { $layout } {
  source $platform/setRC.tcl
}

# The mapper sees neither macro pins nor the flops behind the reset gates,
# so high-fanout nets are buffered and gates sized first, without placement.
set unrepaired [sta::worst_slack -max]
if { $repair } {
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  repair_design -pre_placement
  write_verilog $out/netlist_timed.v
}

# boundary model for the run that links this one
if { $top ne "fi_irx" } {
  write_timing_model -library_name ${top}_model -cell_name $top $out/model.lib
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

# The paths inside a linked unit or part come from its own run and count
# towards the figures of the design that links it.
set pieces [dict create]
set piece_tns 0.0
set piece_violators 0
set piece_worst ""
set piece_reset ""
if { [info exists ::env(STA_PIECES)] } {
  foreach {instance timing} $::env(STA_PIECES) {
    set handle [open $timing r]
    set figures [dict create]
    foreach line [split [read $handle] "\n"] {
      if { [regexp {^setup (tns|violating_endpoints|worst_slack) (\S+)$} $line match key value] } {
        dict set figures $key $value
      }
      if { [regexp {^reset worst_slack (\S+)$} $line match value] } {
        dict set figures reset $value
      }
    }
    close $handle
    foreach key {tns violating_endpoints worst_slack reset} {
      if { ![dict exists $figures $key] } {
        error "no $key figure in $timing"
      }
    }
    dict set pieces $instance $figures
    set piece_tns [expr { $piece_tns + [dict get $figures tns] }]
    incr piece_violators [dict get $figures violating_endpoints]
    set worst [dict get $figures worst_slack]
    if { $worst ne "none" && ($piece_worst eq "" || $worst < $piece_worst) } {
      set piece_worst $worst
    }
    set worst [dict get $figures reset]
    if { $worst ne "none" && ($piece_reset eq "" || $worst < $piece_reset) } {
      set piece_reset $worst
    }
  }
}

set summary [open $out/timing.txt w]
puts $summary "top $top corner WC period $clock_period"
puts $summary [format "setup worst_slack_before_repair %.1f" $unrepaired]

# Path objects are freed by the next search, so each list is printed
# before the next one is made.
puts $summary [format "setup tns %.1f" [expr { [total_negative_slack -max] + $piece_tns }]]
set violators [find_timing_paths -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max -0.001]
puts $summary "setup violating_endpoints [expr { [llength $violators] + $piece_violators }]"

set paths [find_timing_paths -path_delay max -group_path_count 40 -endpoint_path_count 1 -sort_by_slack]
set worst $piece_worst
if { [llength $paths] > 0 } {
  set link_worst [get_property [lindex $paths 0] slack]
  if { $worst eq "" || $link_worst < $worst } {
    set worst $link_worst
  }
}
if { $worst eq "" } {
  puts $summary "setup worst_slack none"
} else {
  puts $summary [format "setup worst_slack %.1f" $worst]
}
if { [dict size $pieces] > 0 } {
  if { [llength $paths] > 0 } {
    puts $summary [format "setup worst_slack_between_pieces %.1f" $link_worst]
  } else {
    puts $summary "setup worst_slack_between_pieces none"
  }
}
puts $summary "worst paths (slack ps, start -> end)"
foreach path_end $paths {
  puts $summary [path_line $path_end]
}

# The reset input reaches every flop through the reset gates in one cycle,
# so it must have timed paths wherever the design has the port.
set reset_worst $piece_reset
if { [llength [get_ports -quiet aresetn]] > 0 } {
  set reset_paths [find_timing_paths -path_delay max -from [get_ports aresetn] -group_path_count 1]
  if { [llength $reset_paths] == 0 } {
    error "no timed path from aresetn in $top"
  }
  set reset_link [get_property [lindex $reset_paths 0] slack]
  if { $reset_worst eq "" || $reset_link < $reset_worst } {
    set reset_worst $reset_link
  }
  puts $summary [format "reset path %s" [path_line [lindex $reset_paths 0]]]
}
if { $reset_worst eq "" } {
  puts $summary "reset worst_slack none"
} else {
  puts $summary [format "reset worst_slack %.1f" $reset_worst]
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

# worst path inside each linked unit or part, from its own run, and the
# worst path into it from the rest of the design
if { [dict size $pieces] > 0 } {
  puts $summary "linked instances (own worst slack ps, violating endpoints; worst path into it)"
  foreach instance [lsort [dict keys $pieces]] {
    set figures [dict get $pieces $instance]
    set inputs [get_pins -quiet -filter "direction == input" $instance/*]
    set into "none"
    if { [llength $inputs] > 0 } {
      set instance_paths [find_timing_paths -path_delay max -to $inputs -group_path_count 1]
      if { [llength $instance_paths] > 0 } {
        set into [string trim [path_line [lindex $instance_paths 0]]]
      }
    }
    puts $summary [format "%-14s %10s %6s  %s" $instance [dict get $figures worst_slack] \
      [dict get $figures violating_endpoints] $into]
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
