#!/usr/bin/env bash
# builds and runs the front-end unit tests, one closing line at the end
set -u
build=build/front
export PYTHONDONTWRITEBYTECODE=1
mkdir -p "$build"
pass=0
fail=0

record() {
  if [ "$1" -eq 0 ]; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    echo "front: FAILED $2"
  fi
}

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4
  +incdir+rtl/include +incdir+rtl/lib -f rtl/lib/lib.f -f rtl/lib/macros/macros.f)

build_tb() {
  local name=$1
  shift
  verilator "${vflags[@]}" "$@" "dv/unit/front/tb_$name.sv" --top-module "tb_$name" \
    -Mdir "$build/obj_$name" -o "tb_$name" >"$build/build_$name.log" 2>&1
}

# the four testbenches build side by side, each leaves its exit status in a file
built() {
  [ "$(cat "$build/build_$1.rc" 2>/dev/null)" = "0" ]
}

rm -f "$build"/build_*.rc
(build_tb cpml -f rtl/cpml/cpml.f dv/sva/fi_cpml_sva.sv dv/sva/fi_fifo_sva.sv; echo $? >"$build/build_cpml.rc") &
(build_tb ingress -f rtl/ingress/ingress.f dv/sva/fi_ingress_sva.sv; echo $? >"$build/build_ingress.rc") &
(build_tb loops -f rtl/loops/loops.f dv/sva/fi_loops_sva.sv dv/sva/fi_loops_fuse_sva.sv dv/sva/fi_fifo_sva.sv
echo $? >"$build/build_loops.rc") &
(build_tb loops_case -f rtl/loops/loops.f dv/sva/fi_loops_sva.sv dv/sva/fi_loops_fuse_sva.sv dv/sva/fi_fifo_sva.sv
echo $? >"$build/build_loops_case.rc") &
wait
(build_tb front_flush -f rtl/ingress/ingress.f -f rtl/cpml/cpml.f -f rtl/loops/loops.f \
  dv/sva/fi_ingress_sva.sv dv/sva/fi_cpml_sva.sv dv/sva/fi_loops_sva.sv dv/sva/fi_loops_fuse_sva.sv \
  dv/sva/fi_fifo_sva.sv
echo $? >"$build/build_front_flush.rc") &
wait

run_sim() {
  local log=$1
  shift
  timeout 300 "$@" +verilator+rand+reset+2 >"$log" 2>&1
  local status=$?
  if [ $status -ne 0 ] || grep -q "Assertion failed\|%Error" "$log" || ! grep -q ": PASS" "$log"; then
    tail -n 15 "$log"
    return 1
  fi
  return 0
}

# fi_cpml against the bit-true model
if ! (cd dv/unit/front && python3 gen_cpml_cases.py --out "../../../$build/cpml_cases") >"$build/gen_cpml.log" 2>&1; then
  cat "$build/gen_cpml.log"
  record 1 "cpml case generation"
elif ! built cpml; then
  tail -n 20 "$build/build_cpml.log"
  record 1 "cpml build"
else
  cat "$build/gen_cpml.log"
  for dir in "$build"/cpml_cases/*/; do
    name=$(basename "$dir")
    run_sim "$build/cpml_$name.log" "$build/obj_cpml/tb_cpml" "+case=$dir"
    status=$?
    grep "estimates" "$build/cpml_$name.log"
    record $status "cpml $name"
  done
fi

# fi_ingress against the bit-true model
if ! (cd dv/unit/front && python3 gen_ingress_case.py --out "../../../$build/ingress_case") >"$build/gen_ingress.log" 2>&1; then
  cat "$build/gen_ingress.log"
  record 1 "ingress case generation"
elif ! built ingress; then
  tail -n 20 "$build/build_ingress.log"
  record 1 "ingress build"
else
  cat "$build/gen_ingress.log"
  run_sim "$build/ingress.log" "$build/obj_ingress/tb_ingress" "+case=$build/ingress_case"
  status=$?
  grep "ingress:" "$build/ingress.log"
  record $status "ingress"
fi

# fi_loops timeline and loops
if ! built loops; then
  tail -n 20 "$build/build_loops.log"
  record 1 "loops build"
else
  run_sim "$build/loops.log" "$build/obj_loops/tb_loops"
  status=$?
  grep "front loops:" "$build/loops.log"
  record $status "loops"
fi

# fi_loops against the bit-true model, one run per scripted case
if ! (cd dv/unit/front && python3 gen_loops_cases.py --out "../../../$build/loops_cases") >"$build/gen_loops.log" 2>&1; then
  cat "$build/gen_loops.log"
  record 1 "loops case generation"
elif ! built loops_case; then
  tail -n 20 "$build/build_loops_case.log"
  record 1 "loops case build"
else
  cat "$build/gen_loops.log"
  for dir in "$build"/loops_cases/*/; do
    name=$(basename "$dir")
    run_sim "$build/loops_$name.log" "$build/obj_loops_case/tb_loops_case" "+case=$dir"
    status=$?
    grep "checked" "$build/loops_$name.log"
    record $status "loops $name"
  done
fi

# flush of the whole front end at a page start, a slot boundary and a slip
if ! built front_flush; then
  tail -n 20 "$build/build_front_flush.log"
  record 1 "front flush build"
else
  run_sim "$build/front_flush.log" "$build/obj_front_flush/tb_front_flush"
  status=$?
  grep "front flush:" "$build/front_flush.log"
  record $status "front flush"
fi

# the cramer-rao sweep of the cp estimator numerics
(cd dv/unit/front && timeout 120 python3 crb_sweep.py) >"$build/crb.log" 2>&1
status=$?
grep "bound at\|worst" "$build/crb.log"
record $status "cpml crb sweep"

echo "front: $pass passed, $fail failed"
[ "$fail" -eq 0 ]
