#!/usr/bin/env bash
# top-level test on the RTL of fi_irx with the synthesized netlist of one unit
set -uo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
[ $# -eq 3 ] || [ $# -eq 4 ] || { echo "usage: gate_top.sh UNIT NETLISTS TEST [PARTS]"; exit 1; }
unit=$1
netlists=$2
test=$3
choice=${4-all}
: "${GATE_VFLAGS:?run through make gate_top}" "${GATE_SOURCES:?run through make gate_top}"
units="fi_ingress fi_search fi_cpml fi_loops fi_fft fi_ssb fi_pilot fi_ls fi_finterp fi_tinterp fi_eq fi_ctrl"
run=$unit

summary=""
fail() {
  echo "gate_top $run: FAILED, $*" | tee ${summary:+"$summary"}
  exit 1
}

modules_of() {
  awk '/^module / { sub(/\(.*/, "", $2); print $2 }' "$@"
}

# inputs
case " $units " in
  *" $unit "*) ;;
  *) fail "GATE_UNIT must be one of $units" ;;
esac
netlist=$netlists/$unit/netlist.v
[ -s "$netlist" ] || fail "no netlist $netlist"
read -r _ kind seed args < <(awk -v name="$test" '$1 == name' dv/tb/TESTS)
[ "${kind:-}" = sim ] || fail "no simulation test $test in dv/tb/TESTS"

# A unit synthesized in parts (fi_eq) has one more netlist per part, named
# UNIT.INSTANCE, whose modules its own netlist instantiates. GATE_PARTS picks
# the parts that come as netlists, and the others come as the RTL wrappers of
# dv/gate/UNIT_parts.v, each of which is left out when its part is a netlist.
name=${unit#fi_}
wrappers=dv/gate/${unit}_parts.v
parts=""
[ -f "$wrappers" ] && parts=$(awk -v prefix="${unit}_u_" '/^module / {
  sub(/\(.*/, "", $2)
  if (index($2, prefix) == 1) printf "%s ", substr($2, length(prefix) - 1)
}' "$wrappers")
read -r -a listed <<<"$choice"
[ ${#listed[@]} -gt 0 ] || fail "GATE_PARTS is empty, it must be all, none or a list of parts"
gate_parts=""
rtl_parts=""
case " ${listed[*]} " in
  " all ")
    gate_parts=$parts
    ;;
  " none ")
    [ -n "$parts" ] || fail "GATE_PARTS=none, but $unit is not synthesized in parts"
    rtl_parts=$parts
    ;;
  *)
    [ -n "$parts" ] || fail "GATE_PARTS=$choice, but $unit is not synthesized in parts"
    for part in "${listed[@]}"; do
      [[ " $parts " == *" $part "* ]] || fail "$part is not a part of $unit, the parts are" $parts
    done
    for part in $parts; do
      if [[ " ${listed[*]} " == *" $part "* ]]; then
        gate_parts="$gate_parts $part"
      else
        rtl_parts="$rtl_parts $part"
      fi
    done
    ;;
esac

# a run with RTL parts is named after its netlist parts (fi_eq+u_fac, fi_eq+none)
if [ -n "$rtl_parts" ]; then
  run=$unit+$(echo $gate_parts | tr ' ' '+')
  [ -n "$gate_parts" ] || run=$unit+none
fi
out=build/gate_top/$run
part_netlists=""
for part in $gate_parts; do
  [ -s "$netlists/$unit.$part/netlist.v" ] || fail "no netlist $netlists/$unit.$part/netlist.v"
  part_netlists="$part_netlists $netlists/$unit.$part/netlist.v"
done
netlist_modules=$(modules_of $netlist $part_netlists)
for module in $netlist_modules; do
  [ "$module" = "$unit" ] || [[ $module == ${unit}_* ]] || fail "netlist module $module is not part of $unit"
done

# RTL parts with the unit's own files except its top
part_rtl=""
if [ -n "$rtl_parts" ]; then
  grep -qx -- "rtl/$name/$unit.v" "rtl/$name/$name.f" || fail "rtl/$name/$unit.v is not in rtl/$name/$name.f"
  part_rtl=$(grep -vx -- "rtl/$name/$unit.v" "rtl/$name/$name.f")
  rtl_files=$(grep -v "^[+-]" <<<"$part_rtl")
  rtl_modules=$(awk '/^ *module / { sub(/[(#].*/, "", $2); print $2 }' $rtl_files)
  for part in $rtl_parts; do
    rtl_modules="$rtl_modules ${unit}_$part"
  done
  for module in $netlist_modules; do
    [[ " $(echo $rtl_modules) " != *" $module "* ]] || fail "netlist module $module is also in the RTL"
  done
fi

# GATE_REUSE=1 runs the test on the build of an earlier run of the same
# selection. The build keeps the checksums of its netlists, its flags and
# sources and a stamp taken before it started, and the reuse fails if any of
# them differs or if a file that the build read is newer than the stamp.
case ${GATE_REUSE:-0} in
  0 | 1) ;;
  *) fail "GATE_REUSE must be 0 or 1" ;;
