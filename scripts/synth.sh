#!/usr/bin/env bash
# synthesize with the stock OpenROAD flow and time the netlist at the slow corner
set -euo pipefail
out=$(realpath -m "${1:-build/synth}")
links=${FC_LINKS:-32}
mkdir -p "$out"
root=$(pwd)

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" FC_LINKS="$links" \
  WORK_HOME="$out" FLOW_VARIANT="links$links" NUM_CORES="${NUM_CORES:-4}" synth \
  >"$out/synth.log" 2>&1 || { tail -30 "$out/synth.log"; exit 1; }

odb="$out/results/asap7/fc_cdu/links$links/1_synth.odb"
[ -f "$odb" ] || { echo "no synthesized design database"; exit 1; }

ODB="$odb" OUT="$out" FLOW_HOME="$FLOW_HOME" \
  openroad -exit -no_init scripts/synth_timing.tcl >"$out/timing.log" 2>&1 ||
  { tail -30 "$out/timing.log"; exit 1; }
python3 scripts/synth_report.py "$out" "$links"
