#!/usr/bin/env bash
# place and route the blocks of syn/pnr_blocks.txt from syn/config.mk and syn/constraint.sdc
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
list=syn/pnr_blocks.txt
cores=${NUM_CORES:-3}
parallel=${PNR_PARALLEL:-1}

# two layouts at a time is the limit of the machine
if ! [[ $parallel =~ ^[12]$ ]]; then
  echo "pnr: PNR_PARALLEL must be 1 or 2"
  exit 1
fi

# blocks to run
listed=$(awk '$1 !~ /^#/ && NF >= 3 { print $1 }' $list)
blocks=${PNR_BLOCKS:-$listed}
for block in $blocks; do
  if ! grep -qx "$block" <<<"$listed"; then
    echo "pnr: $block is not in $list"
    exit 1
  fi
done

# every parameter of a block line must be one of its top module and every flow
# setting one of the flow, because both would be ignored under a wrong name
for block in $blocks; do
  read -r _ unit top settings < <(awk -v block="$block" '$1 == block' $list)
  # no match is an answer here, so the search must not end the script under
  # errexit before the message below
  files=$(python3 syn/flist.py . "$unit" | xargs grep -lE "^\s*module\s+$top\b" || true)
  file=${files%%$'\n'*}
  if [ -z "$file" ]; then
    echo "pnr: $block: no module $top in the files of $unit"
    exit 1
  fi
  header=$(awk -v top="$top" '$0 ~ "^[ \t]*module[ \t]+" top "([^A-Za-z0-9_]|$)" { inside = 1 }
    inside { print } inside && /\);/ { exit }' "$file")
  for setting in $settings; do
    [[ $setting == -D* ]] && continue
    name=${setting%%=*}
    if [[ $setting == @* ]]; then
      name=${name#@}
      if ! grep -q "^$name:" "$FLOW_HOME/scripts/variables.yaml"; then
        echo "pnr: $block: the flow has no setting $name"
        exit 1
      fi
    elif ! grep -qE "parameter\s+(integer\s+|\[[^]]*\]\s*)?$name\b" <<<"$header"; then
      echo "pnr: $block: $top has no parameter $name"
      exit 1
    fi
  done
done

# one block: flow, sign-off check, run time and peak memory
run_block() {
  local block=$1
  local work=build/pnr/$block
  local flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" BLOCK="$block"
    WORK_HOME="$PWD/$work" NUM_CORES="$cores")
  # a fresh folder, because the flow keeps the stages of an earlier run whose
  # inputs look older than its results and would report that layout again
  rm -rf "$work"
  mkdir -p "$work"

  # the flow runs in its own process group and is stopped with make pnr,
  # because an orphaned layout would hold one of the two slots for hours
  setsid /usr/bin/time -v -o "$work/time.txt" "${flow[@]}" >"$work/flow.log" 2>&1 &
  local group=$!
  trap 'kill -- -$group 2>/dev/null; exit 143' TERM INT
  if ! wait $group; then
    echo "pnr $block: flow failed, see $work/flow.log"
    return 1
  fi
  trap - TERM INT
  "${flow[@]}" RUN_SCRIPT="$PWD/syn/pnr_check.tcl" run >"$work/check.log" 2>&1 || true
  if [ -f "$work/summary.txt" ]; then
    awk -F': ' '/Elapsed \(wall clock\)/ { print "run_time " $2 }
      /Maximum resident set size/ { printf "peak_memory_mb %.0f\n", $2 / 1024 }' "$work/time.txt" >>"$work/summary.txt"
  fi
  if grep -q "^PNR_PASS" "$work/summary.txt" 2>/dev/null; then
    echo "pnr $block: passed"
  else
    echo "pnr $block: failed, see $work/summary.txt and $work/check.log"
    return 1
  fi
}

status=0
running=0
trap 'kill $(jobs -p) 2>/dev/null; wait; exit 143' TERM INT
for block in $blocks; do
  if [ $running -ge "$parallel" ]; then
    wait -n || status=1
    running=$((running - 1))
  fi
  run_block "$block" &
  running=$((running + 1))
done
while [ $running -gt 0 ]; do
  wait -n || status=1
  running=$((running - 1))
done
exit $status
