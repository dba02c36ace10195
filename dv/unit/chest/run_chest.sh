#!/usr/bin/env bash
# builds the chain testbench, writes the cases and runs them; prints the summary line
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
build=build/chest
mkdir -p "$build"

passed=0
failed=0

finish() {
  echo "chest: $passed passed, $failed failed"
  if [ "$failed" -ne 0 ]; then exit 1; fi
  exit 0
}

# cases and model accuracy
gen_ok=1
if ! python3 scripts/gen_chest_cases.py --out "$build/cases.txt" >"$build/gen.log" 2>&1; then
  tail -n 20 "$build/gen.log"
  gen_ok=0
fi
while read -r line; do
  echo "$line"
  case "$line" in
    *" PASS "* | *" PASS") passed=$((passed + 1)) ;;
    *" FAIL "* | *" FAIL") failed=$((failed + 1)) ;;
  esac
done < <(grep "^TEST " "$build/gen.log")
if [ "$gen_ok" -ne 1 ] || [ ! -s "$build/cases.txt" ]; then
  echo "TEST generate_cases FAIL (no case file, see $build/gen.log)"
  failed=$((failed + 1))
  finish
fi

# cross-port leakage, measured on the model while the testbench builds
OMP_NUM_THREADS=1 timeout 300 python3 dv/unit/chest/leakage.py >"$build/leakage.log" 2>&1 &
leak_pid=$!

count_leakage() {
  wait "$leak_pid"
  leak_status=$?
  while read -r line; do
    echo "$line"
    case "$line" in
      *" PASS "* | *" PASS") passed=$((passed + 1)) ;;
      *" FAIL "* | *" FAIL") failed=$((failed + 1)) ;;
    esac
  done < <(grep "^TEST " "$build/leakage.log")
  if [ "$(grep -c "^TEST chest_derotate_leakage" "$build/leakage.log")" -ne 2 ] || [ "$leak_status" -gt 1 ]; then
    tail -n 20 "$build/leakage.log"
    echo "TEST leakage_run FAIL (exit $leak_status, see $build/leakage.log)"
    failed=$((failed + 1))
  fi
}

# pilot bench, built alongside
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 -CFLAGS -O0 \
  -f rtl/lib/lib.f -f rtl/lib/macros/macros.f -f rtl/pilot/pilot.f dv/sva/fi_pilot_sva.sv \
  dv/unit/chest/tb_pilot.sv --top-module tb_pilot -Mdir "$build/pilot_obj" -o tb_pilot \
  >"$build/pilot_build.log" 2>&1 &
pilot_pid=$!

run_pilot() {
  if ! wait "$pilot_pid"; then
    tail -n 30 "$build/pilot_build.log"
    echo "TEST pilot_build FAIL (see $build/pilot_build.log)"
    failed=$((failed + 1))
    return
  fi
  timeout 120 "$build/pilot_obj/tb_pilot" +verilator+rand+reset+2 +verilator+seed+7 \
    >"$build/pilot.log" 2>&1
  pilot_status=$?
  grep -E "^TEST |error|Assertion|%Error" "$build/pilot.log" | head -40
  if grep -q "^TEST pilot_banks PASS" "$build/pilot.log" && [ "$pilot_status" -eq 0 ] &&
      ! grep -qE "Assertion failed|%Error" "$build/pilot.log"; then
    passed=$((passed + 1))
  else
    echo "TEST pilot_run FAIL (exit $pilot_status, see $build/pilot.log)"
    failed=$((failed + 1))
  fi
}

# build
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -j 8 --output-split 20000 -CFLAGS -O0 \
    -f rtl/lib/lib.f -f rtl/lib/macros/macros.f \
    -f rtl/pilot/pilot.f -f rtl/ls/ls.f -f rtl/finterp/finterp.f -f rtl/tinterp/tinterp.f \
    dv/sva/fi_pilot_sva.sv dv/sva/fi_ls_sva.sv dv/sva/fi_finterp_sva.sv dv/sva/fi_finterp_plan_sva.sv \
    dv/sva/fi_finterp_filter_sva.sv dv/sva/fi_tinterp_sva.sv \
    dv/unit/chest/tb_chest.sv --top-module tb_chest -Mdir "$build/obj" -o tb_chest \
    >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "TEST build FAIL (see $build/build.log)"
  failed=$((failed + 1))
  count_leakage
  run_pilot
  finish
fi
count_leakage
run_pilot

# run
timeout 600 "$build/obj/tb_chest" +cases="$build/cases.txt" +verilator+rand+reset+2 \
  +verilator+seed+7 +verilator+error+limit+50 >"$build/sim.log" 2>&1
status=$?
grep -E "^TEST |error|Assertion|%Error" "$build/sim.log" | head -200
line=$(grep -E "^chest: [0-9]+ passed, [0-9]+ failed" "$build/sim.log" | tail -n 1)
if [ -z "$line" ]; then
  echo "TEST simulation FAIL (exit $status, no summary, see $build/sim.log)"
  failed=$((failed + 1))
  finish
fi
sim_pass=$(echo "$line" | sed -E 's/chest: ([0-9]+) passed.*/\1/')
sim_fail=$(echo "$line" | sed -E 's/.*passed, ([0-9]+) failed/\1/')
passed=$((passed + sim_pass))
failed=$((failed + sim_fail))
if grep -qE "Assertion failed|%Error" "$build/sim.log"; then
  echo "TEST assertions FAIL (see $build/sim.log)"
  failed=$((failed + 1))
fi
if [ "$status" -ne 0 ]; then
  echo "TEST simulation_exit FAIL (exit $status)"
  failed=$((failed + 1))
fi
finish
