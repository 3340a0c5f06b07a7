#!/usr/bin/env bash
set -euo pipefail
root="$(cd "$(dirname "$0")/../../.." && pwd)"
out="$(realpath -m "${1:-$root/build/merge}")"
here=dv/unit/merge
mkdir -p "$out"

sources=(rtl/fc_pkg.sv rtl/fc_skid.sv rtl/fc_merge_node.sv rtl/fc_merge.sv)
status=0

# with FC_COVERAGE_DIR set, every run of the link bench writes its cover points there
coverage=${FC_COVERAGE_DIR:-}
coverage_runs=0

for links in 2 4 32; do
  dir="$out/n$links"
  (cd "$root" && verilator --cc --exe --build --assert -O2 -j "${JOBS:-$(nproc)}" -f dv/common/verilator.f ${EXTRA_VERILATOR_ARGS:-} --output-groups 0 \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -Irtl -GNumLinks="$links" --top-module fc_merge \
    -CFLAGS "-std=c++17 -DNUM_LINKS=$links" \
    --Mdir "$dir" -o tb_merge \
    "${sources[@]}" "$here/tb_merge.cpp") >"$out/build_n$links.log" 2>&1 || {
    echo "build failed for NumLinks=$links, see $out/build_n$links.log"
    exit 1
  }
done

# ingress and merge together against the interface rules
link_sources=(rtl/fc_pkg.sv rtl/fc_ram_1r1w.sv rtl/fc_fifo.sv rtl/fc_skid.sv rtl/fc_ingress.sv
  rtl/fc_merge_node.sv rtl/fc_merge.sv dv/unit/merge/tb_links.sv)
for links in 4 32; do
  dir="$out/links_n$links"
  (cd "$root" && verilator --cc --exe --build --assert -O2 -j "${JOBS:-$(nproc)}" -f dv/common/verilator.f ${EXTRA_VERILATOR_ARGS:-} \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-lint -Wno-style \
    -Irtl -GNumLinks="$links" --top-module tb_links ${coverage:+--coverage-user} \
    -CFLAGS "-std=c++17 -DNUM_LINKS=$links" \
    --Mdir "$dir" -o tb_links \
    "${link_sources[@]}" "$here/tb_links.cpp") >"$out/build_links_n$links.log" 2>&1 || {
    echo "build failed for the link bench with NumLinks=$links, see $out/build_links_n$links.log"
    exit 1
  }
done

run_links() {
  local links="$1"
  shift
  if [ -n "$coverage" ]; then
    coverage_runs=$((coverage_runs + 1))
    set -- "$@" "--coverage=$coverage/links_$coverage_runs.dat"
  fi
  if ! "$out/links_n$links/tb_links" +verilator+rand+reset+2 "$@"; then
    status=1
  fi
}

run() {
  local links="$1"
  shift
  if ! "$out/n$links/tb_merge" +verilator+rand+reset+2 "$@"; then
    status=1
  fi
}

# random traffic on fixed seeds
for seed in 1 2 3 4 5 6; do
  run 4 --seed=$seed --cycles=150000 +verilator+seed+$seed
done
for seed in 11 12 13; do
  run 32 --seed=$seed --cycles=60000 +verilator+seed+$seed
done
run 2 --seed=21 --cycles=100000 +verilator+seed+21

# times just below the 2^48 wrap and above 2^47
run 4 --seed=7 --cycles=150000 --start=0xffffffff0000 +verilator+seed+7
run 32 --seed=14 --cycles=60000 --start=0x900000000000 +verilator+seed+14

# reset in mid-traffic
run 4 --seed=8 --cycles=150000 --reset-at=70000 +verilator+seed+8
run 32 --seed=15 --cycles=60000 --reset-at=30000 +verilator+seed+15

# one single per cycle with every link busy
run 4 --seed=31 --cycles=20000 --saturate +verilator+seed+31
run 32 --seed=32 --cycles=20000 --saturate +verilator+seed+32

# every drop rule, the floor lag, backlogs, stalls and joins
for seed in 1 2 3 4; do
  run_links 4 --seed=$seed --cycles=200000 +verilator+seed+$seed
done
run_links 4 --seed=5 --cycles=100000 --giant +verilator+seed+5
run_links 32 --seed=6 --cycles=60000 +verilator+seed+6
run_links 32 --seed=7 --cycles=60000 --skew=128000 +verilator+seed+7

# backlogs, real jumps, long silence and a lost heartbeat, at the 2 us skew bound
run_links 4 --seed=8 --cycles=12000 --skew=128000 --hold-bubble +verilator+seed+8
run_links 4 --seed=9 --cycles=30000 --skew=128000 --filler +verilator+seed+9
run_links 4 --seed=10 --cycles=8000 --skew=128000 --stored-jump +verilator+seed+10
run_links 4 --seed=11 --cycles=14000 --skew=128000 --silent-wrap +verilator+seed+11
run_links 4 --seed=12 --cycles=5000 --skew=128000 --heartbeat-gap +verilator+seed+12

if [ "$status" -ne 0 ]; then
  echo "merge unit test FAILED"
else
  echo "merge unit test passed"
fi
exit "$status"
