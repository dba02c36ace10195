#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
build=build/formal
jobs=${FORMAL_JOBS:-4}
export TMPDIR=/tmp
mkdir -p "$build"

# file:task:kind, kind being prove, bmc <depth> or cover <depth>
proofs=(
  "fi_fifo:flop:prove"
  "fi_fifo:ram:prove"
  "fi_fifo:flop_cover:cover 14"
  "fi_fifo:ram_cover:cover 14"
  "fi_reg_slice:prove:prove"
  "fi_reg_slice:cover:cover 10"
  "fi_fft_ring:prove:prove"
  "fi_fft_ring:cover:cover 12"
  "fi_fft_capture:prove:prove"
  "fi_fft_capture:cover:cover 16"
  "fi_fft_capture:head:prove"
  "fi_fft_capture:head_cover:cover 26"
  "fi_cpml:prove:prove"
  "fi_cpml:cover:cover 24"
  "fi_ctrl_jobs:invariants:prove"
  "fi_ctrl_jobs:bounded:bmc 10"
  "fi_ctrl_jobs:order:bmc 12"
  "fi_ctrl_jobs:progress:bmc 10"
  "fi_ctrl_jobs:cover:cover 12"
  "fi_ctrl_dispatch:order:bmc 20"
  "fi_ctrl_dispatch:progress:prove"
  "fi_ctrl_dispatch:cover:cover 24"
)

# FORMAL_ONLY keeps the tasks and checker builds of the named harnesses (space separated)
if [ -n "${FORMAL_ONLY:-}" ]; then
  keep=()
  for entry in "${proofs[@]}"; do
    for name in $FORMAL_ONLY; do
      [ "${entry%%:*}" = "$name" ] && keep+=("$entry")
    done
  done
  if [ ${#keep[@]} -eq 0 ]; then
    echo "formal: no task of $FORMAL_ONLY"
    echo "formal: 0 passed, 1 failed"
    exit 1
  fi
  proofs=("${keep[@]}")
fi

for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla verilator; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: missing tool $tool"
    echo "formal: 0 passed, 1 failed"
    exit 1
  fi
done

run_one() {
  local entry=$1
  local file=${entry%%:*}
  local rest=${entry#*:}
  local task=${rest%%:*}
  local dir=build/formal/${file}_$task
  rm -rf "$dir"
  # one work folder per task, since tasks sharing a prefix share a status database
  timeout 540 sby -f -d "$dir" "dv/formal/$file.sby" "$task" >"$dir.log" 2>&1
}
export -f run_one

start=$(date +%s)
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "{}"'

passed=0
failed=0
for entry in "${proofs[@]}"; do
  file=${entry%%:*}
  rest=${entry#*:}
  task=${rest%%:*}
  kind=${rest#*:}
  dir=$build/${file}_$task
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
  [ -n "$status" ] || status=ERROR
  seconds=$(grep -o 'Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* ([0-9]*)' "$dir/logfile.txt" 2>/dev/null |
    sed -E 's/.*\(([0-9]+)\)/\1/' | tail -n 1)
  detail=""
  if [ "$status" != PASS ]; then
    detail=$(grep -oE 'failed assertion .*|unreached cover statements?.*|ERROR.*|TIMEOUT.*' \
      "$dir/logfile.txt" 2>/dev/null | head -n 2 | tr '\n' ' ')
  fi
  printf '%-28s %-10s %-6s %4ss %s\n' "$file:$task" "$kind" "$status" "${seconds:-?}" "$detail"
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

# the same properties as concurrent assertions must build in verilator
sva=(
  "fi_fifo:-f rtl/lib/lib.f -f rtl/lib/macros/macros.f"
  "fi_reg_slice:-f rtl/lib/lib.f -f rtl/lib/macros/macros.f"
  "fi_fft_ring:+incdir+rtl/include -f rtl/lib/lib.f -f rtl/lib/macros/macros.f rtl/fft/fi_fft_ring.v"
  "fi_fft_capture:+incdir+rtl/include +incdir+rtl/fft -f rtl/lib/lib.f -f rtl/lib/macros/macros.f rtl/fft/fi_fft_capture.v dv/sva/fi_fft_capture_sva.sv"
  "fi_cpml:+incdir+rtl/include -f rtl/lib/lib.f -f rtl/lib/macros/macros.f -f rtl/cpml/cpml.f"
  "fi_ctrl_jobs:+incdir+rtl/include -f rtl/ctrl/ctrl.f"
  "fi_ctrl_dispatch:+incdir+rtl/include -f rtl/ctrl/ctrl.f"
)
for entry in "${sva[@]}"; do
  top=${entry%%:*}
  if [ -n "${FORMAL_ONLY:-}" ] && ! [[ " $FORMAL_ONLY " == *" $top "* ]]; then
    continue
  fi
  sources=${entry#*:}
  log=$build/sva_$top.log
  # shellcheck disable=SC2086
  if verilator --lint-only --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTITOP \
      $sources "dv/sva/${top}_formal_sva.sv" --top-module "$top" >"$log" 2>&1; then
    printf '%-28s %-10s %-6s\n' "$top:sva" "verilator" PASS
    passed=$((passed + 1))
  else
    printf '%-28s %-10s %-6s see %s\n' "$top:sva" "verilator" FAIL "$log"
    failed=$((failed + 1))
  fi
done

echo "formal: run took $(($(date +%s) - start)) s"
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
