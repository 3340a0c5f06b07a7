#!/bin/sh
# usage: dv/tb/build.sh [output folder], with FILELIST set to replace rtl/fc_cdu.f
set -e

repo=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "${1:-$repo/build/tb}" && cd "${1:-$repo/build/tb}" && pwd)
filelist=$(realpath "${FILELIST:-$repo/rtl/fc_cdu.f}")
jobs=${JOBS:-$(nproc)}

# Verilator runs in the repository with relative paths, because it writes the source names into
# the C++ it generates. A copy of the repository with one line changed then generates the same
# files wherever the change does not reach, and ccache reuses their objects. Output grouping is
# off for the same reason, as the groups would otherwise follow -j.
cd "$repo"
sources=$(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' "$filelist")

# compiler cache
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi
export CCACHE_DIR="${CCACHE_DIR:-$repo/build/ccache}"
export CCACHE_BASEDIR="$repo"
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

# testbench probes bound into the top; a netlist has no such signals, so PROBES="" leaves them out
probes=${PROBES-$(ls dv/tb/*.sv 2>/dev/null || true)}

# the model self-test has its own main
model=$(ls dv/model/*.cpp | grep -v selftest)

# PARAMS carries -G overrides of a build configuration, EXTRA_VERILATOR_ARGS adds options such as coverage
verilator --cc --exe --build --assert -O2 -j "$jobs" --output-groups 0 ${PARAMS:-} \
  -f dv/common/verilator.f ${EXTRA_VERILATOR_ARGS:-} \
  --top-module fc_cdu -Mdir "$out/obj" -o "$out/fc_tb" \
  +incdir+rtl \
  -CFLAGS "-std=c++17 -DVL_USER_STOP -I$repo/dv/tb -I$repo/dv/common -I$repo/dv/model -I$repo/sw" \
  $sources $probes dv/tb/*.cpp dv/common/*.cpp $model
