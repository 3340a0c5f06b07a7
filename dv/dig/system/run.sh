#!/bin/sh
# usage: dv/dig/system/run.sh BUILD_DIR, with DIG_FILELIST set to replace rtl/fc_dig.f
set -e

repo=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(mkdir -p "${1:?usage: run.sh BUILD_DIR}" && cd "$1" && pwd)
jobs=${JOBS:-$(nproc)}

cd "$repo"
sources=$(cat "${DIG_FILELIST:-rtl/fc_dig.f}" rtl/fc_cdu.f |
  grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' -e '^+' | awk '!seen[$0]++')

if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi
export CCACHE_DIR="${CCACHE_DIR:-$repo/build/ccache}"
export CCACHE_BASEDIR="$repo"
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

verilator --cc --exe --build --assert -O2 -j "$jobs" --output-groups 0 -f dv/common/verilator.f \
  --top-module fc_dig_system -Mdir "$out/obj" -o "$out/fc_dig_system" \
  +incdir+rtl \
  -CFLAGS "-std=c++17 -DVL_USER_STOP -I$repo/dv/dig/tb -I$repo/sw" \
  $sources dv/dig/system/fc_dig_system.sv \
  dv/dig/system/system_main.cpp dv/dig/tb/sipm.cpp

status=0
for seed in 1 2 3; do
  "$out/fc_dig_system" +seed=$seed || status=1
done
exit $status
