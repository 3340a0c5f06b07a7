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
  local log="$results/build_$1.log"
  if [ "$1" = default ] && [ -n "${COVERAGE_OUT:-}" ]; then
    scripts/coverage.sh --build-only "$COVERAGE_OUT" >"$log" 2>&1
  else
    PARAMS="${params[$1]}" dv/tb/build.sh "$build/tb_$1" >"$log" 2>&1
  fi
  # the runs poll for the status file, so it appears whole
  if [ $? -eq 0 ]; then
    echo PASS >"$results/build_$1.new"
  else
    echo FAIL >"$results/build_$1.new"
  fi
  mv "$results/build_$1.new" "$results/build_$1.status"
}
lists=$(ls dv/tests/cases/*.list)
entries=$(cat $lists | grep -v '^\s*#' | awk 'NF >= 2 { print $1, $2, (NF >= 3 ? $3 : "default") }')
configs=$(awk '{ print $3 }' <<<"$entries" | sort -u)
for config in $configs; do
  [ -n "${params[$config]+set}" ] || { echo "unknown configuration $config"; exit 1; }
done

# The first build fills the compiler cache with the testbench objects that the builds after it
# share. A coverage build of the default configuration (COVERAGE_OUT set) shares none of them, so
# it starts at once and a plain configuration leads the others.
order=$(grep -vx default <<<"$configs" || true)
if [ -n "${COVERAGE_OUT:-}" ]; then
  grep -qx default <<<"$configs" && build_config default &
else
  order=$(grep -x default <<<"$configs" || true; echo "$order")
fi
order=$(grep . <<<"$order" || true)
(
  first=$(head -1 <<<"$order")
  [ -z "$first" ] || build_config "$first"
  for config in $(tail -n +2 <<<"$order"); do
    build_config "$config" &
  done
  wait
) &

# The runs of a configuration start as soon as its build ends, each against that build.
pending=($configs)
while [ ${#pending[@]} -gt 0 ]; do
  waiting=()
  for config in "${pending[@]}"; do
    if [ ! -e "$results/build_$config.status" ]; then
      waiting+=("$config")
      continue
    fi
    testbench=$build/tb_$config/fc_tb
    [ "$config" != default ] || [ -z "${COVERAGE_OUT:-}" ] || testbench=$COVERAGE_OUT/tb/fc_tb
    grep " $config\$" <<<"$entries" | while read -r name seed config; do
      tag="${name}_${seed}"
      [ "$config" = default ] || tag="${name}_${config}_${seed}"
      if [ "$(cat "$results/build_$config.status")" != PASS ]; then
        echo FAIL >"$results/$tag.status"
        echo "testbench build $config failed" >"$results/$tag.log"
        continue
      fi
      run="$tag $testbench +test=$name +seed=$seed"
      if [ "$config" = default ] && [ -n "${COVERAGE_OUT:-}" ]; then
        mkdir -p "$COVERAGE_OUT/data/$tag"
        run+=" $COVERAGE_OUT/data/$tag"
      fi
      echo "$run"
    done
  done
  pending=(${waiting[@]+"${waiting[@]}"})
  [ ${#pending[@]} -eq 0 ] || sleep 2
done | xargs -P "$jobs" -L 1 bash -c '[ -z "$4" ] || export FC_COVERAGE_DIR="$4"; run_one "$0" "$1" "$2" "$3"'
wait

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
