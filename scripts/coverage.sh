#!/usr/bin/env bash
# usage: scripts/coverage.sh [build folder]
set -euo pipefail

repo=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${1:-$repo/build/coverage}" && cd "${1:-$repo/build/coverage}" && pwd)
jobs=${JOBS:-$(nproc)}
exclusions=$repo/scripts/coverage_exclusions.txt
minimum=${COVERAGE_MIN:-90}

rm -rf "$out/data" "$out/results"
mkdir -p "$out/data" "$out/results" "$out/hook" "$out/tb"

# Until the harness writes its own coverage file, Vfc_cdu::final() is wrapped at link time and
# the data is written right after the model's final blocks run.
symbol=_ZN7Vfc_cdu5finalEv

update() {
  cmp -s "$1" "$2" || mv "$1" "$2"
  rm -f "$1"
}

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

# Coverage arguments go through EXTRA_VERILATOR_ARGS when dv/tb/build.sh honours it, otherwise
# through a copy of it in the build folder. The coverage set-up function is split because gcc
# takes far too long over one function of 14,000 points.
export EXTRA_VERILATOR_ARGS="--coverage-line --output-split-cfuncs 500"
if ! grep -q VM_COVERAGE "$repo"/dv/tb/*.cpp; then
  EXTRA_VERILATOR_ARGS+=" -LDFLAGS -Wl,--wrap=$symbol $out/hook/coverage_hook.cpp"
fi
builder=$repo/dv/tb/build.sh
if ! grep -q EXTRA_VERILATOR_ARGS "$builder"; then
  sed -e "s|^repo=.*|repo=$repo|" \
    -e 's|--assert -O2|--assert -O2 $EXTRA_VERILATOR_ARGS|' "$builder" >"$out/hook/build.sh.new"
  update "$out/hook/build.sh.new" "$out/hook/build.sh"
  builder=$out/hook/build.sh
fi

# a testbench newer than every source is reused
stale=yes
if [ -x "$out/tb/fc_tb" ]; then
  stale=$(find "$repo/rtl" "$repo/dv/tb" "$repo/dv/model" "$out/hook" -newer "$out/tb/fc_tb" | head -1)
fi
if [ -z "$stale" ]; then
  echo "coverage: reusing $out/tb/fc_tb"
elif ! bash "$builder" "$out/tb" >"$out/results/build.log" 2>&1; then
  tail -20 "$out/results/build.log"
  echo "coverage: testbench build failed"
  exit 1
fi

# regression list
export FC_COVERAGE_DIR=$out/data
grep -v -e '^\s*#' -e '^\s*$' "$repo/dv/tests/cases/regression.list" |
  xargs -P "$jobs" -L 1 bash -c \
    '"$0" +test="$1" +seed="$2" >"'"$out"'/results/$1_$2.log" 2>&1 && echo "PASS $1 $2" || echo "FAIL $1 $2"' \
    "$out/tb/fc_tb" | sort >"$out/results/summary.txt"
cat "$out/results/summary.txt"
echo "$(grep -c '^FAIL' "$out/results/summary.txt") of $(wc -l <"$out/results/summary.txt") tests failed"

shopt -s nullglob
files=("$out"/data/*.dat)
if [ "${#files[@]}" -eq 0 ]; then
  echo "coverage: no coverage data written"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${files[@]}"

# line and branch coverage of rtl/, points merged over instances
python3 - "$out/merged.dat" "$repo" "$exclusions" "$minimum" <<'PARSE'
import collections
import re
import sys

merged, repo, exclusions, minimum = sys.argv[1], sys.argv[2], sys.argv[3], float(sys.argv[4])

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
points = 0
entry = re.compile(r"^C '(.*)' (\d+)$")
with open(merged) as handle:
    for text in handle:
        match = entry.match(text.rstrip("\n"))
        if not match:
            continue
        points += 1
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        path = fields.get("f", "")
        if path.startswith(repo + "/"):
            path = path[len(repo) + 1:]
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
    sys.exit(f"coverage: below {minimum:.0f}%")
PARSE
