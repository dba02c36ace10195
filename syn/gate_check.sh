#!/usr/bin/env bash
# gate-level reset check of synthesized unit netlists in Icarus, from X
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
units=${GATE_UNITS:-"fi_ingress fi_search fi_cpml fi_loops fi_fft fi_ssb fi_pilot fi_ls fi_finterp fi_tinterp fi_eq fi_ctrl"}
netlists=${GATE_NETLISTS:-}
folder=${netlists:-build/synth}
rtl=${GATE_RTL:-0}
cone=${GATE_CONE:-1}
no_reset=${GATE_NO_RESET:-0}
memory_kb=$((${GATE_MEM_GB:-4} * 1024 * 1024))
cone_memory_kb=$((${GATE_CONE_MEM_GB:-6} * 1024 * 1024))
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models="$(ls "$cells"/*RVT*.v) $cells/empty.v"
parts_fi_eq=$(ls dv/gate/tb_gate_eq_*.v | sed 's/.*tb_gate_eq_\(.*\)\.v/u_\1/')
status=0

peak() {
  awk '/^peak/ { printf "peak %d MB", $2 / 1024 }' "$1"
}

# the watched ports of a testbench, from dv/gate/<bench>.ports: one unit port a line,
# separated by commas, as the testbench includes the file as its watched concatenation
# (the ports of low_in_reset are in that list as well)
watched_ports() {
  tr ',' ' ' <"$1"
}

