#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build/hist}")
mkdir -p "$build"

cd "$root"
verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --output-groups 0 --assert -Wno-fatal \
  -Mdir "$build/obj" -Irtl \
  -CFLAGS "-O2 -std=c++17" \
  --top-module tb_hist \
  rtl/fc_pkg.sv rtl/fc_fifo.sv rtl/fc_ram_1r1w.sv \
  rtl/fc_hist_*.sv rtl/fc_hist.sv \
  dv/unit/hist/tb_hist.sv dv/unit/hist/tb_hist.cpp \
  >"$build/verilator.log" 2>&1 || { cat "$build/verilator.log"; exit 1; }

status=0
for seed in ${HIST_SEEDS:-7 1234 99991}; do
  echo "seed $seed"
  "$build/obj/Vtb_hist" "$seed" ${HIST_TEST:+"$HIST_TEST"} || status=1
done
exit $status
