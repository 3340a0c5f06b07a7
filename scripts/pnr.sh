#!/usr/bin/env bash
# lay out each reduced size or unit with the stock OpenROAD flow, then check and report it
set -euo pipefail
out=$(realpath -m "${1:-build/pnr}")
blocks=${2:-cdu dig}
cores=${NUM_CORES:-3}
root=$(pwd)
mkdir -p "$out"

# run name, top module and its parameters; PNR_RUNS picks some of them by name
runs=(
  "ingress:fc_ingress:"
  "merge4:fc_merge:NumLinks=4"
  "listmode:fc_listmode:"
  "axi_mux:fc_axi_mux:"
  "rst_sync:fc_rst_sync:"
  "coinc_prompt:fc_coinc_prompt:"
  "coinc_delayed:fc_coinc_delayed:"
  "coinc_hold:fc_coinc_hold:"
  "coinc_former:fc_coinc_former:"
  "coinc4:fc_coinc:GroupMax=4,HistDepth=128,FovModules=4"
  "lor8:fc_lor:SpanTableEntries=8"
  "lor_span:fc_lor_span:"
  "hist4:fc_hist:Lines=4,MaxFills=2,PendingDepth=4,InputDepth=4,QueueDepth=2"
  "calib2:fc_calib:NumLinks=2"
  "csr_switch:fc_csr_switch:"
  "csr_irq:fc_csr_irq:"
  "csr_table:fc_csr_table:"
  "csr_banks:fc_csr_banks:"
  "csr2:fc_csr:NumLinks=2"
  "hist_addr:fc_hist_addr:"
  "hist_mem4:fc_hist_mem:Lines=4,PendingDepth=4,QueueDepth=2"
  "hist_pending8:fc_hist_pending:Depth=8,Lines=8"
)

# digitizer runs, from the digitizer's own config
dig_runs=(
  "dig_channel:fc_dig_channel:"
  "dig_collect8:fc_dig_collect:Channels=8"
  "dig_interp:fc_dig_interp:Channels=64"
  "dig_sort:fc_dig_sort:"
  "dig_cascade:fc_dig_cascade:"
  "dig_link:fc_dig_link:"
  "dig_time:fc_dig_time:"
  "dig_csr8:fc_dig_csr:Channels=8"
)
declare -A config=([cdu]=syn/config.mk [dig]=syn/dig/config.mk)
declare -A design=([cdu]=fc_cdu [dig]=fc_dig)

# BLOCK picks the lists, and PNR_RUNS picks runs of them by name
listed=()
for block in $blocks; do
  [ -n "${config[$block]+set}" ] || { echo "pnr: unknown block $block"; exit 1; }
  if [ "$block" = dig ]; then list=("${dig_runs[@]}"); else list=("${runs[@]}"); fi
  listed+=("${list[@]/#/$block:}")
done

# names may be separated by spaces, and a name that is not listed fails rather than selecting nothing
names=$(printf '%s\n' "${listed[@]}" | cut -d: -f2)
selected=$(tr -s ' \t' '\n\n' <<<"${PNR_RUNS:-$names}" | sed '/^$/d')
for name in $selected; do
  grep -qx "$name" <<<"$names" || { echo "pnr: no run $name in $blocks"; exit 1; }
done

status=0
for run in "${listed[@]}"; do
  IFS=: read -r block name top params <<<"$run"
  grep -qx "$name" <<<"$selected" || continue
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/${config[$block]}" FC_TOP="$top" FC_PARAMS="$params"
    WORK_HOME="$out" FLOW_VARIANT="$name" NUM_CORES="$cores")

  echo "pnr $name: $top $params"
  "${flow[@]}" >"$out/$name.log" 2>&1 || { tail -20 "$out/$name.log"; status=1; continue; }
  "${flow[@]}" run RUN_SCRIPT="$root/scripts/pnr_timing.tcl" RUN_LOG_NAME_STEM=pnr_timing \
    PNR_SDC_OUT="$out/${name}_expanded.sdc" >"$out/${name}_timing.log" 2>&1 ||
    { tail -20 "$out/${name}_timing.log"; status=1; continue; }
  python3 scripts/pnr_report.py "$out" "$name" "${design[$block]}" || status=1
done
exit $status
