yosys -import

# UNIT selects the block, PARAMS overrides its top-level parameters as
# NAME=VALUE words and TAG names the result folder. UNIT=fi_irx maps only the
# top-level wiring and links the units already synthesized in build/synth.
set repo [pwd]
set unit fi_irx
if { [info exists ::env(UNIT)] && $::env(UNIT) ne "" } {
  set unit $::env(UNIT)
}
set params {}
if { [info exists ::env(PARAMS)] } {
  set params $::env(PARAMS)
}
set tag $unit
if { [info exists ::env(TAG)] && $::env(TAG) ne "" } {
  set tag $::env(TAG)
}

# PART names one instance under UNIT to map alone, as module UNIT_PART.
# PARTS lists the instances that a unit run takes as boxes from those runs.
set part ""
if { [info exists ::env(PART)] } {
  set part $::env(PART)
}
set parts {}
if { [info exists ::env(PARTS)] } {
  set parts $::env(PARTS)
}
set top $unit
if { $part ne "" } {
  set top ${unit}_$part
}
set out $repo/build/synth/$tag
file mkdir $out

source $repo/syn/libs.tcl

# library cells and macros as blackboxes
read_liberty -overwrite -setattr liberty_cell -lib {*}$wc_libs

# sources
set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $unit]
if { $unit eq "fi_irx" } {
  set units {fi_ingress fi_search fi_cpml fi_loops fi_fft fi_ssb fi_pilot fi_ls fi_finterp fi_tinterp fi_eq fi_ctrl}
  # Every unit is a box with the port list of its own RTL, cut at the
  # first line that closes it, and is filled at timing by the model of its
  # buffered netlist.
  set stubs [open $out/boxes.v w]
  foreach name $units {
    set source [open $repo/rtl/[string range $name 3 end]/$name.v r]
    foreach line [split [read $source] "\n"] {
      if { [regexp "^module $name\\M" $line] } {
        puts $stubs "(* blackbox *)"
      }
      puts $stubs $line
      if { [string trim $line] eq ");" } {
        break
      }
    }
    puts $stubs "endmodule\n"
    close $source
  }
  close $stubs
  set files [list $out/boxes.v $repo/rtl/top/fi_irx.v]
  set incdirs [exec python3 $repo/syn/flist.py $repo fi_irx --incdirs]
} else {
  set list_unit $unit
  if { ![file exists $repo/rtl/[string range $unit 3 end]] } {
    set list_unit lib
  }
  set files [exec python3 $repo/syn/flist.py $repo $list_unit]
  set incdirs [exec python3 $repo/syn/flist.py $repo $list_unit --incdirs]
}
foreach dir $incdirs {
  lappend slang_args -I $dir
}
foreach param $params {
  lappend slang_args -G $param
}
read_slang {*}$slang_args {*}$files
setattr -unset init
hierarchy -check -top $unit

