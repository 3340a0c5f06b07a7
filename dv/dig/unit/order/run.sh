#!/usr/bin/env bash
set -euo pipefail
root="$(cd "$(dirname "$0")/../../../.." && pwd)"
out="$(realpath -m "${1:-$root/build/dig/order}")"
here=dv/dig/unit/order
mkdir -p "$out"

# with FC_COVERAGE_DIR set, every seed writes its cover points there
coverage=${FC_COVERAGE_DIR:-}

(cd "$root" && verilator --cc --exe --build --assert -O2 -j "${JOBS:-$(nproc)}" -f dv/common/verilator.f ${EXTRA_VERILATOR_ARGS:-} \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -Irtl -CFLAGS "-std=c++17" \
  --Mdir "$out/obj" --top-module tb_order -o order_tb ${coverage:+--coverage-user} \
  rtl/fc_pkg.sv rtl/fc_dig_pkg.sv rtl/fc_fifo.sv rtl/fc_dig_sort.sv rtl/fc_dig_cascade.sv \
  rtl/fc_dig_link.sv "$here/tb_order.sv" "$here/order_tb.cpp") >"$out/build.log" 2>&1 || {
  echo "build of the order bench failed, see $out/build.log"
  exit 1
}

status=0
for seed in 1 2 3 4; do
  "$out/obj/order_tb" +seed=$seed || status=1
done

if [ "$status" -ne 0 ]; then
  echo "order unit test FAILED"
else
  echo "order unit test passed"
fi
exit "$status"
