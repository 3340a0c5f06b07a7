#!/usr/bin/env bash
set -euo pipefail
root="$(cd "$(dirname "$0")/../../../.." && pwd)"
out="$(realpath -m "${1:-$root/build/unit_dig_channel}")"
here=dv/dig/unit/channel
mkdir -p "$out"

sources=(rtl/fc_pkg.sv rtl/fc_dig_pkg.sv rtl/fc_dig_channel.sv "$here/tb_channel.sv")
(cd "$root" && verilator --cc --exe --build --assert -O2 -j "${JOBS:-$(nproc)}" \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style \
  -Irtl --top-module tb_channel \
  -CFLAGS "-O2 -std=c++17" \
  --Mdir "$out/obj" -o tb_channel \
  "${sources[@]}" "$here/tb_channel.cpp") >"$out/build.log" 2>&1 || {
  echo "build failed, see $out/build.log"
  exit 1
}

status=0
run() {
  if ! "$out/obj/tb_channel" +verilator+rand+reset+2 "$@"; then
    status=1
  fi
}

run --test=singles --seed=1 +verilator+seed+1
run --test=singles --seed=2 +verilator+seed+2
run --test=pairs --seed=3 +verilator+seed+3
run --test=pairs_e2 --seed=4 +verilator+seed+4
run --test=pairs_reject --seed=5 +verilator+seed+5
run --test=zero --seed=6 +verilator+seed+6
run --test=queue --seed=7 +verilator+seed+7
run --test=tracked --seed=8 +verilator+seed+8
run --test=saturate --seed=9 +verilator+seed+9
run --test=tails --seed=10 +verilator+seed+10
for seed in 11 12 13; do
  run --test=enables --seed=$seed +verilator+seed+$seed
done
for seed in 21 22 23 24 25 26 27 28; do
  run --test=mixed --seed=$seed +verilator+seed+$seed
done

# the re-arm hold and the shape check
run --test=shape_pairs --seed=41 +verilator+seed+41
run --test=shape_pairs --seed=42 +verilator+seed+42
run --test=rearm --seed=43 +verilator+seed+43
for seed in 44 45 46 47; do
  run --test=mixed_shape --seed=$seed +verilator+seed+$seed
done

# reset in mid-traffic, with pulses in progress and records queued
run --test=mixed --seed=31 --reset-at=77777 +verilator+seed+31
run --test=queue --seed=32 --reset-at=2100 +verilator+seed+32

if [ "$status" -ne 0 ]; then
  echo "channel unit test FAILED"
else
  echo "channel unit test passed"
fi
exit "$status"
