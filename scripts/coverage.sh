#!/usr/bin/env bash
# usage: scripts/coverage.sh [--build-only | --report-only | --config] [--block cdu|dig] [build folder]
set -euo pipefail

# --build-only leaves the instrumented testbench in <folder>/tb for scripts/run_tests.sh, whose
# runs of the measured configuration and unit testbenches then write <folder>/data, --report-only
# reads that data, and --config names the measured configuration
stage=all
block=cdu
while [ $# -gt 0 ]; do
  case "$1" in
    --build-only) stage=build && shift ;;
    --report-only) stage=report && shift ;;
    --config) stage=config && shift ;;
    --block) block=$2 && shift 2 ;;
    *) break ;;
  esac
done

repo=$(cd "$(dirname "$0")/.." && pwd)
jobs=${JOBS:-$(nproc)}
exclusions=$repo/scripts/coverage_exclusions.txt
waivers=$repo/scripts/cover_waivers.txt
minimum=${COVERAGE_MIN:-90}

# The digitizer is measured on its 8-channel build, whose runs are most of its lists. The
# 64-channel build adds instances of the same code but no line or branch of its own.
case "$block" in
  cdu)
    filelist=rtl/fc_cdu.f
    lists="dv/tests/cases/*.list"
    builder=dv/tb/build.sh
    binary=fc_tb
    units=dv/unit
    sources="rtl dv/tb dv/model"
    config=default
    params=""
    ;;
  dig)
    filelist=rtl/fc_dig.f
    lists="dv/tests/cases/dig/*.list"
    builder=dv/dig/tb/build.sh
    binary=fc_dig_tb
    units=dv/dig/unit
    sources="rtl dv/dig/tb dv/dig/model"
    config=ch8
    params="-GChannels=8"
    ;;
  *)
    echo "coverage: unknown block $block"
    exit 1
    ;;
esac
if [ "$stage" = config ]; then
  echo "$config"
  exit 0
fi
[ -f "$repo/$filelist" ] || { echo "coverage: $filelist not found, so block $block has no coverage"; exit 1; }
out=$(mkdir -p "${1:-$repo/build/coverage/$block}" && cd "${1:-$repo/build/coverage/$block}" && pwd)

# entries of the block's regression lists in the measured configuration, as name and seed
entries() {
  # shellcheck disable=SC2086
  (cd "$repo" && cat $lists) | grep -v -e '^\s*#' -e '^\s*$' |
    awk -v config="$config" '(NF == 2 && config == "default") || $3 == config { print $1, $2 }'
}

