#!/bin/sh
# usage: dv/dig/tb/build.sh [output folder]
set -e

repo=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(mkdir -p "${1:-$repo/build/dig_tb}" && cd "${1:-$repo/build/dig_tb}" && pwd)
filelist=$(realpath "${FILELIST:-$repo/rtl/fc_dig.f}")
jobs=${JOBS:-$(nproc)}

# relative paths keep the generated C++ the same in a copy of the repository, so ccache reuses it
cd "$repo"
sources=$(grep -v -e '^[[:space:]]*$' -e '^[[:space:]]*#' -e '^[[:space:]]*//' -e '^+' "$filelist")

if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
fi
export CCACHE_DIR="${CCACHE_DIR:-$repo/build/ccache}"
export CCACHE_BASEDIR="$repo"
export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime

# the testbench packs the sample port by channel count, so it follows the Channels override
channels=$(echo "${PARAMS:-}" | sed -n 's/.*-GChannels=\([0-9]*\).*/\1/p')
channels=${channels:-64}

model=$(ls dv/dig/model/*.cpp 2>/dev/null | grep -v selftest || true)

# Functions are split because gcc takes twice as long over the unsplit ones of the 64-channel
# model. The runs are no slower.
verilator --cc --exe --build --assert -O2 -j "$jobs" --output-groups 0 --output-split-cfuncs 500 \
  ${PARAMS:-} -f dv/common/verilator.f ${EXTRA_VERILATOR_ARGS:-} \
  --top-module fc_dig -Mdir "$out/obj" -o "$out/fc_dig_tb" \
  +incdir+rtl \
  -CFLAGS "-std=c++17 -DVL_USER_STOP -DFC_DIG_CHANNELS=$channels -I$repo/dv/dig/tb -I$repo/dv/common -I$repo/dv/dig/model -I$repo/sw" \
  $sources dv/dig/tb/*.cpp dv/common/*.cpp $model
