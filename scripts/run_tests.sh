#!/usr/bin/env bash
# build the testbenches, run the unit tests and the regression lists, and report
set -uo pipefail
build=$(realpath -m "${1:-build}")
jobs=${JOBS:-$(nproc)}
results="$build/results"
mkdir -p "$results"
rm -f "$results"/*

# known failures: backquoted test names in the README's known-issues list
known=$(sed -n '/^## Known issues/,/^## [^K]/p' README.md | grep -o '^- `[a-z0-9_]*' | sed 's/^- `//' || true)

run_one() {
  local name=$1
  shift
  if "$@" >"$results/$name.log" 2>&1; then
    echo PASS >"$results/$name.status"
  else
    echo FAIL >"$results/$name.status"
  fi
}
export -f run_one
export results

# build parameters of each shipped configuration
declare -A params=(
  [default]=""
  [nohist]="-GHistEn=0"
  [nodelayed]="-GDelayedEn=0"
  [minimal]="-GHistEn=0 -GDelayedEn=0"
)

# reference model self-test
mkdir -p "$build/model"
run_one model_selftest bash -c "g++ -std=c++17 -O2 -Wall -Idv/model dv/model/fc_model.cpp \
  dv/model/model_selftest.cpp -o $build/model/model_selftest && $build/model/model_selftest" &

# unit testbenches
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  run_one "unit_$unit" "$dir/run.sh" "$build/unit_$unit" &
done

# every configuration named in the regression lists gets its own testbench build
build_config() {
  if PARAMS="${params[$1]}" dv/tb/build.sh "$build/tb_$1" >"$results/build_$1.log" 2>&1; then
    echo PASS >"$results/build_$1.status"
  else
    echo FAIL >"$results/build_$1.status"
  fi
}
lists=$(ls dv/tests/cases/*.list)
configs=$(cat $lists | grep -v '^\s*#' | awk 'NF >= 2 { print (NF >= 3 ? $3 : "default") }' | sort -u)
for config in $configs; do
  [ -n "${params[$config]+set}" ] || { echo "unknown configuration $config"; exit 1; }
done

# The default build goes first, so the other builds find its testbench objects in the compiler
# cache, while the unit testbenches run beside it.
if grep -qx default <<<"$configs"; then
  build_config default
fi
for config in $configs; do
  [ "$config" = default ] || build_config "$config" &
done
wait

# regression runs, each against the build of its configuration
cat $lists | grep -v '^\s*#' | awk 'NF >= 2 { print $1, $2, (NF >= 3 ? $3 : "default") }' |
  while read -r name seed config; do
    tag="${name}_${seed}"
    [ "$config" = default ] || tag="${name}_${config}_${seed}"
    if [ "$(cat "$results/build_$config.status")" != PASS ]; then
      echo FAIL >"$results/$tag.status"
      echo "testbench build $config failed" >"$results/$tag.log"
      continue
    fi
    echo "$tag $build/tb_$config/fc_tb +test=$name +seed=$seed"
  done | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"'

passed=0
failed=0
unexpected=0
for status in "$results"/*.status; do
  name=$(basename "$status" .status)
  base=${name%_[0-9]*}
  if [ "$(cat "$status")" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS $name"
  else
    failed=$((failed + 1))
    if grep -qx -e "$name" -e "$base" <<<"$known"; then
      echo "FAIL $name (known issue)"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL $name"
      tail -5 "$results/$name.log" 2>/dev/null | sed 's/^/    /'
    fi
  fi
done
echo "$passed passed, $failed failed"
[ "$passed" -gt 0 ] || { echo "no test ran"; exit 1; }
[ "$unexpected" -eq 0 ]
