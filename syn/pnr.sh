#!/usr/bin/env bash
# place and route unit by unit from syn/config.mk and syn/constraint.sdc
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
units=${PNR_UNITS:-"fi_loops fi_pilot fi_ctrl fi_ingress fi_cpml fi_search fi_ls fi_finterp fi_tinterp fi_eq fi_ssb fi_fft"}
cores=${NUM_CORES:-3}
status=0
for unit in $units; do
  work=build/pnr/$unit
  mkdir -p "$work"
  if make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" UNIT="$unit" \
    WORK_HOME="$PWD/$work" NUM_CORES="$cores" >"$work/flow.log" 2>&1; then
    make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" UNIT="$unit" \
      WORK_HOME="$PWD/$work" NUM_CORES="$cores" RUN_SCRIPT="$PWD/syn/pnr_check.tcl" run >"$work/check.log" 2>&1 || true
    if grep -q "^PNR_PASS" "$work/summary.txt" 2>/dev/null; then
      echo "pnr $unit: passed"
    else
      echo "pnr $unit: finished with violations"
      status=1
    fi
  else
    echo "pnr $unit: flow failed, see $work/flow.log"
    status=1
  fi
done
exit $status
