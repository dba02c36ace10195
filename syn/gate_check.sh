#!/usr/bin/env bash
# gate-level reset check of synthesized unit netlists in Icarus, from X
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
units=${GATE_UNITS:-"fi_ingress fi_search fi_cpml fi_loops fi_fft fi_ssb fi_pilot fi_ls fi_finterp fi_tinterp fi_eq fi_ctrl"}
netlists=${GATE_NETLISTS:-}
rtl=${GATE_RTL:-0}
cone=${GATE_CONE:-1}
no_reset=${GATE_NO_RESET:-0}
memory_kb=$((${GATE_MEM_GB:-4} * 1024 * 1024))
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models="$(ls "$cells"/*RVT*.v) $cells/empty.v"
status=0

peak() {
  awk '/^peak/ { printf "peak %d MB", $2 / 1024 }' "$1"
}

for unit in $units; do
  out=build/gate/$unit
  [ "$rtl" = 1 ] && out=$out.rtl
  [ "$no_reset" = 1 ] && out=$out.no_reset
  bench=tb_gate_${unit#fi_}
  mkdir -p "$out"
  incdirs=$(python3 syn/flist.py "$PWD" "$unit" --incdirs)
  includes=$(printf -- '-I%s ' rtl/include dv/gate $incdirs)
  start=$(date +%s)

  if [ "$rtl" = 1 ]; then
    design=$(python3 syn/flist.py "$PWD" "$unit")
    libs=""
    # fi_tinterp drives a reg from a continuous assignment, which Icarus
    # accepts only as SystemVerilog
    flags="-g2012"
  else
    # the unit's netlist and those of its parts (fi_eq.u_gram and so on)
    folder=${netlists:-build/synth}
    found=$(ls "$folder/$unit/netlist.v" "$folder/$unit".*/netlist.v 2>/dev/null)
    if [ -z "$netlists" ]; then
      # resynthesize when a netlist is missing or older than the unit's sources
      sources=$(python3 syn/flist.py "$PWD" "$unit")
      stale=0
      [ -s "$folder/$unit/netlist.v" ] || stale=1
      for netlist in $found; do
        [ -z "$(find $sources syn/synth.tcl -newer "$netlist" 2>/dev/null)" ] || stale=1
      done
      if [ $stale = 1 ]; then
        if ! bash syn/synth.sh "$unit"; then
          echo "gate_check $unit: FAILED, no netlist"
          status=1
          continue
        fi
        found=$(ls "$folder/$unit/netlist.v" "$folder/$unit".*/netlist.v 2>/dev/null)
      fi
    fi
    if [ ! -s "$folder/$unit/netlist.v" ]; then
      echo "gate_check $unit: FAILED, no netlist in $folder/$unit"
      status=1
      continue
    fi
    for netlist in $found; do
      echo "gate_check $unit: netlist $netlist $(date -r "$netlist" '+%F %T')"
    done
    libs="$models"
    flags="-g2005"

    # Icarus takes about 10 KB per cell instance, so the netlists are cut to
    # the fan-in cone of the watched outputs to stay within the memory cap
    design=$found
    if [ "$cone" = 1 ]; then
      design=$out/cone.v
      if ! (ulimit -v $memory_kb && /usr/bin/time -f "peak %M KB" python3 dv/gate/gate_cone.py \
        "dv/gate/$bench.v" "$unit" "$design" $found -- $models rtl/lib/macros/*.v) >"$out/cone.log" 2>&1; then
        tail -n 5 "$out/cone.log"
        echo "gate_check $unit: FAILED, cone"
        status=1
        continue
      fi
      grep "^gate_cone $unit: .*watched" "$out/cone.log"
    fi
  fi

  # build and run, each under the memory cap
  if ! (ulimit -v $memory_kb && /usr/bin/time -f "peak %M KB" iverilog $flags $includes -o "$out/sim" \
    -s "$bench" "dv/gate/$bench.v" $design $libs rtl/lib/macros/*.v) >"$out/build.log" 2>&1; then
    tail -n 20 "$out/build.log"
    echo "gate_check $unit: FAILED, build"
    status=1
    continue
  fi
  built=$(date +%s)
  args=""
  [ "$no_reset" = 1 ] && args="+no_reset"
  (ulimit -v $memory_kb &&
    /usr/bin/time -f "peak %M KB" timeout "${GATE_TIMEOUT:-1800}" vvp -n "$out/sim" $args) >"$out/run.log" 2>&1
  finished=$(date +%s)
  grep -v "^VCD\|\$finish\|^peak" "$out/run.log" | tail -n 20
  cut=""
  [ "$rtl" != 1 ] && [ "$cone" = 1 ] && cut="cone $(peak "$out/cone.log"), "
  echo "gate_check $unit: build $((built - start)) s, ${cut}iverilog $(peak "$out/build.log")," \
    "run $((finished - built)) s, $(peak "$out/run.log")"

  # without reset the bench must report an unknown output
  if [ "$no_reset" = 1 ]; then
    if grep -q "^gate_check $unit: FAILED$" "$out/run.log" &&
      grep -q " [1-9][0-9]* with an unknown output$" "$out/run.log"; then
      echo "gate_check $unit: failed without reset, as it must"
    else
      echo "gate_check $unit: FAILED, no unknown output without reset"
      status=1
    fi
  else
    grep -q "^gate_check $unit: passed" "$out/run.log" || status=1
  fi
done
exit $status