# the module that slang elaborated for one instance of the unit
proc part_module { unit instance } {
  set objects [split [string trim [tee -q -s result.string select -list =$unit/$instance %M]] "\n"]
  set module [lsearch -inline -not $objects */*]
  if { $module eq "" } {
    error "SYNTH_FAILED no instance $instance in $unit"
  }
  return $module
}

if { $part ne "" } {
  set module [part_module $unit $part]
  hierarchy -top $module
  yosys rename $module $top
}
foreach name $parts {
  set module [part_module $unit $name]
  blackbox =$module
  yosys rename $module ${unit}_$name
  chtype -map $module ${unit}_$name
}

# Units of the whole design and parts of a unit are linked as boundary
# timing models of their buffered netlists, which keeps the linked design
# small. A model is made here where the run of the piece did not write one.
set linked {}
if { $unit eq "fi_irx" } {
  foreach name $units {
    lappend linked $name [lindex [split [tee -q -s result.string select -list =fi_irx/t:$name] "/"] end] \
      $repo/build/synth/$name
  }
}
foreach name $parts {
  lappend linked ${unit}_$name $name $repo/build/synth/$unit.$name
}
set models {}
set pieces {}
set missing {}
foreach {module instance dir} $linked {
  set instance [string trim $instance]
  set netlist $dir/netlist_timed.v
  set model $dir/model.lib
  if { [file exists $netlist] && [file exists $dir/timing.txt] &&
    (![file exists $model] || [file mtime $model] < [file mtime $netlist]) } {
    set ::env(MODEL_TOP) $module
    set ::env(MODEL_NETLIST) $netlist
    set ::env(MODEL_OUT) $model
    if { [catch { exec sta -no_init -no_splash -threads 1 -exit $repo/syn/model.tcl >@ stdout 2>@ stderr } message] } {
      file delete $model
      puts "SYNTH_MODEL_FAILED $module: $message"
    }
  }
  if { [file exists $model] && [file exists $dir/timing.txt] } {
    lappend models $model
    lappend pieces $instance $dir/timing.txt
  } else {
    puts "SYNTH_MISSING $module"
    lappend missing $module
  }
}

# EFFORT=full adds resource sharing and the stock five-round mapping script
set full [expr { [info exists ::env(EFFORT)] && $::env(EFFORT) eq "full" }]
set coarse_args [list -noabc -extra-map $flow/platforms/common/lcu_kogge_stone.v]
if { !$full } {
  lappend coarse_args -noshare
}

# coarse
synth -flatten -top $top -run :fine {*}$coarse_args

# Writable arrays over 4096 bits belong in macros. Constant tables become
# gates and are only listed.
set big 0
set listing [open $out/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if { $path eq "" } {
    continue
  }
  set index [string first "/" $path]
  set module [string range $path 0 [expr { $index - 1 }]]
  set cell [string range $path [expr { $index + 1 }] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set size [rtlil::get_param -uint $module $cell SIZE]
  set writers [rtlil::get_param -uint $module $cell WR_PORTS]
  set bits [expr { $width * $size }]
  puts $listing "$path $size x $width writers $writers"
  if { $bits > 4096 && $writers > 0 } {
    puts "SYNTH_BIG_MEMORY $path $bits bits"
    incr big
  }
}
close $listing

# fine and mapping
synth -top $top -run fine: {*}$coarse_args
chformal -remove
delete t:\$print
opt -purge
techmap -map $repo/syn/reset_map.v
techmap
opt -fast
yosys rename -wire
techmap -map $platform/yoSys/cells_latch_R.v
dfflibmap -liberty $wc_seq_lib {*}$dont_use_args
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set abc_libs {}
foreach lib $wc_libs {
  lappend abc_libs -liberty $lib
}

set abc_script $repo/syn/abc_quick.script
if { $full } {
  set abc_script $flow/scripts/abc_speed.script
}
abc -script $abc_script {*}$abc_libs {*}$dont_use_args -constr $out/abc.constr -D $clock_period

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# reports and netlist
tee -q -o $out/check.txt check -mapped
tee -q -o $out/stat.txt stat {*}$abc_libs -top $top
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v

# A linked design adds the cells of every unit or part to its own. Where a
# piece is linked itself, only its totals are read.
if { [llength $linked] > 0 } {
  set counts [dict create]
  set area 0.0
  set stats [list $out/stat.txt]
  foreach {module instance dir} $linked {
    lappend stats $dir/stat.txt
  }
  foreach stat $stats {
    if { ![file exists $stat] } {
      continue
    }
    set handle [open $stat r]
    set lines [split [read $handle] "\n"]
    close $handle
    set first [lsearch -regexp $lines {^=== .* with its pieces ===$}]
    if { $first >= 0 } {
      set lines [lrange $lines $first end]
    }
    set piece_area 0.0
    foreach line $lines {
      if { [regexp {^\s*([0-9]+)\s+\S+\s+(\S+_ASAP7_\S+|fake\S+)$} $line match count type] } {
        dict incr counts $type $count
      } elseif { [regexp {Chip area for module .* ([0-9.]+)$} $line match value] } {
        set piece_area $value
      }
    }
    set area [expr { $area + $piece_area }]
  }
  set total 0
  foreach count [dict values $counts] {
    incr total $count
  }
  set handle [open $out/stat.txt a]
  puts $handle "\n=== $unit with its pieces ===\n"
  puts $handle [format "   %9d        - cells" $total]
  foreach type [lsort [dict keys $counts]] {
    puts $handle [format "   %9d        -   %s" [dict get $counts $type] $type]
  }
  puts $handle [format "\n   Chip area for module '\\%s' with its pieces: %.6f" $unit $area]
  close $handle
}

set ::env(STA_TOP) $top
set ::env(STA_OUT) $out
set ::env(STA_NETLISTS) [list $out/netlist.v]
set ::env(STA_MODELS) $models
set ::env(STA_PIECES) $pieces
set ::env(STA_REPAIR) [expr { [llength $linked] == 0 }]
set tool openroad
if { [llength $linked] > 0 } {
  set tool sta
}
set status [catch {
  exec $tool -no_init -no_splash -threads 1 -exit $repo/syn/sta.tcl >@ stdout 2>@ stderr
} message]
if { $status } {
  error "SYNTH_FAILED timing run: $message"
}
if { [llength $missing] > 0 } {
  error "SYNTH_FAILED no netlist or model for [join $missing]"
}
if { $big > 0 } {
  error "SYNTH_FAILED $big writable arrays over 4096 bits are left as flops"
}
puts "SYNTH_DONE $tag"
