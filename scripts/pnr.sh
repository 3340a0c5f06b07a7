#!/usr/bin/env bash
# lay out each reduced size or unit with the stock OpenROAD flow, then check and report it
set -euo pipefail
out=$(realpath -m "${1:-build/pnr}")
cores=${NUM_CORES:-4}
root=$(pwd)
mkdir -p "$out"

# run name, top module and its parameters; PNR_RUNS picks some of them by name
runs=(
  "coinc_hold:fc_coinc_hold:"
  "coinc_former:fc_coinc_former:"
  "coinc_fov:fc_coinc_fov:"
  "coinc_delayed:fc_coinc_delayed:"
  "merge4:fc_merge:NumLinks=4"
  "axi_mux:fc_axi_mux:"
  "hist_exec:fc_hist_exec:"
  "counters4:fc_csr_counters:NumLinks=4"
  "hist_addr:fc_hist_addr:"
  "hist_pending:fc_hist_pending:"
  "coinc_history:fc_coinc_history:"
  "listmode:fc_listmode:"
  "hist8:fc_hist:Lines=8,MaxFills=4,PendingDepth=8,InputDepth=8"
  "calib4:fc_calib:NumLinks=4"
  "lor:fc_lor:"
  "ingress:fc_ingress:"
  "coinc_prompt:fc_coinc_prompt:"
)
selected=${PNR_RUNS:-$(printf '%s\n' "${runs[@]}" | cut -d: -f1)}

status=0
for run in "${runs[@]}"; do
  IFS=: read -r name top params <<<"$run"
  grep -qx "$name" <<<"$selected" || continue
  flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" FC_TOP="$top" FC_PARAMS="$params"
    WORK_HOME="$out" FLOW_VARIANT="$name" NUM_CORES="$cores")

  echo "pnr $name: $top $params"
  "${flow[@]}" >"$out/$name.log" 2>&1 || { tail -20 "$out/$name.log"; status=1; continue; }
  "${flow[@]}" run RUN_SCRIPT="$root/scripts/pnr_timing.tcl" RUN_LOG_NAME_STEM=pnr_timing \
    PNR_SDC_OUT="$out/${name}_expanded.sdc" >"$out/${name}_timing.log" 2>&1 ||
    { tail -20 "$out/${name}_timing.log"; status=1; continue; }
  python3 scripts/pnr_report.py "$out" "$name" || status=1
done
exit $status
