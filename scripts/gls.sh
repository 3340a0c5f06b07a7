#!/usr/bin/env bash
# gate-level runs of each block at a reduced size
# usage: scripts/gls.sh [output folder] [blocks: cdu, dig or "cdu dig", the default]
set -euo pipefail
root=$(pwd)
out=$(realpath -m "${1:-build/gls}")
blocks=${2:-cdu dig}
jobs=${JOBS:-3}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out/netlists"

# synthesize name top params [config]: leaves the netlist's path in $netlist
synthesize() {
  local name=$1 top=$2 params=$3 config=${4:-syn/config.mk}
  local design
  design=$(sed -n 's/^export DESIGN_NICKNAME = //p' "$config")
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/$config" FC_TOP="$top" FC_PARAMS="$params" \
    WORK_HOME="$out/synth" FLOW_VARIANT="$name" NUM_CORES="${NUM_CORES:-3}" synth \
    >"$out/synth_$name.log" 2>&1 || { tail -30 "$out/synth_$name.log"; return 1; }
  netlist=$out/synth/results/asap7/$design/$name/1_2_yosys.v
  [ -f "$netlist" ] || { echo "gls: no synthesized netlist at $netlist"; return 1; }
  local count
  # the hierarchy total, or the top's own count where the netlist has no submodules
  count=$(awk '/=== design hierarchy ===/ { total = "" } $NF == "cells" && total == "" { total = $1 }
    END { print total }' "$out/synth/reports/asap7/$design/$name/synth_stat.txt")
  [ -n "$count" ] || { echo "gls: no cell count for $name"; return 1; }
  echo "gls: $name netlist, $count cells"
}

relative() { realpath --relative-to="$root" "$1"; }
combinational=$(ls "$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v)
[ -n "$combinational" ] || { echo "gls: no ASAP7 cell models in $cells"; exit 1; }

# reset_check name testbench netlist defines: icarus runs the library models as they
# are, from unknown flip-flop state
reset_check() {
  local name=$1 bench=$2 netlist=$3 defines=$4
  iverilog -g2012 -o "$out/$name.vvp" $defines -s "$(basename "$bench" .sv)" \
    "$bench" syn/macros/*.sv "$netlist" \
    "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" >"$out/${name}_build.log" 2>&1 ||
    { tail -30 "$out/${name}_build.log"; return 1; }
  vvp -n "$out/$name.vvp" | tee "$out/$name.log"
  grep -q "^PASS gls reset" "$out/$name.log" || { echo "gls: control outputs unknown after reset"; return 1; }
}

# flatten netlist top flat-file
# Verilator did not finish a 4-link netlist of fc_cdu's cell instances in 40 minutes, so every
# combinational cell is replaced by its Liberty function and the hierarchy is flattened into one
# module. The RAM macros stay instances of their models.
flatten() {
  local netlist=$1 top=$2 flat=$3
  {
    echo "read_verilog -sv $root/dv/gls/asap7_flops.v"
    for group in AO OA SIMPLE INVBUF; do
      echo "read_liberty -ignore_miss_func $(ls "$libs"/asap7sc7p5t_${group}_RVT_TT_nldm_*.lib*)"
    done
    for macro in "$root"/syn/macros/*.sv; do
      echo "read_liberty -lib $libs/$(basename "$macro" .sv).lib"
    done
    echo "read_verilog $netlist"
    echo "hierarchy -check -top $top"
    echo "setattr -mod -unset keep_hierarchy *"
    echo "proc"
    echo "flatten -noscopeinfo"
    echo "opt_clean -purge"
    echo "stat"
    echo "write_verilog -noattr $flat"
  } >"${flat%.v}.ys"
  local start=$SECONDS
  yosys -q -l "${flat%.v}.log" "${flat%.v}.ys" >/dev/null || { tail -30 "${flat%.v}.log"; return 1; }
  echo "gls: flat netlist written in $((SECONDS - start)) s"
}

# flat_test flat-file top folder testbench-folder model-folder defines test seed [plusargs]
# The netlist has no internal signals for the testbench probes, so they are left out. The C++ of
# the flat module is compiled without optimization, which shortens the build most and costs a
# short test little.
flat_test() {
  local flat=$1 top=$2 folder=$3 bench=$4 model_dir=$5 defines=$6 test=$7 seed=$8
  shift 8
  local model start
  model=$(ls "$model_dir"/*.cpp | grep -v selftest)
  start=$SECONDS
  verilator --cc --exe --build -O1 -j "$jobs" --output-split 20000 --top-module "$top" \
    -Wno-fatal -Wno-lint -Wno-style -Mdir "$folder" -o "$folder/tb" \
    -CFLAGS "-std=c++17 -DVL_USER_STOP $defines -I$root/$bench -I$root/dv/common -I$root/$model_dir -I$root/sw" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    "$flat" syn/macros/*.sv "$bench"/*.cpp dv/common/*.cpp $model >"${folder}_build.log" 2>&1 ||
    { tail -30 "${folder}_build.log"; return 1; }
  echo "gls: whole-netlist testbench built in $((SECONDS - start)) s"
  start=$SECONDS
  "$folder/tb" +test="$test" +seed="$seed" "$@" | tee "${folder}_test.log"
  grep -q "^PASS $test $seed\$" "${folder}_test.log" || { echo "gls: $test failed on the whole netlist"; return 1; }
  echo "gls: $test ran in $((SECONDS - start)) s"
}

# fc_cdu: one top-level test with the laid-out units as netlists in the RTL top, then the reset
# check and the same test on the whole netlist
gls_cdu() {
  local links params test replaced whole
  # smoke drives links 0 to 3, and a build with fewer links refuses their table writes
  links=${GLS_LINKS:-4}
  params=${GLS_PARAMS:-NumLinks=$links,HistCacheLines=8,HistMaxFills=4,HistPendingDepth=8,HistInputDepth=8}
  test=${GLS_TEST:-smoke 1}

  # laid-out units as run name, top module and parameters; each top has its shell in dv/gls
  units=("coinc_prompt:fc_coinc_prompt:" "coinc_delayed:fc_coinc_delayed:")
  for ((link = 0; link < links; link++)); do units+=("ingress$link:fc_ingress:LinkIndex=$link"); done

  # unit netlists
  # every module of a netlist gets the run name as prefix, so that it clashes neither with the RTL
  # nor with the netlist of another link
  replaced=()
  for unit in "${units[@]}"; do
    IFS=: read -r name top unit_params <<<"$unit"
    synthesize "$name" "$top" "$unit_params"
    perl -0777 -pe 'my %own = map { $_ => 1 } /^module\s+(\\\S+|\w+)/mg;
      s/^(\s*(?:module\s+)?)(\\?)(\S+?)(?=[\s(])/$1 . $2 . ($own{"$2$3"} ? "'"$name"'_" : "") . $3/mge' \
      "$netlist" >"$out/netlists/$name.v"
    replaced+=("$top")
  done

  # mixed-level file list
  # verilator cannot run the library's flip-flop primitives, so its own flip-flop models stand in
  {
    while read -r line; do
      module=$(basename "$line" .sv)
      if printf '%s\n' "${replaced[@]}" | grep -qx "$module"; then echo "dv/gls/$module.sv"; else echo "$line"; fi
    done <rtl/fc_cdu.f
    for file in $combinational "$cells/empty.v"; do echo "-v $(relative "$file")"; done
    echo "dv/gls/asap7_flops.v"
    ls syn/macros/*.sv
    for unit in "${units[@]}"; do relative "$out/netlists/${unit%%:*}.v"; done
  } >"$out/mixed.f"

  top_params=$(sed 's/^/-G/; s/,/ -G/g' <<<"$params")
  start=$SECONDS
  FILELIST="$out/mixed.f" PARAMS="$top_params" JOBS="$jobs" \
    EXTRA_VERILATOR_ARGS="-Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -CFLAGS -DFC_TB_LINKS=$links" \
    dv/tb/build.sh "$out/mixed" >"$out/mixed_build.log" 2>&1 || { tail -30 "$out/mixed_build.log"; return 1; }
  echo "gls: mixed-level testbench built in $((SECONDS - start)) s"
  set -- $test
  start=$SECONDS
  "$out/mixed/fc_tb" +test="$1" +seed="$2" +links="$links" | tee "$out/mixed_test.log"
  grep -q "^PASS $1 $2\$" "$out/mixed_test.log" || { echo "gls: $1 failed on the unit netlists"; return 1; }
  echo "gls: $1 ran in $((SECONDS - start)) s"

  # whole netlist
  synthesize "whole$links" fc_cdu "$params"
  whole=$netlist

  reset_check reset dv/gls/fc_gls_reset_tb.sv "$whole" -DFC_GLS_LINKS="$links"
  flatten "$whole" fc_cdu "$out/flat.v"
  flat_test "$out/flat.v" fc_cdu "$out/whole" dv/tb dv/model "-DFC_TB_LINKS=$links" $test \
    +links="$links"
}

# the digitizer at the channel count of its layout
gls_dig() {
  local channels=${GLS_CHANNELS:-8}
  local test=${GLS_DIG_TEST:-smoke 1}
  synthesize "dig_ch$channels" fc_dig "Channels=$channels" syn/dig/config.mk
  reset_check dig_reset dv/gls/fc_dig_gls_reset_tb.sv "$netlist" -DFC_GLS_CHANNELS="$channels"
  flatten "$netlist" fc_dig "$out/dig_flat.v"
  flat_test "$out/dig_flat.v" fc_dig "$out/dig_whole" dv/dig/tb dv/dig/model \
    "-DFC_DIG_CHANNELS=$channels" $test
}

# the first failing step ends the run
for block in $blocks; do
  case $block in
    cdu) gls_cdu ;;
    dig) gls_dig ;;
    *) echo "gls: unknown block $block"; exit 1 ;;
  esac
done
