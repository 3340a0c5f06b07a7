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

# with FC_COVERAGE_DIR set, each run writes its cover points in a folder of its own there
coverage=${FC_COVERAGE_DIR:-}

for delayed in 1 0; do
  (cd "$root" && verilator --cc --exe --build --assert -O2 -j "${JOBS:-$(nproc)}" -f dv/common/verilator.f ${EXTRA_VERILATOR_ARGS:-} --output-groups 0 \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -Irtl -GDelayedEn=$delayed --top-module tb_coinc ${coverage:+--coverage-user} \
    -CFLAGS "-std=c++17" \
    --Mdir "$out/delayed$delayed" -o tb_coinc \
    "${sources[@]}" "$here/tb_coinc.sv" "$here/coinc_tb.cpp") >"$out/build_delayed$delayed.log" 2>&1 || {
    echo "build failed for DelayedEn=$delayed, see $out/build_delayed$delayed.log"
    exit 1
  }
done

run() {
  local name=$1
  shift
  if [ -n "$coverage" ]; then
    mkdir -p "$coverage/$name"
    (cd "$coverage/$name" && "$@") || status=1
  else
    "$@" || status=1
  fi
}

run delayed1 "$out/delayed1/tb_coinc"
run delayed0 "$out/delayed0/tb_coinc" +no_delayed

if [ "$status" -ne 0 ]; then
  echo "coinc unit test FAILED"
else
  echo "coinc unit test passed"
fi
exit "$status"
