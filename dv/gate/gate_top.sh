#!/usr/bin/env bash
# top-level test on the RTL of fi_irx with the synthesized netlist of one unit
set -uo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
unit=$1
netlists=$2
test=$3
units="fi_ingress fi_search fi_cpml fi_loops fi_fft fi_ssb fi_pilot fi_ls fi_finterp fi_tinterp fi_eq fi_ctrl"
out=build/gate_top/$unit

fail() {
  echo "gate_top $unit: FAILED, $*"
  exit 1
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
# UNIT.INSTANCE, whose modules its own netlist instantiates.
parts=$(ls "$netlists"/"$unit".*/netlist.v 2>/dev/null | sort)
for module in $(awk '/^module / { sub(/\(.*/, "", $2); print $2 }' $netlist $parts); do
  [ "$module" = "$unit" ] || [[ $module == ${unit}_* ]] || fail "netlist module $module is not part of $unit"
done

# the file list of the design with the netlists in place of the unit's RTL
rm -rf "$out"
mkdir -p "$out"
name=${unit#fi_}
grep -vx -- "-f rtl/$name/$name.f" rtl/fi_irx.f >"$out/rtl.f"
[ "$(wc -l <"$out/rtl.f")" -lt "$(wc -l <rtl/fi_irx.f)" ] || fail "rtl/$name/$name.f is not in rtl/fi_irx.f"

# Cell models written by Yosys from the Liberty functions of the synthesis
# libraries. Under Verilator the platform's UDP models put the sample index
# of the fi_ingress netlist one sample ahead of the RTL, while the Liberty
# functions give the RTL's outputs.
TMPDIR=/tmp yosys -q -p "tcl syn/gate_cells.tcl $out/cells.v" >"$out/cells.log" 2>&1 ||
  fail "no cell models, see $out/cells.log"

# Each netlist is flattened with the cell models by Yosys before Verilator
# reads it, and the wires that only join ports are merged. Verilator's own
# inlining of the cell instances takes time that grows faster than the square
# of their number, and no longer finishes at 400,000 cells. Macros and the
# modules of the other netlists stay instances.
mkdir -p "$out/flat"
macros=$(tr '\n' ' ' <rtl/lib/macros/macros.f)
: >"$out/gate.f"
flat_start=$(date +%s)
for file in $netlist $parts; do
  module=$(awk '/^module / { sub(/\(.*/, "", $2); print $2; exit }' "$file")
  others=""
  for other in $netlist $parts; do
    [ "$other" = "$file" ] || others="$others $other"
  done
  TMPDIR=/tmp /usr/bin/time -v -o "$out/flat/$module.time" yosys -q -l "$out/flat/$module.log" -p "
    read_verilog $out/cells.v
    read_verilog -lib $macros $others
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

# run with the seed and arguments of the test's line in dv/tb/TESTS
run_status=1
if [ $build_status -eq 0 ]; then
  sim_args=()
  for arg in ${args:-}; do
    [[ $arg == timeout=* ]] || sim_args+=("$arg")
  done
  /usr/bin/time -v -o "$out/run_time.txt" timeout "${GATE_TIMEOUT:-14400}" stdbuf -oL "$out/obj/Vtb_top" +test="$test" \
    +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" "${sim_args[@]}" >"$out/run.log" 2>&1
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
cells_count=$(grep -c "_ASAP7_75t_R \|^ *fake[a-z0-9_]* " $netlist $parts | awk -F: '{ n += $NF } END { print n }')
result=$(grep -m 1 "^TEST $test " "$out/run.log" 2>/dev/null)
if [ $build_status -ne 0 ]; then
  grep -m 10 "%Error" "$out/build.log"
  verdict="FAILED, build"
elif [ $run_status -eq 124 ]; then
  verdict="FAILED, time-out after ${GATE_TIMEOUT:-14400} s"
elif [ $run_status -ne 0 ] || [[ $result != "TEST $test PASS"* ]]; then
  grep -m 5 "^ERROR\|%Error" "$out/run.log"
  verdict="FAILED, ${result:-exit $run_status, no result line}"
else
  verdict="passed, $result"
fi
build_wall=$(wall "$out/build_time.txt")
compile_wall=$(wall "$out/compile_time.txt")
[ "$build_wall" = - ] || [ "$compile_wall" = - ] || build_wall=$((build_wall + compile_wall))
build_peak=$(printf '%s\n%s\n' "$(peak "$out/build_time.txt")" "$(peak "$out/compile_time.txt")" | sort -n | tail -1)
flat_peak=$(for file in "$out"/flat/*.time; do peak "$file"; echo; done | sort -n | tail -1)
line=$(printf 'gate_top %s: %s cells, flatten %s s, flatten peak %s GB, build %s s, build peak %s GB, run %s s, run peak %s GB, %s' \
  "$unit" "$cells_count" "$flat_seconds" "$flat_peak" "$build_wall" "$build_peak" \
  "$(wall "$out/run_time.txt")" "$(peak "$out/run_time.txt")" "$verdict")
echo "$line" | tee "$out/summary.txt"
[[ $verdict == passed* ]]