unit_names() {
  for dir in "$repo/$units"/*/; do
    [ -x "$dir/run.sh" ] && basename "$dir"
  done
  return 0
}

# scripts/run_tests.sh clears the data folder itself before its unit testbenches start
if [ "$stage" = all ]; then
  rm -rf "$out/data" "$out/results"
fi
mkdir -p "$out/data" "$out/results" "$out/hook" "$out/tb"

# The CDU harness does not write a coverage file of its own, so Vfc_cdu::final() is wrapped at
# link time and the data is written right after the model's final blocks run.
symbol=_ZN7Vfc_cdu5finalEv

update() {
  cmp -s "$1" "$2" || mv "$1" "$2"
  rm -f "$1"
}

build_testbench() {
  # The coverage set-up function is split because gcc takes far too long over one function of
  # 14,000 points.
  export EXTRA_VERILATOR_ARGS="--coverage-line --coverage-user --output-split-cfuncs 500"
  if [ "$block" = cdu ] && ! grep -q VM_COVERAGE "$repo"/dv/tb/*.cpp; then
    cat >"$out/hook/coverage_hook.cpp.new" <<HOOK
#include <atomic>
#include <cstdlib>
#include <string>
#include <unistd.h>

#include "Vfc_cdu.h"
#include "verilated_cov.h"

extern "C" void __real_${symbol}(Vfc_cdu* top);

extern "C" void __wrap_${symbol}(Vfc_cdu* top) {
  static std::atomic<int> serial{0};
  __real_${symbol}(top);
  const char* folder = std::getenv("FC_COVERAGE_DIR");
  if (!folder) return;
  std::string name = std::string(folder) + "/cov_" + std::to_string(getpid()) + "_" +
                     std::to_string(serial++) + ".dat";
  top->contextp()->coveragep()->write(name.c_str());
}
HOOK
    update "$out/hook/coverage_hook.cpp.new" "$out/hook/coverage_hook.cpp"
    EXTRA_VERILATOR_ARGS+=" -LDFLAGS -Wl,--wrap=$symbol $out/hook/coverage_hook.cpp"
  fi
  echo "$EXTRA_VERILATOR_ARGS $params" >"$out/hook/arguments.new"
  update "$out/hook/arguments.new" "$out/hook/arguments"

  # a testbench newer than every source is reused
  local stale=yes
  if [ -x "$out/tb/$binary" ]; then
    # shellcheck disable=SC2086
    stale=$(cd "$repo" && find $sources "$out/hook" -newer "$out/tb/$binary" | head -1)
  fi
  if [ -z "$stale" ]; then
    echo "coverage: reusing $out/tb/$binary"
  elif ! PARAMS="$params" bash "$repo/$builder" "$out/tb" >"$out/results/build.log" 2>&1; then
    tail -20 "$out/results/build.log"
    echo "coverage: testbench build failed"
    return 1
  fi
}

# Each entry writes its own data folder, and each unit testbench one folder for all its runs.
# The unit builds take one make job each, as several run side by side.
run_entries() {
  export out binary repo units
  {
    entries | sed 's/^/top /'
    unit_names | sed 's/^/unit /'
  } | xargs -P "$jobs" -L 1 bash -c '
    if [ "$0" = top ]; then
      mkdir -p "$out/data/$1_$2"
      if FC_COVERAGE_DIR="$out/data/$1_$2" "$out/tb/$binary" +test="$1" +seed="$2" \
        >"$out/results/$1_$2.log" 2>&1
      then echo "PASS $1 $2"; else echo "FAIL $1 $2"; fi
    else
      mkdir -p "$out/data/unit_$1"
      if FC_COVERAGE_DIR="$out/data/unit_$1" JOBS=1 "$repo/$units/$1/run.sh" "$out/unit_$1" \
        >"$out/results/unit_$1.log" 2>&1
      then echo "PASS unit_$1"; else echo "FAIL unit_$1"; fi
    fi' |
    sort >"$out/results/summary.txt"
  cat "$out/results/summary.txt"
  echo "$(grep -c '^FAIL' "$out/results/summary.txt" || true) of $(wc -l <"$out/results/summary.txt") runs failed"
}

case "$stage" in
  build)
    build_testbench
    exit 0
    ;;
  all)
    build_testbench
    run_entries
    ;;
esac

# every entry and unit testbench must leave its data, so a crash, a lost write or a run that never
# started fails
missing=0
while read -r name seed; do
  if ! compgen -G "$out/data/${name}_$seed/*.dat" >/dev/null; then
    echo "coverage: no data from ${name}_$seed"
    missing=1
  fi
done < <(entries)
while read -r unit; do
  if [ -z "$(find "$out/data/unit_$unit" -name '*.dat' 2>/dev/null | head -1)" ]; then
    echo "coverage: no data from unit testbench $unit"
    missing=1
  fi
done < <(unit_names)
[ "$missing" -eq 0 ] || exit 1
find "$out/data" -name '*.dat' -print0 | xargs -0 verilator_coverage --write "$out/merged.dat"

# line and branch coverage of the block's files, points merged over instances, and the cover points
# of the top-level and unit testbenches together
python3 - "$out/merged.dat" "$repo" "$exclusions" "$waivers" "$minimum" "$filelist" <<'PARSE'
import collections
import os
import re
import sys

merged, repo, exclusions, waivers = sys.argv[1:5]
minimum = float(sys.argv[5])
failures = []

with open(os.path.join(repo, sys.argv[6])) as handle:
    block_files = [text.strip() for text in handle
                   if text.strip() and not text.strip().startswith(("+", "#", "//"))]

excluded = collections.defaultdict(list)
with open(exclusions) as handle:
    for number, text in enumerate(handle, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            sys.exit(f"coverage: exclusion on line {number} has no reason")
        first, _, last = fields[1].partition("-")
        excluded[fields[0]].append((int(first), int(last or first)))

waived = {}
with open(waivers) as handle:
    for number, text in enumerate(handle, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2 or "." not in fields[0]:
            sys.exit(f"coverage: cover waiver on line {number} needs a module.point name and a reason")
        waived[fields[0]] = fields[1]

def is_excluded(path, line):
    return any(first <= line <= last for first, last in excluded.get(path, []))

def expand(lines):
    result = set()
    for part in lines.split(","):
        first, _, last = part.partition("-")
        if first:
            result.update(range(int(first), int(last or first) + 1))
    return result

line_hits = {}
branch_hits = {}
cover_hits = {}
cover_places = collections.defaultdict(lambda: [0, 0])
points = 0
entry = re.compile(r"^C '(.*)' (\d+)$")
with open(merged) as handle:
    for number, text in enumerate(handle, 1):
        text = text.rstrip("\n")
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = entry.match(text)
        if not match:
            sys.exit(f"coverage: cannot parse line {number} of {merged}")
        points += 1
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        path = os.path.relpath(fields.get("f", ""), repo) if fields.get("f", "").startswith("/") \
            else fields.get("f", "")
        if path not in block_files:
            continue
        count = int(match.group(2))
        kind = fields.get("t", "")
        line = int(fields.get("l", "0"))
        if kind == "line":
            for covered in expand(fields.get("S", str(line))):
                if not is_excluded(path, covered):
                    key = (path, covered)
                    line_hits[key] = line_hits.get(key, 0) + count
        elif kind == "branch":
            if not is_excluded(path, line):
                key = (path, line, fields.get("n", ""), fields.get("o", ""))
                branch_hits[key] = branch_hits.get(key, 0) + count
        elif kind == "user":
            if not fields.get("o"):
                sys.exit(f"coverage: cover point without a name on line {number}")
            key = f"{os.path.splitext(os.path.basename(path))[0]}.{fields['o']}"
            cover_hits[key] = cover_hits.get(key, 0) + count
            cover_places[key][1] += 1
            cover_places[key][0] += count > 0

if points == 0 or not line_hits or not branch_hits:
    sys.exit("coverage: no line or branch points found for the block's files")

def summary(hits):
    per_file = collections.defaultdict(lambda: [0, 0])
    for key, count in hits.items():
        per_file[key[0]][1] += 1
        per_file[key[0]][0] += count > 0
    return per_file

lines = summary(line_hits)
branches = summary(branch_hits)
print(f"{'file':28} {'lines':>12} {'branches':>12}")
for path in sorted(set(lines) | set(branches)):
    line_done, line_all = lines.get(path, [0, 0])
    branch_done, branch_all = branches.get(path, [0, 0])
    print(f"{path:28} {f'{line_done}/{line_all}':>12} {f'{branch_done}/{branch_all}':>12}")

def percent(per_file):
    done = sum(value[0] for value in per_file.values())
    total = sum(value[1] for value in per_file.values())
    return 100.0 * done / total, done, total

line_percent, line_done, line_all = percent(lines)
branch_percent, branch_done, branch_all = percent(branches)
print(f"line coverage {line_percent:.1f}% ({line_done}/{line_all})")
print(f"branch coverage {branch_percent:.1f}% ({branch_done}/{branch_all})")

missed = sorted(key for key, count in branch_hits.items() if count == 0)
with open(merged + ".missed_branches", "w") as handle:
    for key in missed:
        handle.write(f"{key[0]}:{key[1]} {key[3]}\n")

if line_percent < minimum or branch_percent < minimum:
    failures.append(f"line or branch coverage below {minimum:.0f}%")

# Every cover point written in the block's files must show up in the data, so a point lost by the
# build or by a module the default build leaves out is waived by name rather than dropped silently.
declared = set()
label = re.compile(r"`FC_COVER\(\s*(\w+)|^\s*(\w+)\s*:\s*cover\s+property\b")
for path in block_files:
    module = os.path.splitext(os.path.basename(path))[0]
    with open(os.path.join(repo, path)) as handle:
        for text in handle:
            found = label.search(text.split("//")[0])
            if found:
                declared.add(f"{module}.{found.group(1) or found.group(2)}")

known = set(cover_hits) | declared
print()
print(f"{'cover point':48} {'instances hit':>14} {'hits':>10}")
for key in sorted(known):
    if key in cover_hits:
        hit, total = cover_places[key]
        text = f"{key:48} {f'{hit}/{total}':>14} {cover_hits[key]:>10}"
    else:
        text = f"{key:48} {'not built':>14} {'-':>10}"
    if cover_hits.get(key, 0) == 0:
        if key in waived:
            text += f"  waived: {waived[key]}"
        else:
            text += "  NOT HIT"
            failures.append(f"cover point {key} is not hit and not waived")
    elif key in waived:
        text += "  hit, so its waiver must go"
        failures.append(f"cover point {key} is hit and still waived")
    print(text)
# a waiver of a module outside the block is left to the report of its own block
for key in sorted(set(waived) - known):
    source = f"rtl/{key.split('.')[0]}.sv"
    if source in block_files or not os.path.exists(os.path.join(repo, source)):
        failures.append(f"cover waiver {key} names no cover point")
hit_points = sum(1 for key in cover_hits if cover_hits[key] > 0)
print(f"cover points hit {hit_points} of {len(known)}, "
      f"{sum(1 for key in waived if key in known and cover_hits.get(key, 0) == 0)} waived")

for failure in failures:
    print(f"coverage: {failure}")
sys.exit(1 if failures else 0)
PARSE
