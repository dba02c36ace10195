#!/usr/bin/env bash
# gate-level reset check of synthesized unit netlists in Icarus, from X
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
units=${GATE_UNITS:-"fi_ingress fi_ctrl"}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
status=0

for unit in $units; do
  out=build/synth/gate_$unit
  netlist=build/synth/$unit/netlist.v
  bench=tb_gate_${unit#fi_}
  mkdir -p "$out"

  # resynthesize when the netlist is missing or older than the unit's sources
  sources=$(python3 syn/flist.py "$PWD" "$unit")
  if [ ! -s "$netlist" ] || [ -n "$(find $sources syn/synth.tcl -newer "$netlist" 2>/dev/null)" ]; then
    if ! bash syn/synth.sh "$unit"; then
      echo "gate_check $unit: FAILED, no netlist"
      status=1
      continue
    fi
  fi

  if ! iverilog -g2005 -I rtl/include -I dv/gate -o "$out/sim" -s "$bench" "dv/gate/$bench.v" "$netlist" \
    "$cells"/*RVT*.v "$cells"/empty.v rtl/lib/macros/*.v >"$out/build.log" 2>&1; then
    tail -n 20 "$out/build.log"
    echo "gate_check $unit: FAILED, build"
    status=1
    continue
  fi
  timeout 600 vvp -n "$out/sim" >"$out/run.log" 2>&1
  grep -v "^VCD\|^\$finish" "$out/run.log" | tail -n 20
  grep -q "^gate_check $unit: passed" "$out/run.log" || status=1
done
exit $status
