#!/usr/bin/env bash
# synthesize and time one unit, the leaf modules (lib) or the whole design
# (fi_irx), or only link the whole design from the unit netlists (link)
set -uo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
target=${1:-fi_irx}
jobs=${SYNTH_JOBS:-3}
units="fi_ingress fi_search fi_cpml fi_loops fi_fft fi_ssb fi_pilot fi_ls fi_finterp fi_tinterp fi_eq fi_ctrl"

# fi_eq flattened does not map within the memory cap, so every instance
# directly under it is mapped alone as UNIT.INSTANCE and the unit run links them
export parts_fi_eq="u_ctl u_fac u_fac_fifo u_front u_side u_gram u_load u_wgt u_apply u_out"

# leaf modules at the parameters the units use most: tag module parameters
leaves=(
  "fi_fifo_64x16 fi_fifo WIDTH=64 DEPTH_LOG2=4"
  "fi_fifo_128x64 fi_fifo WIDTH=128 DEPTH_LOG2=6"
  "fi_reg_slice_128 fi_reg_slice WIDTH=128"
  "fi_ram_sp_128x3276 fi_ram_sp WIDTH=128 DEPTH=3276 ADDR_W=12"
  "fi_ram_1r1w_64x128 fi_ram_1r1w WIDTH=64 DEPTH=128 ADDR_W=7"
  "fi_cmul_16 fi_cmul A_W=16 B_W=16 OUT_W=16 SHIFT=15"
  "fi_cordic_rot fi_cordic W=18 ITER=16 ANGLE_W=16 VECTORING=0"
  "fi_cordic_vec fi_cordic W=18 ITER=16 ANGLE_W=16 VECTORING=1"
  "fi_recip_16 fi_recip W=16"
  "fi_norm_32 fi_norm W=32 SHIFT_W=5"
  "fi_gold fi_gold"
)

mkdir -p build/synth

# one run: tag module parameters...
run_one() {
  local tag=$1 module=$2
  shift 2
  local out=build/synth/$tag
  local part="" parts_name=parts_$module
  local parts=${!parts_name:-}
  if [[ $tag == *.* ]]; then
    part=${tag#*.}
    parts=""
  fi
  mkdir -p "$out"
  rm -f "$out/timing.txt" "$out/netlist.v" "$out/netlist_timed.v" "$out/model.lib"
  # a memory cap per run keeps a runaway unit from starving the machine
  if (ulimit -v $((${SYNTH_MEM_GB:-8} * 1024 * 1024)) &&
    UNIT=$module TAG=$tag PART=$part PARTS=$parts PARAMS="$*" timeout "${SYNTH_TIMEOUT:-10800}" \
      yosys -q -l "$out/synth.log" -c syn/synth.tcl) >"$out/run.out" 2>&1 &&
    grep -q "^SYNTH_DONE $tag" "$out/run.out" && [ -s "$out/timing.txt" ]; then
    :
  else
    echo "synth $tag: FAILED, see $out/synth.log"
    return 1
  fi

  # a run passes only with a worst setup slack and no negative setup or reset slack
  local setup reset
  setup=$(awk '$1 == "setup" && $2 == "worst_slack" { print $3 }' "$out/timing.txt")
  reset=$(awk '$1 == "reset" && $2 == "worst_slack" { print $3 }' "$out/timing.txt")
  if awk -v setup="$setup" -v reset="$reset" 'BEGIN {
    number = "^[-+]?[0-9]+([.][0-9]+)?$"
    # figures are rounded to 0.1 ps, so -0.0 is a negative slack
    ok = setup ~ number && setup !~ /^-/ && (reset == "none" || (reset ~ number && reset !~ /^-/))
    exit !ok
  }'; then
    echo "synth $tag: done"
  else
    echo "synth $tag: FAILED timing, setup worst_slack ${setup:-missing}, reset worst_slack ${reset:-missing}, see $out/timing.txt"
    return 1
  fi
}

# the work list, one run per line, parts ahead of the units that link them
runs=build/synth/runs_$target.txt
linked=build/synth/linked_$target.txt
: >$linked
case $target in
  fi_irx)
    for unit in $units; do
      echo "$unit $unit"
    done >$runs
    ;;
  link)
    : >$runs
    ;;
  lib)
    printf '%s\n' "${leaves[@]}" >$runs
    ;;
  *)
    printf '%s\n' "${leaves[@]}" | awk -v tag="$target" '$1 == tag' >$runs
    [ -s $runs ] || echo "$target ${target%%.*}" >$runs
    ;;
esac
while read -r line; do
  tag=${line%% *}
  parts_name=parts_${tag//./_}
  if [ -n "${!parts_name:-}" ]; then
    echo "$tag $tag" >>$linked
    for part in ${!parts_name}; do
      echo "$tag.$part $tag"
    done
  else
    echo "$line"
  fi
done <$runs >$runs.next
mv $runs.next $runs

status=0
export -f run_one
if ! xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <$runs; then
  status=1
fi
if ! xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <$linked; then
  status=1
fi

# the whole design links what exists, a failed unit as an empty box
if [ "$target" = fi_irx ] || [ "$target" = link ]; then
  run_one fi_irx fi_irx || status=1
fi

# summary: cells, area, worst setup slack and its path for every run
{
  printf '%-20s %9s %11s %10s %6s %9s  %s\n' run cells area_um2 slack_ps viol reset_ps "worst path"
  while read -r tag _; do
    stat=build/synth/$tag/stat.txt
    timing=build/synth/$tag/timing.txt
    if [ ! -s "$timing" ]; then
      printf '%-20s %9s %11s %10s %6s %9s  %s\n' "$tag" - - - - - "not timed"
      continue
    fi
    cells=$(awk '/ cells$/ { value = $1 } END { print value }' "$stat")
    area=$(awk '/Chip area/ { value = $NF } END { printf "%.0f", value }' "$stat")
    slack=$(awk '$1 == "setup" && $2 == "worst_slack" { print $3 }' "$timing")
    viol=$(awk '/^setup violating_endpoints/ { print $3 }' "$timing")
    reset=$(awk '$1 == "reset" && $2 == "worst_slack" { print $3 }' "$timing")
    path=$(awk '/^worst paths/ { getline; $1 = ""; print; exit }' "$timing")
    printf '%-20s %9s %11s %10s %6s %9s %s\n' "$tag" "$cells" "$area" "$slack" "$viol" "${reset:-missing}" "$path"
  done < <(cat $runs $linked; [ "$target" = fi_irx ] || [ "$target" = link ] && echo fi_irx)
} >build/synth/summary_$target.txt
cat build/synth/summary_$target.txt
if [ -s build/synth/fi_irx/timing.txt ] && { [ "$target" = fi_irx ] || [ "$target" = link ]; }; then
  sed -n '/^linked instances/,$p' build/synth/fi_irx/timing.txt
fi
exit $status
