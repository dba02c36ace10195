#!/usr/bin/env bash
# place and route unit by unit from syn/config.mk and syn/constraint.sdc
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
units=${PNR_UNITS:-"fi_ctrl fi_ingress fi_cpml fi_loops fi_search fi_pilot fi_ls fi_finterp fi_tinterp fi_eq fi_ssb fi_fft"}
status=0
for unit in $units; do
  work=build/pnr/$unit
  mkdir -p "$work"
  if make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" UNIT="$unit" \
      WORK_HOME="$PWD/$work" NUM_CORES="$(nproc)" >"$work/flow.log" 2>&1; then
    echo "pnr $unit: flow finished"
  else
    echo "pnr $unit: flow failed, see $work/flow.log"
    status=1
  fi
done
exit $status
