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

# build
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -j 8 --output-split 20000 -CFLAGS -O0 \
    -f rtl/lib/lib.f -f rtl/lib/macros/macros.f \
    -f rtl/pilot/pilot.f -f rtl/ls/ls.f -f rtl/finterp/finterp.f -f rtl/tinterp/tinterp.f \
    dv/sva/fi_pilot_sva.sv dv/sva/fi_ls_sva.sv dv/sva/fi_finterp_sva.sv dv/sva/fi_tinterp_sva.sv \
    dv/unit/chest/tb_chest.sv --top-module tb_chest -Mdir "$build/obj" -o tb_chest \
    >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "TEST build FAIL (see $build/build.log)"
  failed=$((failed + 1))
  finish
fi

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
