#!/usr/bin/env bash
# gate-level reset check of the synthesized fi_ingress netlist in Icarus, from X
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
unit=fi_ingress
out=build/synth/gate_$unit
netlist=build/synth/$unit/netlist.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$out"

# resynthesize when the netlist is missing or older than the unit's sources
sources=$(python3 syn/flist.py "$PWD" "$unit")
if [ ! -s "$netlist" ] || [ -n "$(find $sources syn/synth.tcl -newer "$netlist" 2>/dev/null)" ]; then
  bash syn/synth.sh "$unit" || { echo "gate_check $unit: FAILED, no netlist"; exit 1; }
fi

if ! iverilog -g2005 -o "$out/sim" -s tb_gate_ingress dv/gate/tb_gate_ingress.v "$netlist" \
  "$cells"/*RVT*.v "$cells"/empty.v rtl/lib/macros/*.v >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "gate_check $unit: FAILED, build"
  exit 1
fi
timeout 600 vvp -n "$out/sim" >"$out/run.log" 2>&1
grep -v "^VCD\|^\$finish" "$out/run.log" | tail -n 20
grep -q "^gate_check $unit: passed" "$out/run.log"
