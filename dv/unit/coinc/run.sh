#!/usr/bin/env bash
set -euo pipefail
root="$(cd "$(dirname "$0")/../../.." && pwd)"
out="$(realpath -m "${1:-$root/build/coinc}")"
here=dv/unit/coinc
mkdir -p "$out"

sources=(rtl/fc_pkg.sv rtl/fc_fifo.sv rtl/fc_skid.sv rtl/fc_ram_1r1w.sv rtl/fc_coinc_pkg.sv
  rtl/fc_coinc_former.sv rtl/fc_coinc_history.sv rtl/fc_coinc_hold.sv rtl/fc_coinc_prompt.sv
  rtl/fc_coinc_delayed.sv rtl/fc_coinc_fov.sv rtl/fc_coinc.sv)
status=0

for delayed in 1 0; do
  (cd "$root" && verilator --cc --exe --build --assert -O2 -j "${JOBS:-$(nproc)}" --output-groups 0 \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -Irtl -GDelayedEn=$delayed --top-module tb_coinc \
    -CFLAGS "-O2 -std=c++17" \
    --Mdir "$out/delayed$delayed" -o tb_coinc \
    "${sources[@]}" "$here/tb_coinc.sv" "$here/coinc_tb.cpp") >"$out/build_delayed$delayed.log" 2>&1 || {
    echo "build failed for DelayedEn=$delayed, see $out/build_delayed$delayed.log"
    exit 1
  }
done

"$out/delayed1/tb_coinc" || status=1
"$out/delayed0/tb_coinc" +no_delayed || status=1

if [ "$status" -ne 0 ]; then
  echo "coinc unit test FAILED"
else
  echo "coinc unit test passed"
fi
exit "$status"
