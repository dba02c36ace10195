#!/usr/bin/env bash
# builds the search and ssb testbenches, writes their cases from the models,
# runs them and prints the summary line
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
build=build/ssb
cases=$build/cases
mkdir -p "$build" "$cases"

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4)
common=(+incdir+rtl/include -f rtl/lib/lib.f -f rtl/lib/macros/macros.f)

declare -A sources
lib_sva="dv/sva/fi_fifo_sva.sv dv/sva/fi_ram_1r1w_sva.sv dv/sva/fi_gold_sva.sv"
sources[tb_search]="-f rtl/search/search.f $lib_sva dv/sva/fi_search_sva.sv dv/unit/ssb/tb_search.sv"
sources[tb_ssb]="-f rtl/ssb/ssb.f $lib_sva dv/sva/fi_ssb_sva.sv dv/unit/ssb/tb_ssb.sv"
declare -A generators
generators[tb_search]=dv/unit/ssb/gen_search_cases.py
generators[tb_ssb]=dv/unit/ssb/gen_ssb_cases.py
declare -A units
units[tb_search]=search
units[tb_ssb]=ssb
benches=(tb_search tb_ssb)

passed=0
failed=0

# loss of the factored search correlation, measured on the bit-true model
rm -f "$build/search_loss.rc"
( python3 dv/unit/ssb/search_loss.py >"$build/search_loss.log" 2>&1
  echo $? >"$build/search_loss.rc" ) &

for tb in "${benches[@]}"; do
  # shellcheck disable=SC2086
  ( verilator "${vflags[@]}" "${common[@]}" ${sources[$tb]} \
      --top-module "$tb" -Mdir "$build/$tb" -o "$tb" >"$build/$tb.build.log" 2>&1
    echo $? >"$build/$tb.build.rc" ) &
  ( python3 "${generators[$tb]}" --out "$cases" >"$build/$tb.gen.log" 2>&1
    echo $? >"$build/$tb.gen.rc" ) &
done
wait

for tb in "${benches[@]}"; do
  unit=${units[$tb]}
  if [ "$(cat "$build/$tb.build.rc" 2>/dev/null)" != "0" ]; then
    echo "FAIL $tb: build failed, see $build/$tb.build.log"
    failed=$((failed + 1))
    continue
  fi
  if [ "$(cat "$build/$tb.gen.rc" 2>/dev/null)" != "0" ]; then
    echo "FAIL $tb: case generation failed, see $build/$tb.gen.log"
    failed=$((failed + 1))
    continue
  fi
  timeout 300 "$build/$tb/$tb" +verilator+rand+reset+2 +verilator+seed+7 +cases="$cases" \
      >"$build/$tb.log" 2>&1
  rc=$?
  grep -E "^(PASS|FAIL)" "$build/$tb.log"
  line=$(grep -E "^$unit: [0-9]+ passed, [0-9]+ failed" "$build/$tb.log" | tail -n 1)
  if [ -z "$line" ] || [ $rc -ne 0 ]; then
    echo "FAIL $tb: exit $rc without a closing line"
    tail -n 20 "$build/$tb.log"
    failed=$((failed + 1))
    continue
  fi
  p=$(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\1/')
  f=$(echo "$line" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed.*/\2/')
  passed=$((passed + p))
  failed=$((failed + f))
done

grep -E "^search loss at" "$build/search_loss.log"
if [ "$(cat "$build/search_loss.rc" 2>/dev/null)" = "0" ] && grep -q "^PASS search loss" "$build/search_loss.log"; then
  grep "^PASS search loss" "$build/search_loss.log"
  passed=$((passed + 1))
else
  echo "FAIL search loss: see $build/search_loss.log"
  tail -n 5 "$build/search_loss.log"
  failed=$((failed + 1))
fi

echo "ssb: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