esac
checksums=$(sha256sum $netlist $part_netlists | awk '{ print $1 }')
inputs="$GATE_VFLAGS $GATE_SOURCES"
suffix=""
if [ "${GATE_REUSE:-0}" = 1 ]; then
  suffix=_$test
  summary=$out/summary$suffix.txt
  rm -f "$summary"
  [ -x "$out/obj/Vtb_top" ] && [ -f "$out/build.stamp" ] || fail "GATE_REUSE=1, but $out holds no finished build"
  [ "$(cat "$out/netlists.sha256")" = "$checksums" ] || fail "GATE_REUSE=1, but the netlists are not those of the build in $out"
  [ "$(cat "$out/inputs.txt")" = "$inputs" ] || fail "GATE_REUSE=1, but the flags or sources are not those of the build in $out"
  [ -s "$out/obj/Vtb_top__ver.d" ] || fail "GATE_REUSE=1, but $out/obj/Vtb_top__ver.d is missing"

  # what Verilator read, less the flattened netlists that the build wrote
  verilated=$(sed 's/^[^:]*://; s/\\$//' "$out/obj/Vtb_top__ver.d" | tr ' ' '\n' | grep -v "^$out/")

  # the compile's own dependencies outside obj, which it names from there
  compiled=$(ls "$out"/obj/*.d | grep -v __ver.d | xargs sed 's/^[^:]*://; s/\\$//' | tr ' ' '\n' |
    sed -n "s|^\(\.\./.*\)|$out/obj/\1|p; s|^/.*|&|p" | sort -u)
  [ -n "$compiled" ] || fail "GATE_REUSE=1, but $out/obj holds no dependencies of the compile"
  for file in rtl/fi_irx.f "rtl/$name/$name.f" syn/gate_cells.tcl dv/gate/gate_top.sh $verilated $compiled; do
    [ -e "$file" ] || fail "GATE_REUSE=1, but $file, read by the build in $out, is gone"
    [ ! "$file" -nt "$out/build.stamp" ] || fail "GATE_REUSE=1, but $file is newer than the build in $out"
  done
  build_status=0
else
  # the file list of the design with the netlists in place of the unit's RTL
  summary=$out/summary.txt
  rm -rf "$out"
  mkdir -p "$out"
  touch "$out/build.stamp"
  echo "$checksums" >"$out/netlists.sha256"
  echo "$inputs" >"$out/inputs.txt"
  grep -qx -- "-f rtl/$name/$name.f" rtl/fi_irx.f || fail "rtl/$name/$name.f is not in rtl/fi_irx.f"
  grep -vx -- "-f rtl/$name/$name.f" rtl/fi_irx.f >"$out/rtl.f"

  # Cell models written by Yosys from the Liberty functions of the synthesis
  # libraries. Under Verilator the platform's UDP models put the sample index
  # of the fi_ingress netlist one sample ahead of the RTL, while the Liberty
  # functions give the RTL's outputs.
  TMPDIR=/tmp yosys -q -p "tcl syn/gate_cells.tcl $out/cells.v" >"$out/cells.log" 2>&1 ||
    fail "no cell models, see $out/cells.log"

  # Each netlist is flattened with the cell models by Yosys before Verilator
  # reads it, and the wires that only join ports are merged. Verilator's own
  # inlining of the cell instances takes time that grows faster than the square
  # of their number, and builds of 400,000 cells were stopped in it after 31 to
  # 54 minutes. Macros and, in the unit's own netlist, its parts stay instances.
  mkdir -p "$out/flat"
  macros=$(tr '\n' ' ' <rtl/lib/macros/macros.f)
  : >"$out/gate.f"
  flat_start=$(date +%s)
  for file in $netlist $part_netlists; do
    module=$(modules_of "$file" | head -1)
    boxes="read_verilog -lib $macros"

    # every part is a box of the unit's own netlist, whether it comes as a
    # netlist or as RTL, so the boxes are taken from the wrappers
    if [ -n "$parts" ] && [ "$file" = "$netlist" ]; then
      includes=$(sed -n 's/^+incdir+/-I/p' "rtl/$name/$name.f" | tr '\n' ' ')
      boxes="$boxes
      read_verilog -lib $includes $wrappers"
    fi
    TMPDIR=/tmp /usr/bin/time -v -o "$out/flat/$module.time" yosys -q -l "$out/flat/$module.log" -p "
      read_verilog $out/cells.v
      $boxes
      read_verilog $file
      hierarchy -top $module
      proc
      flatten
      opt_clean -purge
      write_verilog -noattr $out/flat/$module.v" >/dev/null 2>&1 ||
      fail "flattening $file failed, see $out/flat/$module.log"
    echo "$out/flat/$module.v" >>"$out/gate.f"
  done
  flat_seconds=$(($(date +%s) - flat_start))

  # RTL parts after the netlists, with the wrappers of netlist parts left out
  if [ -n "$rtl_parts" ]; then
    {
      for part in $gate_parts; do
        echo "+define+FI_GATE_NETLIST_$(tr '[:lower:]' '[:upper:]' <<<"$part")"
      done
      echo "$part_rtl"
      echo "$wrappers"
    } >>"$out/gate.f"
  fi

  # Build. Verilator is run without its own build step, because it would keep
  # the memory of the front end through the C++ compile, and the compile then
  # runs alone.
  eval "vflags=($GATE_VFLAGS)"
  flags=()
  for flag in "${vflags[@]}"; do
    if [ "$flag" = --binary ]; then
      flags+=(--main --exe --timing)
    else
      flags+=("$flag")
    fi
  done
  /usr/bin/time -v -o "$out/build_time.txt" "${VERILATOR:-verilator}" "${flags[@]}" -j "${JOBS:-2}" \
    -Mdir "$out/obj" -o Vtb_top -f "$out/rtl.f" -f "$out/gate.f" -f rtl/lib/macros/macros.f $GATE_SOURCES \
    >"$out/build.log" 2>&1 &&
    /usr/bin/time -v -o "$out/compile_time.txt" make -C "$out/obj" -f Vtb_top.mk -j "${JOBS:-2}" \
      >>"$out/build.log" 2>&1
  build_status=$?
fi

# run with the seed and arguments of the test's line in dv/tb/TESTS
run_status=1
if [ $build_status -eq 0 ]; then
  sim_args=()
  for arg in ${args:-}; do
    [[ $arg == timeout=* ]] || sim_args+=("$arg")
  done
  /usr/bin/time -v -o "$out/run_time$suffix.txt" timeout "${GATE_TIMEOUT:-14400}" stdbuf -oL "$out/obj/Vtb_top" +test="$test" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" "${sim_args[@]}" >"$out/run$suffix.log" 2>&1
  run_status=$?
fi

# figures
wall() {
  [ -s "$1" ] || { echo -; return; }
  awk -F': ' '/Elapsed \(wall clock\)/ {
    n = split($2, t, ":"); s = 0
    for (i = 1; i <= n; i++) s = s * 60 + t[i]
    printf "%d", s
  }' "$1"
}
peak() {
  [ -s "$1" ] || { echo -; return; }
  awk -F': ' '/Maximum resident set size/ { printf "%.2f", $2 / 1048576 }' "$1"
}
cells_count=$(grep -c "_ASAP7_75t_R \|^ *fake[a-z0-9_]* " $netlist $part_netlists | awk -F: '{ n += $NF } END { print n }')
result=$(grep -m 1 "^TEST $test " "$out/run$suffix.log" 2>/dev/null)
if [ $build_status -ne 0 ]; then
  grep -m 10 "%Error" "$out/build.log"
  verdict="FAILED, build"
elif [ $run_status -eq 124 ]; then
  verdict="FAILED, time-out after ${GATE_TIMEOUT:-14400} s"
elif [ $run_status -ne 0 ] || [[ $result != "TEST $test PASS"* ]]; then
  grep -m 5 "^ERROR\|%Error" "$out/run$suffix.log"
  verdict="FAILED, exit $run_status, ${result:-no result line}"
else
  verdict="passed, $result"
fi
selection=""
if [ -n "$parts" ]; then
  selection=" all"
  [ -z "$rtl_parts" ] || selection=$(printf ' %s' ${gate_parts:-none})
  selection=", netlist parts$selection"
fi
if [ -n "$suffix" ]; then
  line=$(printf 'gate_top %s: %s cells%s, test %s on the earlier build, run %s s, run peak %s GB, %s' \
    "$run" "$cells_count" "$selection" "$test" "$(wall "$out/run_time$suffix.txt")" "$(peak "$out/run_time$suffix.txt")" \
    "$verdict")
else
  build_wall=$(wall "$out/build_time.txt")
  compile_wall=$(wall "$out/compile_time.txt")
  [ "$build_wall" = - ] || [ "$compile_wall" = - ] || build_wall=$((build_wall + compile_wall))
  build_peak=$(printf '%s\n%s\n' "$(peak "$out/build_time.txt")" "$(peak "$out/compile_time.txt")" | sort -n | tail -1)
  flat_peak=$(for file in "$out"/flat/*.time; do peak "$file"; echo; done | sort -n | tail -1)
  line=$(printf 'gate_top %s: %s cells%s, flatten %s s, flatten peak %s GB, build %s s, build peak %s GB, run %s s, run peak %s GB, %s' \
    "$run" "$cells_count" "$selection" "$flat_seconds" "$flat_peak" "$build_wall" "$build_peak" \
    "$(wall "$out/run_time.txt")" "$(peak "$out/run_time.txt")" "$verdict")
fi
echo "$line" | tee "$summary"
[[ $verdict == passed* ]]
