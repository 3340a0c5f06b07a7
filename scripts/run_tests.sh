#!/usr/bin/env bash
# build the testbenches, run the unit tests and the regression list, and report
set -uo pipefail
build=${1:-build}
jobs=$(nproc)
mkdir -p "$build/results"
rm -f "$build"/results/*

# known failures: backquoted test names in the README's known-issues list
known=$(sed -n '/^## Known issues/,/^## /p' README.md | grep -o '^- `[a-z0-9_:]*' | sed 's/^- `//' || true)

run_one() {
  local name=$1; shift
  local log="$build/results/$name.log"
  if "$@" >"$log" 2>&1; then
    echo "PASS" >"$build/results/$name.status"
  else
    echo "FAIL" >"$build/results/$name.status"
  fi
}
export -f run_one
export build

# reference model self-test
mkdir -p "$build/model"
run_one model_selftest bash -c "g++ -std=c++17 -O2 -Wall -Idv/model dv/model/fc_model.cpp \
  dv/model/model_selftest.cpp -o $build/model/model_selftest && $build/model/model_selftest"

# unit testbenches
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -x "$dir/run.sh" ] || { echo "FAIL unit:$unit has no run.sh"; echo FAIL >"$build/results/unit_$unit.status"; continue; }
  run_one "unit_$unit" "$dir/run.sh" "$build/unit_$unit" &
done

# top-level harness
if ! dv/tb/build.sh "$build/tb" >"$build/results/tb_build.log" 2>&1; then
  echo "FAIL top-level harness build (see $build/results/tb_build.log)"
  tail -30 "$build/results/tb_build.log"
  echo FAIL >"$build/results/tb_build.status"
else
  grep -v '^\s*#' dv/tests/cases/regression.list | grep -v '^\s*$' |
    xargs -P "$jobs" -L 1 bash -c 'run_one "$0_$1" '"$build"'/tb/fc_tb +test=$0 +seed=$1'
fi
wait

passed=0; failed=0; unexpected=0
for status in "$build"/results/*.status; do
  name=$(basename "$status" .status)
  base=${name%_[0-9]*}
  if [ "$(cat "$status")" = PASS ]; then
    passed=$((passed + 1)); echo "PASS $name"
  else
    failed=$((failed + 1))
    if grep -qx -e "$name" -e "$base" <<<"$known"; then
      echo "FAIL $name (known issue)"
    else
      unexpected=$((unexpected + 1)); echo "FAIL $name"
      tail -5 "$build/results/$name.log" 2>/dev/null | sed 's/^/    /'
    fi
  fi
done
echo "$passed passed, $failed failed"
[ "$passed" -gt 0 ] || { echo "no test ran"; exit 1; }
[ "$unexpected" -eq 0 ]
