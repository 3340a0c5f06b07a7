#!/bin/sh
# usage: dv/tb/build.sh [output folder], with FILELIST set to replace rtl/fc_cdu.f
set -e

repo=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-$repo/build/tb}" && cd "${1:-$repo/build/tb}" && pwd)
filelist=${FILELIST:-$repo/rtl/fc_cdu.f}
jobs=${JOBS:-$(nproc)}

# paths in the file list are relative to the repository root
sources=$(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' "$filelist" |
  sed -e "s|^+incdir+|+incdir+$repo/|" -e "/^[-+]/!s|^|$repo/|")

# testbench probes bound into the top; a netlist has no such signals, so PROBES="" leaves them out
probes=${PROBES-$(ls "$repo"/dv/tb/*.sv 2>/dev/null || true)}

# the model self-test has its own main
model=$(ls "$repo"/dv/model/*.cpp | grep -v selftest)

# PARAMS carries -G overrides of a build configuration, EXTRA_VERILATOR_ARGS adds options such as coverage
verilator --cc --exe --build --assert -O2 -j "$jobs" ${PARAMS:-} ${EXTRA_VERILATOR_ARGS:-} \
  --top-module fc_cdu -Mdir "$out/obj" -o "$out/fc_tb" \
  +incdir+"$repo/rtl" \
  -CFLAGS "-std=c++17 -O2 -DVL_USER_STOP -I$repo/dv/tb -I$repo/dv/model -I$repo/sw" \
  $sources $probes "$repo"/dv/tb/*.cpp $model
