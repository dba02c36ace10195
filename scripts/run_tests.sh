#!/usr/bin/env bash
# runs each test target in parallel and sums the closing lines
set -u
jobs=$1
shift
mkdir -p build/logs
status=0
total_pass=0
total_fail=0

run_one() {
  local target=$1
  local log=build/logs/$target.log
  if make --no-print-directory "$target" >"$log" 2>&1; then
    echo "$target ok"
  else
    echo "$target exit-nonzero"
  fi
}
export -f run_one

# the top-level tests take longest, so they start first
order=()
for target in "$@"; do
  [ "$target" = test_top ] && order=("$target" "${order[@]}") || order+=("$target")
done
printf '%s\n' "${order[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}' >build/logs/summary.txt

for target in "$@"; do
  log=build/logs/$target.log
  unit=${target#test_}
  line=$(grep -E "^$unit: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  result=$(grep "^$target " build/logs/summary.txt | awk '{print $2}')
  if [ -z "$line" ]; then
    echo "$target: no closing line (result $result), counted as one failure"
    tail -n 20 "$log"
    total_fail=$((total_fail + 1))
    status=1
    continue
  fi
  pass=$(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\1/')
  fail=$(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\2/')
  echo "$line"
  grep -E "^$unit: known failing" "$log" || true
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + fail))
  if [ "$fail" -ne 0 ] || [ "$result" != ok ]; then
    status=1
  fi
done

echo "test: $total_pass passed, $total_fail failed"
exit $status
