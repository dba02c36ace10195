#!/usr/bin/env bash
# fails on any latch, loop, undriven or multiply driven net that yosys reported
set -u
log=$1
[ -s "$log" ] || { echo "elab: log $log missing"; exit 1; }
grep -q "ELAB_CHECK_DONE" "$log" || { echo "elab: yosys did not reach the end of the script"; exit 1; }
bad=$(grep -E "Latch inferred|found logic loop|is used but has no driver|multiple conflicting drivers|Found and reported [1-9][0-9]* problems|undriven" "$log")
if [ -n "$bad" ]; then
  echo "$bad"
  echo "elab: failed"
  exit 1
fi
echo "elab: no latch, loop, undriven or multiply driven net"
