#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(realpath -m "${1:-$root/build/hist}")
mkdir -p "$build"

# with FC_COVERAGE_DIR set, each seed writes its cover points in a folder of its own there
coverage=${FC_COVERAGE_DIR:-}

cd "$root"
verilator --cc --exe --build -j "${JOBS:-$(nproc)}" -f dv/common/verilator.f ${EXTRA_VERILATOR_ARGS:-} --output-groups 0 --assert -Wno-fatal ${coverage:+--coverage-user} \
  -Mdir "$build/obj" -Irtl \
  -CFLAGS "-std=c++17" \
  --top-module tb_hist \
  rtl/fc_pkg.sv rtl/fc_fifo.sv rtl/fc_ram_1r1w.sv \
  rtl/fc_hist_*.sv rtl/fc_hist.sv \
  dv/unit/hist/tb_hist.sv dv/unit/hist/tb_hist.cpp \
  >"$build/verilator.log" 2>&1 || { cat "$build/verilator.log"; exit 1; }

status=0
for seed in ${HIST_SEEDS:-7 1234 99991}; do
  echo "seed $seed"
  if [ -n "$coverage" ]; then
    mkdir -p "$coverage/seed$seed"
    (cd "$coverage/seed$seed" && "$build/obj/Vtb_hist" "$seed" ${HIST_TEST:+"$HIST_TEST"}) || status=1
  else
    "$build/obj/Vtb_hist" "$seed" ${HIST_TEST:+"$HIST_TEST"} || status=1
  fi
done
exit $status
