#!/usr/bin/env bash
# synthesize the whole block at a reduced link count, then simulate its netlist: one top-level
# test in Verilator, and the reset check from unknown state in Icarus
set -euo pipefail
root=$(pwd)
out=$(realpath -m "${1:-build/gls}")
links=${GLS_LINKS:-4}
test=${GLS_TEST:-smoke 1}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
netlist=$out/synth/results/asap7/fc_cdu/links$links/1_2_yosys.v
mkdir -p "$out"

make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" FC_PARAMS="NumLinks=$links" \
  WORK_HOME="$out/synth" FLOW_VARIANT="links$links" NUM_CORES="${NUM_CORES:-4}" synth \
  >"$out/synth.log" 2>&1 || { tail -30 "$out/synth.log"; exit 1; }
[ -f "$netlist" ] || { echo "gls: no synthesized netlist at $netlist"; exit 1; }
combinational=$(ls "$cells"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_*.v)
[ -n "$combinational" ] || { echo "gls: no ASAP7 cell models in $cells"; exit 1; }

# verilator cannot run the library's flip-flop primitives, so its own flip-flop models stand in
relative() { realpath --relative-to="$root" "$1"; }
{
  echo "rtl/fc_pkg.sv"
  for file in $combinational "$cells/empty.v"; do echo "-v $(relative "$file")"; done
  echo "dv/gls/asap7_flops.v"
  ls syn/macros/*.sv
  relative "$netlist"
} >"$out/netlist.f"

FILELIST="$out/netlist.f" PARAMS="" PROBES="" \
  EXTRA_VERILATOR_ARGS="-Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -CFLAGS -DFC_TB_LINKS=$links" \
  dv/tb/build.sh "$out/tb" >"$out/tb_build.log" 2>&1 || { tail -30 "$out/tb_build.log"; exit 1; }
set -- $test
"$out/tb/fc_tb" +test="$1" +seed="$2" +links="$links" | tee "$out/test.log"
grep -q "^PASS $1 $2\$" "$out/test.log" || { echo "gls: $1 failed on the netlist"; exit 1; }

# icarus runs the library models as they are, from unknown flip-flop state
iverilog -g2012 -o "$out/reset.vvp" -DFC_GLS_LINKS="$links" -s fc_gls_reset_tb \
  dv/gls/fc_gls_reset_tb.sv syn/macros/*.sv "$netlist" \
  "$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v" >"$out/reset_build.log" 2>&1 ||
  { tail -30 "$out/reset_build.log"; exit 1; }
vvp -n "$out/reset.vvp" | tee "$out/reset.log"
grep -q "^PASS gls reset" "$out/reset.log" || { echo "gls: control outputs unknown after reset"; exit 1; }
