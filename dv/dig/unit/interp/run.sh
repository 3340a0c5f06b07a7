#!/usr/bin/env bash
set -euo pipefail
root="$(cd "$(dirname "$0")/../../../.." && pwd)"
out="$(realpath -m "${1:-$root/build/dig/interp}")"
here=dv/dig/unit/interp
mkdir -p "$out"

# With FC_COVERAGE_DIR set, the 8-channel interpolation bench writes the cover points of each run
# there. The 64-channel one has the same points.
coverage=${FC_COVERAGE_DIR:-}

build() {
  local name=$1
  shift
  (cd "$root" && verilator --cc --exe --build --assert -O2 -j "${JOBS:-$(nproc)}" -f dv/common/verilator.f ${EXTRA_VERILATOR_ARGS:-} \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -Irtl -CFLAGS "-std=c++17" \
    --Mdir "$out/$name" "$@") >"$out/build_$name.log" 2>&1 || {
    echo "build of $name failed, see $out/build_$name.log"
    exit 1
  }
}

# the divider alone, at the package width
build div -GCfdW=18 --top-module fc_dig_interp_div -o interp_div_tb \
  rtl/fc_pkg.sv rtl/fc_dig_interp_div.sv "$here/interp_div_tb.cpp"

for channels in 64 8; do
  cover=""
  if [ "$channels" -eq 8 ]; then
    cover=${coverage:+--coverage-user}
  fi
  build ch$channels -GChannels=$channels --top-module tb_interp -o interp_tb $cover \
    rtl/fc_pkg.sv rtl/fc_dig_pkg.sv rtl/fc_dig_interp_div.sv rtl/fc_dig_interp.sv \
    "$here/tb_interp.sv" "$here/interp_tb.cpp"
done

status=0
for seed in 1 2 3; do
  "$out/div/interp_div_tb" +seed=$seed +cfdw=18 || status=1
  "$out/ch64/interp_tb" +seed=$seed +channels=64 || status=1
  "$out/ch8/interp_tb" +seed=$seed +channels=8 || status=1
done

if [ "$status" -ne 0 ]; then
  echo "interp unit test FAILED"
else
  echo "interp unit test passed"
fi
exit "$status"
