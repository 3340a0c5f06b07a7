#!/usr/bin/env bash
# synthesize each block with the stock OpenROAD flow and time the netlist at the slow corner
# usage: scripts/synth.sh [output folder] [blocks: cdu, dig or "cdu dig", the default]
set -euo pipefail
out=$(realpath -m "${1:-build/synth}")
blocks=${2:-cdu dig}
root=$(pwd)
mkdir -p "$out"

# config, design name and flow variant of each block
declare -A config=([cdu]=syn/config.mk [dig]=syn/dig/config.mk)
declare -A design=([cdu]=fc_cdu [dig]=fc_dig)
links=${FC_LINKS:-32}
channels=${FC_CHANNELS:-64}
declare -A size=([cdu]="FC_LINKS=$links" [dig]="FC_CHANNELS=$channels")
declare -A variant=([cdu]="links$links" [dig]="ch$channels")

status=0
for block in $blocks; do
  [ -n "${config[$block]+set}" ] || { echo "synth: unknown block $block"; exit 1; }
  name=${variant[$block]}
  log="$out/${design[$block]}_$name"
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/${config[$block]}" "${size[$block]}" \
    WORK_HOME="$out" FLOW_VARIANT="$name" NUM_CORES="${NUM_CORES:-4}" synth \
    >"$log.log" 2>&1 || { tail -30 "$log.log"; status=1; continue; }

  odb="$out/results/asap7/${design[$block]}/$name/1_synth.odb"
  [ -f "$odb" ] || { echo "synth: no synthesized design database for $block"; status=1; continue; }

  ODB="$odb" SDC="$root/$(dirname "${config[$block]}")/constraint.sdc" FLOW_HOME="$FLOW_HOME" \
    MACROS="$(sed -n 's/^FC_MACROS = //p' "${config[$block]}")" \
    openroad -exit -no_init scripts/synth_timing.tcl >"${log}_timing.log" 2>&1 ||
    { tail -30 "${log}_timing.log"; status=1; continue; }
  python3 scripts/synth_report.py "${log}_timing.log" "${design[$block]} ${size[$block]#FC_}" ||
    status=1
done
exit $status
