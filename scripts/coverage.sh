#!/usr/bin/env bash
# usage: scripts/coverage.sh [--build-only | --report-only] [build folder]
set -euo pipefail

# --build-only leaves the instrumented testbench in <folder>/tb for scripts/run_tests.sh, whose
# default-configuration runs then write <folder>/data, and --report-only reads that data
stage=all
case "${1:-}" in
  --build-only) stage=build && shift ;;
  --report-only) stage=report && shift ;;
esac

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$repo/build/coverage}" && cd "${1:-$repo/build/coverage}" && pwd)
jobs=${JOBS:-$(nproc)}
exclusions=$repo/scripts/coverage_exclusions.txt
waivers=$repo/scripts/cover_waivers.txt
minimum=${COVERAGE_MIN:-90}

# default-configuration entries of every regression list, as name and seed
entries() {
  cat "$repo"/dv/tests/cases/*.list | grep -v -e '^\s*#' -e '^\s*$' |
    awk 'NF == 2 || $3 == "default" { print $1, $2 }'
}

if [ "$stage" != report ]; then
  rm -rf "$out/data" "$out/results"
fi
mkdir -p "$out/data" "$out/results" "$out/hook" "$out/tb"

# Until the harness writes its own coverage file, Vfc_cdu::final() is wrapped at link time and
# the data is written right after the model's final blocks run.
symbol=_ZN7Vfc_cdu5finalEv

update() {
  cmp -s "$1" "$2" || mv "$1" "$2"
  rm -f "$1"
}

build_testbench() {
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

  # The coverage set-up function is split because gcc takes far too long over one function of
  # 14,000 points.
  export EXTRA_VERILATOR_ARGS="--coverage-line --coverage-user --output-split-cfuncs 500"
  if ! grep -q VM_COVERAGE "$repo"/dv/tb/*.cpp; then
    EXTRA_VERILATOR_ARGS+=" -LDFLAGS -Wl,--wrap=$symbol $out/hook/coverage_hook.cpp"
  fi
  echo "$EXTRA_VERILATOR_ARGS" >"$out/hook/arguments.new"
  update "$out/hook/arguments.new" "$out/hook/arguments"

  # a testbench newer than every source is reused
  local stale=yes
  if [ -x "$out/tb/fc_tb" ]; then
    stale=$(find "$repo/rtl" "$repo/dv/tb" "$repo/dv/model" "$out/hook" -newer "$out/tb/fc_tb" | head -1)
  fi
  if [ -z "$stale" ]; then
    echo "coverage: reusing $out/tb/fc_tb"
  elif ! bash "$repo/dv/tb/build.sh" "$out/tb" >"$out/results/build.log" 2>&1; then
    tail -20 "$out/results/build.log"
    echo "coverage: testbench build failed"
    return 1
  fi
}

# default-configuration entries of every regression list, as name and seed
entries() {
  cat "$repo"/dv/tests/cases/*.list | grep -v -e '^\s*#' -e '^\s*$' |
    awk 'NF == 2 || $3 == "default" { print $1, $2 }'
}

# each entry writes its own data folder
run_entries() {
  export out
  entries | xargs -P "$jobs" -L 1 bash -c '
    mkdir -p "$out/data/$0_$1"
    if FC_COVERAGE_DIR="$out/data/$0_$1" "$out/tb/fc_tb" +test="$0" +seed="$1" >"$out/results/$0_$1.log" 2>&1
    then echo "PASS $0 $1"; else echo "FAIL $0 $1"; fi' |
    sort >"$out/results/summary.txt"
  cat "$out/results/summary.txt"
  echo "$(grep -c '^FAIL' "$out/results/summary.txt" || true) of $(wc -l <"$out/results/summary.txt") tests failed"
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

# every entry must leave its data, so a crash, a lost write or a run that never started fails
missing=0
while read -r name seed; do
  if ! compgen -G "$out/data/${name}_$seed/*.dat" >/dev/null; then
    echo "coverage: no data from ${name}_$seed"
    missing=1
  fi
done < <(entries)
[ "$missing" -eq 0 ] || exit 1
verilator_coverage --write "$out/merged.dat" "$out"/data/*/*.dat

# line and branch coverage of rtl/, points merged over instances, and the cover points
python3 - "$out/merged.dat" "$repo" "$exclusions" "$waivers" "$minimum" <<'PARSE'
import collections
import glob
import os
import re
import sys

merged, repo, exclusions, waivers, minimum = sys.argv[1:5] + [float(sys.argv[5])]
failures = []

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
        if not path.startswith("rtl/"):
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
    sys.exit("coverage: no line or branch points found for rtl/")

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

# Every cover point written in rtl/ must show up in the data, so a point lost by the build or by
# a module the default build leaves out is waived by name rather than dropped silently.
declared = set()
label = re.compile(r"`FC_COVER\(\s*(\w+)|^\s*(\w+)\s*:\s*cover\s+property\b")
for path in sorted(glob.glob(os.path.join(repo, "rtl", "*.sv"))):
    module = os.path.splitext(os.path.basename(path))[0]
    with open(path) as handle:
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
        text += "  hit, waiver can go"
    print(text)
for key in sorted(set(waived) - known):
    failures.append(f"cover waiver {key} names no cover point")
hit_points = sum(1 for key in cover_hits if cover_hits[key] > 0)
print(f"cover points hit {hit_points} of {len(known)}, "
      f"{sum(1 for key in waived if key in known and cover_hits.get(key, 0) == 0)} waived")

for failure in failures:
    print(f"coverage: {failure}")
sys.exit(1 if failures else 0)
PARSE
