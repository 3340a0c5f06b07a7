#!/usr/bin/env bash
set -euo pipefail
root="$(cd "$(dirname "$0")/../../../.." && pwd)"
out="$(realpath -m "${1:-$root/build/dig/interp}")"
here=dv/dig/unit/interp
mkdir -p "$out"

cfd_width=20
(cd "$root" && verilator --cc --exe --build --assert -O2 -j "${JOBS:-$(nproc)}" \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -Irtl -GCfdW=$cfd_width --top-module fc_dig_interp_div \
  -CFLAGS "-O2 -std=c++17" \
  --Mdir "$out/obj" -o interp_div_tb \
  rtl/fc_pkg.sv rtl/fc_dig_interp_div.sv "$here/interp_div_tb.cpp") >"$out/build.log" 2>&1 || {
  echo "build failed, see $out/build.log"
  exit 1
}

status=0
for seed in 1 2 3; do
  "$out/obj/interp_div_tb" +seed=$seed +cfdw=$cfd_width || status=1
done

if [ "$status" -ne 0 ]; then
  echo "interp unit test FAILED"
else
  echo "interp unit test passed"
fi
exit "$status"
