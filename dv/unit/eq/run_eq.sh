#!/usr/bin/env bash
# builds the fi_eq testbench, runs every case and prints the summary line
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
build=build/eq
jobs=${EQ_JOBS:-${JOBS:-4}}
mkdir -p "$build"
passed=0
failed=0

fail() {
  echo "FAIL $1"
  failed=$((failed + 1))
}

# stimulus and expected values from the model, written while the testbench builds
rm -rf "$build/cases" "$build/results"
mkdir -p "$build/results"
python3 dv/unit/eq/gen_cases.py "$build/cases" >"$build/gen.log" 2>&1 &
gen_pid=$!

# the design is large, so C++ is compiled without optimization to keep the build short
verilator --cc --exe --build --main --timing --assert -j "$jobs" \
  -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "VM_PARALLEL_BUILDS=1 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -f rtl/lib/lib.f -f rtl/lib/macros/macros.f -f rtl/eq/eq.f \
  dv/sva/fi_fifo_sva.sv dv/sva/fi_recip_sva.sv dv/sva/fi_ram_1r1w_sva.sv dv/sva/fi_reg_slice_sva.sv \
  dv/sva/fi_eq_sva.sv dv/sva/fi_eq_ctl_sva.sv dv/sva/fi_eq_front_sva.sv dv/sva/fi_eq_bnorm_fold_sva.sv \
  dv/sva/fi_eq_apply_sva.sv dv/sva/fi_eq_out_sva.sv \
  dv/unit/eq/tb_eq.sv --top-module tb_eq -Mdir "$build/obj" >"$build/build.log" 2>&1
build_code=$?

if ! wait "$gen_pid"; then
  fail "case generation (see $build/gen.log)"
  echo "eq: $passed passed, $failed failed"
  exit 1
fi
if [ $build_code -ne 0 ]; then
  fail "testbench build (see $build/build.log)"
  echo "eq: $passed passed, $failed failed"
  exit 1
fi

# one case: simulation, then the accuracy check, each leaving its own result file
run_case() {
  local build=$1 name=$2
  local dir=$build/cases/$name log=$build/$name.log out=$build/results/$name
  # shellcheck disable=SC2046
  timeout 300 "$build/obj/Vtb_eq" +case="$dir" $(cat "$dir/cfg.txt") +verilator+rand+reset+2 >"$log" 2>&1
  echo $? >"$out.sim"
  python3 dv/unit/eq/check_accuracy.py "$dir" >"$build/$name.acc" 2>&1
  echo $? >"$out.acc"
}
export -f run_case

ls "$build/cases" | xargs -P "$jobs" -I{} bash -c 'run_case "$@"' _ "$build" {}

for dir in "$build"/cases/*/; do
  name=$(basename "$dir")
  log="$build/$name.log"
  code=$(cat "$build/results/$name.sim" 2>/dev/null || echo missing)
  if [ "$code" = 0 ] && grep -q "^PASS" "$log" && ! grep -q "%Error\|ERROR\|Assertion failed" "$log"; then
    passed=$((passed + 1))
    sed -n "s/^THROUGHPUT/THROUGHPUT $name:/p" "$log"
    [ "$name" = thru_r4 ] && grep "^LATENCY" "$log"
    true
  else
    fail "$name (exit $code, see $log)"
    grep -m 5 "ERROR\|%Error\|FAIL\|Assertion" "$log"
    continue
  fi
  if [ "$(cat "$build/results/$name.acc" 2>/dev/null)" = 0 ]; then
    passed=$((passed + 1))
    grep "^ACCURACY\|^IRC\|^EVM" "$build/$name.acc"
  else
    fail "$name accuracy"
    cat "$build/$name.acc"
  fi
done

echo "eq: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
