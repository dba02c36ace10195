#!/usr/bin/env bash
# builds and runs the leaf-module testbenches, then prints the summary line
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
build=build/lib
mkdir -p "$build"

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
        --x-assign unique --x-initial unique -j 2)
common=(-f rtl/lib/lib.f -f rtl/lib/macros/macros.f dv/unit/lib/lib_tb_pkg.sv)
cpp=dv/unit/lib/lib_ref.cpp

declare -A sources
sources[tb_lib_stream]="dv/sva/fi_fifo_sva.sv dv/sva/fi_reg_slice_sva.sv dv/sva/fi_ram_1r1w_sva.sv dv/unit/lib/tb_lib_stream.sv"
sources[tb_lib_ram]="dv/sva/fi_ram_sp_sva.sv dv/sva/fi_ram_1r1w_sva.sv dv/unit/lib/tb_lib_ram.sv"
sources[tb_lib_arith]="dv/sva/fi_cmul_sva.sv dv/sva/fi_norm_sva.sv dv/sva/fi_recip_sva.sv dv/unit/lib/tb_lib_arith.sv"
sources[tb_lib_cordic]="dv/sva/fi_cordic_sva.sv dv/unit/lib/tb_lib_cordic.sv"
sources[tb_lib_gold]="dv/sva/fi_gold_sva.sv dv/unit/lib/tb_lib_gold.sv"
benches=(tb_lib_stream tb_lib_ram tb_lib_arith tb_lib_cordic tb_lib_gold)

passed=0
failed=0

pass() { echo "TEST $1 PASS"; passed=$((passed + 1)); }
fail() { echo "TEST $1 FAIL ($2)"; failed=$((failed + 1)); }

# builds in parallel
for tb in "${benches[@]}"; do
  # shellcheck disable=SC2086
  ( verilator "${vflags[@]}" "${common[@]}" ${sources[$tb]} "$cpp" \
      --top-module "$tb" -Mdir "$build/$tb" -o "$tb" >"$build/$tb.build.log" 2>&1
    echo $? >"$build/$tb.build.rc" ) &
done
wait

for tb in "${benches[@]}"; do
  if [ "$(cat "$build/$tb.build.rc" 2>/dev/null)" != "0" ]; then
    fail "$tb" "build failed, see $build/$tb.build.log"
    continue
  fi
  timeout 120 "$build/$tb/$tb" +verilator+rand+reset+2 >"$build/$tb.log" 2>&1
  rc=$?
  grep -E '^TEST ' "$build/$tb.log"
  passed=$((passed + $(grep -cE '^TEST .* PASS' "$build/$tb.log")))
  failed=$((failed + $(grep -cE '^TEST .* FAIL' "$build/$tb.log")))
  if [ $rc -ne 0 ] || ! grep -q "^DONE $tb" "$build/$tb.log"; then
    fail "$tb" "exit code $rc or no end of test, see $build/$tb.log"
  fi
done

# the committed tables must match their generators
for table in gen_gold_jump:fi_gold_jump_tbl.vh gen_cordic_tbl:fi_cordic_tbl.vh; do
  script=${table%%:*}
  file=${table#*:}
  if python3 "scripts/$script.py" --out "$build/$file" 2>"$build/$script.log" &&
     cmp -s "$build/$file" "rtl/lib/$file"; then
    pass "${file%.vh}"
  else
    fail "${file%.vh}" "rtl/lib/$file differs from scripts/$script.py"
  fi
done

echo "lib: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