# one simulation: run name, testbench, top module, netlists, further sources
check() {
  local run=$1 bench=$2 top=$3 found=$4 extra=$5
  local out=build/gate/$run design flags libs cut args start built finished
  [ "$rtl" = 1 ] && out=$out.rtl
  [ "$no_reset" = 1 ] && out=$out.no_reset
  mkdir -p "$out"
  start=$(date +%s)

  if [ "$rtl" = 1 ]; then
    design=$found
    libs=""
    # fi_tinterp drives a reg from a continuous assignment, which Icarus
    # accepts only as SystemVerilog
    flags="-g2012"
  else
    for netlist in $found; do
      echo "gate_check $run: netlist $netlist $(date -r "$netlist" '+%F %T')"
    done
    libs="$models"
    flags="-g2005"

    # Icarus takes about 10 KB per cell instance, so the netlists are cut to
    # the fan-in cone of the watched outputs to stay within the memory cap.
    # Yosys needs about 3.5 GB to read a netlist of 400,000 cells, so the cut
    # has a cap of its own.
    design=$found
    if [ "$cone" = 1 ]; then
      design=$out/cone.v
      if ! (ulimit -v $cone_memory_kb && CONE_TOP=$top CONE_NETLIST="$found" CONE_OUT=$design \
        CONE_PORTS="$(watched_ports "dv/gate/$bench.ports")" CONE_LIB="$(printf '%s\n' $extra | grep '_parts\.v$')" \
        CONE_INCDIRS="rtl/include dv/gate $incdirs" \
        /usr/bin/time -f "peak %M KB" yosys -q -l "$out/cone.log" -c dv/gate/gate_cone.tcl) >"$out/cone.out" 2>&1 ||
        ! grep -q "^gate_cone $top: .*watched" "$out/cone.out"; then
        tail -n 5 "$out/cone.out"
        echo "gate_check $run: FAILED, cone"
        return 1
      fi
      grep "^gate_cone $top: .*watched" "$out/cone.out"
    fi
  fi

  # build and run, each under the memory cap
  if ! (ulimit -v $memory_kb && /usr/bin/time -f "peak %M KB" iverilog $flags $includes -o "$out/sim" \
    -s "$bench" "dv/gate/$bench.v" $design $extra $libs rtl/lib/macros/*.v) >"$out/build.log" 2>&1; then
    tail -n 20 "$out/build.log"
    echo "gate_check $run: FAILED, build"
    return 1
  fi
  built=$(date +%s)
  args=""
  [ "$no_reset" = 1 ] && args="+no_reset"
  (ulimit -v $memory_kb &&
    /usr/bin/time -f "peak %M KB" timeout "${GATE_TIMEOUT:-1800}" vvp -n "$out/sim" $args) >"$out/run.log" 2>&1
  finished=$(date +%s)
  grep -v "^VCD\|\$finish\|^peak" "$out/run.log" | tail -n 20
  cut=""
  [ "$rtl" != 1 ] && [ "$cone" = 1 ] && cut="cone $(peak "$out/cone.out"), "
  echo "gate_check $run: build $((built - start)) s, ${cut}iverilog $(peak "$out/build.log")," \
    "run $((finished - built)) s, $(peak "$out/run.log")"

  # without reset the bench must report an unknown output
  if [ "$no_reset" = 1 ]; then
    if grep -q "^gate_check $run: FAILED$" "$out/run.log" &&
      grep -q " [1-9][0-9]* with an unknown output$" "$out/run.log"; then
      echo "gate_check $run: failed without reset, as it must"
      return 0
    fi
    echo "gate_check $run: FAILED, no unknown output without reset"
    return 1
  fi
  grep -q "^gate_check $run: passed" "$out/run.log"
}

for unit in $units; do
  bench=tb_gate_${unit#fi_}
  if [ ! -f "dv/gate/$bench.v" ]; then
    echo "gate_check $unit: FAILED, no testbench dv/gate/$bench.v"
    status=1
    continue
  fi
  sources=$(python3 syn/flist.py "$PWD" "$unit")
  incdirs=$(python3 syn/flist.py "$PWD" "$unit" --incdirs)
  includes=$(printf -- '-I%s ' rtl/include dv/gate $incdirs)
  parts_name=parts_$unit
  parts=${!parts_name:-}

  if [ "$rtl" = 1 ]; then
    check "$unit" "$bench" "$unit" "$sources" "" || status=1
    for part in $parts; do
      check "$unit.$part" "${bench}_${part#u_}" "${unit}_$part" "$sources" "dv/gate/${unit}_parts.v" || status=1
    done
    continue
  fi

  # the unit's netlist and those of its parts (fi_eq.u_gram and so on)
  found=$(ls "$folder/$unit/netlist.v" "$folder/$unit".*/netlist.v 2>/dev/null)
  if [ -z "$netlists" ]; then
    # resynthesize when a netlist is missing or older than the unit's sources
    stale=0
    [ -s "$folder/$unit/netlist.v" ] || stale=1
    for netlist in $found; do
      [ -z "$(find $sources syn/synth.tcl -newer "$netlist" 2>/dev/null)" ] || stale=1
    done
    if [ $stale = 1 ] && ! bash syn/synth.sh "$unit"; then
      echo "gate_check $unit: FAILED, no netlist"
      status=1
      continue
    fi
  fi
  if [ ! -s "$folder/$unit/netlist.v" ]; then
    echo "gate_check $unit: FAILED, no netlist in $folder/$unit"
    status=1
    continue
  fi
  if [ -z "$parts" ]; then
    check "$unit" "$bench" "$unit" "$folder/$unit/netlist.v" "" || status=1
    continue
  fi

  # Linked with its parts, the cone of fi_eq is too large for Icarus, so
  # each part is checked alone and the unit's own netlist with the RTL of
  # its parts.
  own_rtl=$(printf '%s\n' $sources | grep -v "/$unit\.v$")
  check "$unit" "$bench" "$unit" "$folder/$unit/netlist.v" "dv/gate/${unit}_parts.v $own_rtl" || status=1
  for part in $parts; do
    if [ ! -s "$folder/$unit.$part/netlist.v" ]; then
      echo "gate_check $unit.$part: FAILED, no netlist in $folder/$unit.$part"
      status=1
      continue
    fi
    check "$unit.$part" "${bench}_${part#u_}" "${unit}_$part" "$folder/$unit.$part/netlist.v" "" || status=1
  done
done
exit $status
