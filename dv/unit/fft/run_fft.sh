#!/usr/bin/env bash
# builds and runs the fi_fft testbench, then checks accuracy and prints the summary line
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
build=build/fft
mkdir -p "$build"
rm -f "$build/sim.log" "$build/dump.txt" "$build/check.log"

status=0
python3 dv/unit/fft/gen_fft_cases.py "$build/cases" >"$build/gen.log" 2>&1 || status=1

if [ $status -eq 0 ]; then
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
    --x-assign unique --x-initial unique -j 4 -O2 \
    -f rtl/lib/lib.f -f rtl/fft/fft.f -f rtl/lib/macros/macros.f \
    dv/sva/fi_fifo_sva.sv dv/sva/fi_ram_sp_sva.sv dv/sva/fi_cmul_sva.sv dv/sva/fi_fft*_sva.sv \
    dv/unit/fft/fft_if.sv dv/unit/fft/fft_tb_pkg.sv dv/unit/fft/tb_fft.sv \
    --top-module tb_fft -Mdir "$build/obj" -o tb_fft >"$build/build.log" 2>&1 || status=2
fi

if [ $status -eq 0 ]; then
  timeout 300 "$build/obj/tb_fft" +verilator+rand+reset+2 +cases="$build/cases" +dump="$build/dump.txt" \
    >"$build/sim.log" 2>&1
  echo "exit $?" >>"$build/sim.log"
fi

python3 dv/unit/fft/check_fft.py "$build" "$status"
