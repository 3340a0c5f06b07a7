#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build/hist}")
mkdir -p "$build"

verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert -Wno-fatal \
  -Mdir "$build/obj" -I"$root/rtl" \
  -CFLAGS "-O2 -std=c++17" \
  --top-module tb_hist \
  "$root/rtl/fc_pkg.sv" "$root/rtl/fc_fifo.sv" "$root/rtl/fc_ram_1r1w.sv" \
  "$root"/rtl/fc_hist_*.sv "$root/rtl/fc_hist.sv" \
  "$root/dv/unit/hist/tb_hist.sv" "$root/dv/unit/hist/tb_hist.cpp" \
  >"$build/verilator.log" 2>&1 || { cat "$build/verilator.log"; exit 1; }

status=0
for seed in ${HIST_SEEDS:-7 1234 99991}; do
  echo "seed $seed"
  "$build/obj/Vtb_hist" "$seed" ${HIST_TEST:+"$HIST_TEST"} || status=1
done
exit $status
