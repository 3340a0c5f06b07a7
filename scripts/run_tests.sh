#!/usr/bin/env bash
# usage: scripts/run_tests.sh [build folder] [blocks: cdu, dig or "cdu dig", the default]
set -uo pipefail
build=$(realpath -m "${1:-build}")
blocks=${2:-cdu dig}
jobs=${JOBS:-$(nproc)}
results="$build/results"
mkdir -p "$results"
rm -rf "${results:?}"/*

# Known failures are the runs named in backquotes at the head of a known-issues entry, as
# `stress_mix_6` or `dig:pileup_pairs_3_ch8`. Such a run is excused only on a MISS verdict, or
# when its log holds the message that its entry gives after "fails with" in backquotes.
issues=$(sed -n '/^## Known issues/,/^## [^K]/p' README.md | awk '
  /^- / { if (entry != "") print entry; entry = $0; next }
  /^  / && entry != "" { sub(/^ +/, " "); entry = entry $0; next }
  { if (entry != "") print entry; entry = "" }
  END { if (entry != "") print entry }')
known=""
messages=""
while IFS= read -r entry; do
  names=$(grep -oE '^- (`[^`]+`(, | and )?)+' <<<"$entry" | grep -oE '`[^`]+`' | tr -d '`' || true)
  [ -n "$names" ] || continue
  known+="$names"$'\n'
  message=$(grep -oE 'fails with `[^`]+`' <<<"$entry" | head -1 | sed 's/^fails with `//; s/`$//' || true)
  [ -n "$message" ] || continue
  for name in $names; do
    messages+="$name"$'\t'"$message"$'\n'
  done
done <<<"$issues"

# Every run and build leaves its CPU seconds (user and system) in a .cpu file beside its log. A
# testbench gives a MISS verdict (exit code 3) for a missed target once every other check passed.
run_one() {
  local name=$1 TIMEFORMAT="%U %S" code
  shift
  { time "$@" >"$results/$name.log" 2>&1; } 2>"$results/$name.cpu"
  code=$?
  if [ $code -eq 0 ]; then
    echo PASS >"$results/$name.status"
  elif [ $code -eq 3 ] && grep -q '^MISS ' "$results/$name.log"; then
    echo MISS >"$results/$name.status"
  else
    echo FAIL >"$results/$name.status"
  fi
}
export -f run_one
export results

fail_run() {
  echo "$2" >"$results/$1.log"
  echo FAIL >"$results/$1.status"
}

# block layout: file list, test lists, testbench build and binary, unit and system benches
declare -A filelist=([cdu]=rtl/fc_cdu.f [dig]=rtl/fc_dig.f)
declare -A lists=([cdu]="dv/tests/cases/*.list" [dig]="dv/tests/cases/dig/*.list")
declare -A builder=([cdu]=dv/tb/build.sh [dig]=dv/dig/tb/build.sh)
declare -A binary=([cdu]=fc_tb [dig]=fc_dig_tb)
declare -A units=([cdu]="dv/unit/*/" [dig]="dv/dig/unit/*/")
declare -A model=([cdu]=dv/model [dig]=dv/dig/model)
declare -A prefix=([cdu]="" [dig]="dig:")

# build parameters of each configuration a list may name
declare -A params=(
  [cdu.default]=""
  [cdu.nohist]="-GHistEn=0"
  [cdu.nodelayed]="-GDelayedEn=0"
  [cdu.minimal]="-GHistEn=0 -GDelayedEn=0"
  [dig.default]="-GChannels=64"
  [dig.ch8]="-GChannels=8"
  [dig.ch16]="-GChannels=16"
)

# the configuration that collects coverage, default for fc_cdu and ch8 for the digitizer
declare -A measured=()
if [ -n "${COVERAGE_OUT:-}" ]; then
  for block in $blocks; do
    measured[$block]=$(scripts/coverage.sh --config --block "$block")
  done
fi

# Each run is named test_seed, with _config after it outside the default configuration, and
# dig: before the runs of the digitizer.
entries=""
configs=""
for block in $blocks; do
  pre=${prefix[$block]-}
  if [ -z "${filelist[$block]+set}" ]; then
    echo "unknown block $block"
    exit 1
  fi
  if [ ! -f "${filelist[$block]}" ]; then
    fail_run "${pre}filelist" "${filelist[$block]} not found, so block $block cannot be tested"
    continue
  fi

  # reference model self-test, built with the model's other sources
  mkdir -p "$build/$block/model"
  run_one "${pre}model_selftest" bash -c "g++ -std=c++17 -O2 -Wall -I${model[$block]} \
    ${model[$block]}/*.cpp -o $build/$block/model/model_selftest && $build/$block/model/model_selftest" &

  # unit testbenches, with their cover points when the top-level runs collect coverage
  if [ -n "${COVERAGE_OUT:-}" ]; then
    rm -rf "$COVERAGE_OUT/$block/data"
    mkdir -p "$COVERAGE_OUT/$block/data"
  fi
  # The unit testbenches of a block run one after another, so that hist_latency, which builds the
  # model of hist again, takes every object from the compiler cache.
  unit_dirs=""
  for dir in ${units[$block]}; do
    [ -x "$dir/run.sh" ] && unit_dirs+=" $dir"
  done
  [ "$block" = cdu ] || [ -n "$unit_dirs" ] || fail_run "${pre}unit" "no unit testbench in ${units[$block]}"
  (
    for dir in $unit_dirs; do
      unit=$(basename "$dir")
      data=""
      if [ -n "${COVERAGE_OUT:-}" ]; then
        data="$COVERAGE_OUT/$block/data/unit_$unit"
        mkdir -p "$data"
      fi
      FC_COVERAGE_DIR=$data run_one "${pre}unit_$unit" "$dir/run.sh" "$build/$block/unit_$unit"
    done
  ) &

  if [ "$block" = dig ]; then
    run_one "${pre}system" dv/dig/system/run.sh "$build/$block/system" &
  fi

  # shellcheck disable=SC2086
  block_lists=$(ls ${lists[$block]} 2>/dev/null)
  if [ -z "$block_lists" ]; then
    fail_run "${pre}lists" "no test list in ${lists[$block]}"
    continue
  fi
  block_entries=$(cat $block_lists | grep -v '^\s*#' |
    awk -v block="$block" 'NF >= 2 { print block, $1, $2, (NF >= 3 ? $3 : "default") }')
  entries+="$block_entries"$'\n'
  for config in $(awk '{ print $4 }' <<<"$block_entries" | sort -u); do
    if [ -z "${params[$block.$config]+set}" ]; then
      echo "unknown configuration $config of block $block"
      exit 1
    fi
    configs+="$block.$config"$'\n'
  done
done
entries=$(grep . <<<"$entries" || true)
configs=$(grep . <<<"$configs" || true)

# one testbench build for each configuration named in the lists
build_config() {
  local key=$1 block=${1%%.*} config=${1#*.}
  local log="$results/build_$key.log" TIMEFORMAT="%U %S" code
  {
    time if [ "$config" = "${measured[$block]-}" ]; then
      scripts/coverage.sh --build-only --block "$block" "$COVERAGE_OUT/$block" >"$log" 2>&1
    else
      PARAMS="${params[$key]}" "${builder[$block]}" "$build/$block/tb_$config" >"$log" 2>&1
    fi
  } 2>"$results/build_$key.cpu"
  code=$?
  # the runs poll for the status file, so it appears whole
  if [ $code -eq 0 ]; then
    echo PASS >"$results/build_$key.new"
  else
    echo FAIL >"$results/build_$key.new"
  fi
  mv "$results/build_$key.new" "$results/build_$key.status"
}

# The first build of a block fills the compiler cache with the testbench objects that its other
# builds share. A coverage build shares none of them, so it starts at once and a plain
# configuration leads the others.
for block in $blocks; do
  block_configs=$(grep "^$block\." <<<"$configs" || true)
  [ -n "$block_configs" ] || continue
  covered=${measured[$block]-}
  order=$(grep -vx "$block.${covered:-default}" <<<"$block_configs" || true)
  if [ -n "$covered" ]; then
    grep -qx "$block.$covered" <<<"$block_configs" && build_config "$block.$covered" &
  else
    order=$(grep -x "$block.default" <<<"$block_configs" || true; echo "$order")
  fi
  order=$(grep . <<<"$order" || true)
  (
    first=$(head -1 <<<"$order")
    [ -z "$first" ] || build_config "$first"
    for key in $(tail -n +2 <<<"$order"); do
      build_config "$key" &
    done
    wait
  ) &
done

# The runs of a configuration start as soon as its build ends, each against that build.
pending=($configs)
while [ ${#pending[@]} -gt 0 ]; do
  waiting=()
  for key in "${pending[@]}"; do
    if [ ! -e "$results/build_$key.status" ]; then
      waiting+=("$key")
      continue
    fi
    block=${key%%.*}
    config=${key#*.}
    testbench=$build/$block/tb_$config/${binary[$block]}
    coverage=""
    if [ "$config" = "${measured[$block]-}" ]; then
      testbench=$COVERAGE_OUT/$block/tb/${binary[$block]}
      coverage=$COVERAGE_OUT/$block/data
    fi
    grep "^$block [^ ]* [^ ]* $config\$" <<<"$entries" | while read -r _ name seed _; do
      tag="${prefix[$block]-}${name}_${seed}"
      [ "$config" = default ] || tag+="_$config"
      if [ "$(cat "$results/build_$key.status")" != PASS ]; then
        fail_run "$tag" "testbench build $key failed"
        continue
      fi
      run="$tag $testbench +test=$name +seed=$seed"
      if [ -n "$coverage" ]; then
        mkdir -p "$coverage/${name}_$seed"
        run+=" $coverage/${name}_$seed"
      fi
      echo "$run"
    done
  done
  pending=(${waiting[@]+"${waiting[@]}"})
  [ ${#pending[@]} -eq 0 ] || sleep 2
done | xargs -r -P "$jobs" -L 1 bash -c '[ -z "$4" ] || export FC_COVERAGE_DIR="$4"; run_one "$0" "$1" "$2" "$3"'
wait

excused() {
  local message
  [ "$2" = MISS ] && return 0
  message=$(awk -F '\t' -v name="$1" '$1 == name { print $2; exit }' <<<"$messages")
  [ -n "$message" ] && grep -qF -- "$message" "$results/$1.log"
}

passed=0
failed=0
unexpected=0
for status in "$results"/*.status; do
  [ -e "$status" ] || continue
  name=$(basename "$status" .status)
  verdict=$(cat "$status")
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if grep -qxF "$name" <<<"$known"; then
      echo "PASS $name (listed as a known issue)"
    else
      echo "PASS $name"
    fi
    continue
  fi

  failed=$((failed + 1))
  if ! grep -qxF "$name" <<<"$known"; then
    echo "$verdict $name"
  elif excused "$name" "$verdict"; then
    echo "$verdict $name (known issue)"
    continue
  else
    echo "$verdict $name (listed as a known issue, but not for this failure)"
  fi
  unexpected=$((unexpected + 1))
  tail -5 "$results/$name.log" 2>/dev/null | sed 's/^/    /'
done
echo "$passed passed, $failed failed"

# CPU seconds per block, where a unit or system testbench counts its own build as a run
cpu_sum() {
  cat "$@" 2>/dev/null | awk '{ total += $1 + $2 } END { printf "%.0f", total }'
}
for block in $blocks; do
  pre=${prefix[$block]-}
  if [ -z "$pre" ]; then
    run_files=$(ls "$results"/*.cpu | grep -v -e '/build_' -e '/[a-z]*:' || true)
  else
    run_files=$(ls "$results/$pre"*.cpu 2>/dev/null || true)
  fi
  echo "$block CPU seconds: $(cpu_sum "$results"/build_"$block".*.cpu) in testbench builds," \
    "$(cpu_sum $run_files) in $(wc -w <<<"$run_files") runs"
done
[ "$passed" -gt 0 ] || { echo "no test ran"; exit 1; }
[ "$unexpected" -eq 0 ]
