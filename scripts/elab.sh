#!/usr/bin/env bash
# elaborate one configuration with yosys and fail on latches, loops and bad drivers
set -euo pipefail
config=$1
params=$2
out=$3
mkdir -p "$out"

filelist=${FILELIST:-rtl/fc_cdu.f}
top=${TOP:-fc_cdu}
[ -f "$filelist" ] || { echo "elab $config: $filelist not found"; exit 1; }
files=$(grep -v '^+' "$filelist" | tr '\n' ' ')
overrides=""
for p in $params; do overrides="$overrides -G $p"; done

log="$out/$config.log"
yosys -q -l "$log" -p "
  read_slang -D SYNTHESIS -I rtl --top $top $overrides $files
  hierarchy -check -top $top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
" >/dev/null || { echo "elab $config: FAILED (see $log)"; tail -20 "$log"; exit 1; }

# check -assert stops on combinational loops, undriven and multiply driven nets
echo "elab $config: no latch, loop, undriven or multiply driven net"
