#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs applied to a copy)."""

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
SEED = "fuchu-cdu-mutants"

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![=>])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    (r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
    (r"'0\b", "'1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|full|empty|count|ptr|pointer|pending|busy|armed|fire|hold|grant)\w*",
    re.IGNORECASE)

# Each block has its own table, testbench and size parameter. A unit maps file name prefixes to the
# test that its mutants run against by default: unit:<name> runs the unit testbench of that name,
# top:<test>[:<seed>] one top-level test.
BLOCKS = {
    "cdu": {
        "filelist": "rtl/fc_cdu.f",
        "top": "fc_cdu",
        "table": "dv/mutants/table.tsv",
        "testbench": "dv/tb/build.sh",
        "binary": "fc_tb",
        "unit_benches": "dv/unit",
        "regression": "dv/tests/cases/regression.list",
        "lists": "dv/tests/cases/*.list",
        "size": "NumLinks",
        "configs": {},
        "units": {
            "fc_ingress": ("ingress", "top:scan_random"),
            "fc_merge": ("merge", "unit:merge"),
            "fc_calib": ("calib", "top:scan_random"),
            "fc_reorder": ("calib", "top:scan_random"),
            "fc_coinc": ("coinc", "unit:coinc"),
            "fc_lor": ("lor", "top:scan_random"),
            "fc_listmode": ("listmode", "top:scan_random"),
            "fc_axi_mux": ("listmode", "top:scan_random"),
            "fc_hist": ("hist", "unit:hist"),
            "fc_csr": ("csr", "top:smoke"),
        },
    },
    "dig": {
        "filelist": "rtl/fc_dig.f",
        "top": "fc_dig",
        "table": "dv/mutants/dig/table.tsv",
        "testbench": "dv/dig/tb/build.sh",
        "binary": "fc_dig_tb",
        "unit_benches": "dv/dig/unit",
        "regression": "dv/tests/cases/dig/*.list",
        "lists": "dv/tests/cases/dig/*.list",
        "size": "Channels",
        "configs": {"ch8": 8, "ch16": 16},
        "units": {
            "fc_dig_channel": ("channel", "unit:channel"),
            "fc_dig_collect": ("collect", "top:random_mix:6"),
            "fc_dig_interp": ("interp", "unit:interp"),
            "fc_dig_sort": ("sort", "unit:order"),
            "fc_dig_cascade": ("cascade", "unit:order"),
            "fc_dig_link": ("link", "unit:order"),
            "fc_dig_time": ("time", "top:time_load"),
            "fc_dig_csr": ("csr", "top:random_mix:6"),
        },
    },
}

block_name = "cdu"
block = BLOCKS[block_name]


def unit_of(path):
    base = os.path.basename(path)
    for prefix, value in sorted(block["units"].items(), key=lambda item: -len(item[0])):
        if base.startswith(prefix):
            return value
    return None


def candidate_lines():
    pool = []
    for name in sorted(os.listdir("rtl")):
        path = os.path.join("rtl", name)
        if not name.endswith(".sv") or unit_of(path) is None:
            continue
        reset_depth = 0
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                code = text.split("//")[0]
                stripped = code.strip()
                # reset branches only load constants, so their lines are left out
                if reset_depth:
                    reset_depth += stripped.count("begin") - len(re.findall(r"\bend\b", stripped))
                    continue
                if re.match(r"if \(!rst_ni\) begin", stripped):
                    reset_depth = 1
                    continue
                # a generate loop's bounds fix the structure, so a change there does not elaborate
                if not stripped or stripped.startswith(("`", "input", "output", "logic", "parameter",
                                                        "localparam", "import", "module", "typedef",
                                                        "for (genvar")):
                    continue
                if "assert" in code or "cover" in code or "$" in code:
                    continue
                if mutate(code) is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                pool.append((path, number, kind, text.rstrip("\n")))
    return pool


def mutate(text):
    code, comment = (text.split("//", 1) + [""])[:2]
    for pattern, replacement in OPERATORS:
        new_code, hits = re.subn(pattern, replacement, code, count=1)
        if hits and new_code != code:
            return new_code + (("//" + comment) if comment else "")
    return None


def shuffled(lines):
    # shuf with a fixed random source keeps the draw reproducible
    source = subprocess.run(["bash", "-c", f"yes {SEED} | head -c 1000000"],
                            capture_output=True, check=True).stdout
    with open("/tmp/fc_mutant_seed", "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "--random-source=/tmp/fc_mutant_seed"],
                            input="\n".join(lines), capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def read_table():
    if not os.path.exists(block["table"]):
        return []
    with open(block["table"]) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(block["table"]), exist_ok=True)
    fields = FIELDS + (["status"] if any(row.get("status") for row in rows) else [])
    with open(block["table"], "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n",
                                extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def draw(count, units):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidate_lines() if (entry[0], str(entry[1])) not in taken
            and (not units or unit_of(entry[0])[0] in units)]
    if not pool:
        print(f"no candidate lines in the units {' '.join(sorted(units)) or 'of the block'}")
        return 1
    lookup = {f"{path}:{number}": (path, number, kind, text) for path, number, kind, text in pool}
    order = shuffled(sorted(lookup))
    # round robin over units, alternating control and data, each from the shuffled order
    by_unit = {}
    for key in order:
        path, number, kind, text = lookup[key]
        by_unit.setdefault(unit_of(path)[0], []).append(lookup[key])
    unit_order = shuffled(sorted(by_unit))
    want = {"control": count // 2, "data": count - count // 2}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    turn = 0
    while any(want.values()) and any(by_unit.values()):
        kind_wanted = "control" if turn % 2 == 0 else "data"
        if want[kind_wanted] == 0:
            kind_wanted = "data" if kind_wanted == "control" else "control"
        unit = unit_order[turn % len(unit_order)]
        turn += 1
        candidates = [entry for entry in by_unit[unit] if entry[2] == kind_wanted]
        if not candidates:
            if not any(entry[2] == kind_wanted for entries in by_unit.values() for entry in entries):
                want[kind_wanted] = 0
            continue
        path, number, kind, text = candidates[0]
        by_unit[unit].remove(candidates[0])
        want[kind] -= 1
        rows.append({"id": next_id, "unit": unit, "file": path, "line": number, "class": kind,
                     "old": text.strip(), "new": mutate(text).strip(), "test": unit_of(path)[1]})
        next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {block['table']}")
    return 0


def apply(row, copy):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # lines above may have moved; the row still stands while its text is there exactly once
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def regression_tests():
    entries = []
    for path in sorted(glob.glob(block["regression"])):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 2 and not line.startswith("#") and fields[2:3] in ([], ["default"]):
                    entries.append(tuple(fields[:2]))
    return entries


# Mutant builds take the compile levels of every testbench build. Small output files, without
# grouping, let ccache reuse every file that a one-line change leaves alone. Case tables are named
# after their contents and declared in the shared header, which every file includes, so -fno-table
# keeps a changed case from recompiling them all.
MUTANT_VERILATOR_ARGS = "--output-groups 0 --output-split 4000 --output-split-cfuncs 1000 -fno-table"


def build_environment(build_jobs, size=0):
    # nproc follows OMP_NUM_THREADS, and JOBS is read first by every build script
    environment = dict(os.environ, OMP_NUM_THREADS=str(build_jobs), JOBS=str(build_jobs))
    if shutil.which("ccache"):
        environment.setdefault("OBJCACHE", "ccache")
    environment.setdefault("CCACHE_DIR", os.path.abspath("build/ccache"))
    environment.setdefault("CCACHE_BASEDIR", os.getcwd())
    environment.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    arguments = MUTANT_VERILATOR_ARGS
    if size:
        environment["PARAMS"] = f"-G{block['size']}={size}"
        if block["size"] == "NumLinks":
            arguments += f" -CFLAGS -DFC_TB_LINKS={size}"
    environment["EXTRA_VERILATOR_ARGS"] = arguments
    return environment


def test_command(test, seed, size):
    links = f" +links={size}" if size and block["size"] == "NumLinks" else ""
    return f"build/tb/{block['binary']} +test={test} +seed={seed}{links}"


# A command runs in a process group of its own, under a CPU limit per process and a wall-clock
# limit four times as long, which catches a process that waits without using the CPU. It returns
# the exit code, None when a limit stopped it, and the CPU seconds of the group.
def stop_group(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_limited(command, cwd, log, environment, limit):
    log.write(f"== {command}\n")
    log.flush()
    start = log.tell()
    process = subprocess.Popen(["bash", "-c", f"ulimit -S -t {limit}; {command}"], cwd=cwd, stdout=log,
                               stderr=subprocess.STDOUT, env=environment, start_new_session=True)
    timer = threading.Timer(4 * limit, stop_group, (process.pid,))
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    code = process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    with open(log.name) as output:
        output.seek(start)
        stopped = re.search(r"CPU time limit exceeded|\bKilled\b", output.read())
    if code in (-signal.SIGXCPU, 128 + signal.SIGXCPU, -signal.SIGKILL, 128 + signal.SIGKILL) or stopped:
        code = None
    log.write(f"== exit {code}, {cpu:.0f} CPU s\n")
    log.flush()
    return code, cpu


def copy_sources(copy):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "scripts", "sw"):
        if os.path.exists(item):
            shutil.copytree(item, os.path.join(copy, item))


def top_test(row):
    return tuple((row["test"].split(":", 1)[1] + ":1").split(":")[:2])


# The unmodified testbench is built in a copy laid out like a mutant's, so the compiler cache holds
# every object a mutant leaves alone, and each top-level test must pass on it, or its failure on a
# mutant would prove nothing. One build serves each size that the rows' tests need.
class WarmUp:
    def __init__(self, rows, build, survey, timeout):
        self.tests = sorted({top_test(row) for row in rows if row["test"].startswith("top:")})
        self.build = build
        self.survey = survey
        self.timeout = timeout
        self.cpu = 0.0
        self.locks = {}
        self.passed = {}
        self.guard = threading.Lock()

    def size_of(self, test):
        return 0 if self.survey else list_size(test)

    def sizes(self):
        return sorted({self.size_of(test) for test in self.tests})

    # tests that pass unmodified at this size, built on first use
    def at(self, size):
        with self.guard:
            lock = self.locks.setdefault(size, threading.Lock())
        with lock:
            if size not in self.passed:
                tests = [test for test in self.tests if self.size_of(test) == size]
                self.passed[size] = self.check(size, tests)
            return self.passed[size]

    def check(self, size, tests):
        name = f"unmodified_size{size}" if size else "unmodified"
        copy = os.path.join(self.build, name)
        copy_sources(copy)
        build_log = os.path.join(self.build, f"{name}.log")
        environment = build_environment(1, size)
        with open(build_log, "w") as log:
            code, cpu = run_limited(f"{block['testbench']} build/tb", copy, log, environment, self.timeout)
        label = f" at {block['size']}={size}" if size else ""
        if code != 0:
            print(f"unmodified design does not build{label}, see {build_log}", flush=True)
            self.add_cpu(cpu)
            return set()
        passed = set()
        for test in tests:
            with open(os.path.join(self.build, f"{name}_{test[0]}_{test[1]}.log"), "w") as log:
                code, seconds = run_limited(test_command(test[0], test[1], size), copy, log, environment,
                                            min(self.timeout, 900))
            cpu += seconds
            if code == 0:
                passed.add(test)
        self.add_cpu(cpu)
        if passed:
            print(f"unmodified design passes{label}: {' '.join(f'{t}:{s}' for t, s in sorted(passed))}, "
                  f"{cpu:.0f} CPU s", flush=True)
        if set(tests) - passed:
            print(f"unmodified design fails{label}: "
                  f"{' '.join(f'{t}:{s}' for t, s in sorted(set(tests) - passed))}, see {self.build}/{name}_*.log",
                  flush=True)
        return passed

    def add_cpu(self, seconds):
        with self.guard:
            self.cpu += seconds


# A top-level row is built and run at the smallest size at which the test lists run its test and
# seed, and at the full size when no reduced configuration of the lists runs them.
def list_size(test):
    sizes = []
    for path in glob.glob(block["lists"]):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if line.lstrip().startswith("#") or fields[:2] != list(test):
                    continue
                sizes.append(block["configs"].get(fields[2], 0) if len(fields) > 2 else 0)
    return min(sizes, key=lambda size: size or 1 << 20, default=0)


def run_one(row, build, timeout, survey, warm):
    kind, name = row["test"].split(":", 1)
    if kind != "top":
        return attempt(row, build, timeout, False, 0)
    test = top_test(row)
    size = warm.size_of(test)
    if test not in warm.at(size):
        return "unchecked", [], 0.0
    return attempt(row, build, timeout, survey, size)


# returns the outcome, the tests that killed the mutant and the CPU seconds of its build and runs
def attempt(row, build, timeout, survey, size):
    suffix = f"_size{size}" if size else ""
    copy = os.path.join(build, f"m{row['id']}{suffix}")
    copy_sources(copy)
    if not apply(row, copy):
        return "line-gone", [], 0.0

    kind, name = row["test"].split(":", 1)
    tests = []
    if kind == "unit":
        script = f"{block['unit_benches']}/{name}/run.sh"
        if not os.path.exists(os.path.join(copy, script)):
            return "no-test", [], 0.0
        build_command = f"{script} build/unit"
    else:
        test, seed = top_test(row)
        build_command = f"{block['testbench']} build/tb"
        tests = [(test, seed)]
        if survey:
            tests += [entry for entry in regression_tests() if entry != tests[0]]

    # The limits count the CPU seconds of each process, so a loaded machine cannot turn a slow mutant
    # into a survivor. A run stopped by its limit counts as a timeout, never as a kill.
    environment = build_environment(1, size)
    log_path = os.path.join(build, f"m{row['id']}{suffix}.log")
    codes = []
    cpu = 0.0
    with open(log_path, "w") as log:
        # A mutant that does not elaborate is no kill, and its row leaves the table. A unit testbench
        # fails alike on a build error and on a test, so its rows are elaborated in the block's top
        # first. The top-level build stops on any error that elaboration finds.
        if kind == "unit":
            code, cpu = run_limited(f"verilator --lint-only -Wno-fatal -Wno-lint -Wno-style "
                                    f"-f {block['filelist']} --top-module {block['top']}", copy, log,
                                    environment, timeout)
            if code != 0:
                return "no-build", [], cpu
        for command in [build_command] + [test_command(test, seed, size) for test, seed in tests]:
            limit = min(timeout, 900) if command != build_command else timeout
            code, seconds = run_limited(command, copy, log, environment, limit)
            cpu += seconds
            codes.append(code)
            if command == build_command and code != 0:
                break
    with open(log_path) as log:
        text = log.read()

    # a test binary that was never built did not run, so it kills nothing
    if codes[0] is None:
        return "timeout", [], cpu
    if codes[0] != 0 and (tests or re.search(r"%Error: Exiting due to|make(\[\d+\])?: \*\*\*|^build failed",
                                              text, re.MULTILINE)):
        return "no-build", [], cpu
    if tests:
        killers = [f"{test}:{seed}" for (test, seed), code in zip(tests, codes[1:]) if code not in (0, None)]
        outcome = "killed" if codes[1] not in (0, None) else ("timeout" if codes[1] is None else "survived")
    else:
        killers = []
        outcome = "killed" if codes[0] != 0 else "survived"
    shutil.rmtree(copy, ignore_errors=True)
    return outcome, killers, cpu


def run(build, units, ids, jobs, timeout, record, survey):
    if not os.path.exists(block["filelist"]):
        print(f"{block['filelist']} not found, so block {block_name} has no mutants to run")
        return 1
    table = read_table()
    rows = [row for row in table if row["unit"] in units or row["id"] in ids]
    if not rows:
        print(f"no mutant rows for the enabled units of block {block_name}")
        return 1
    os.makedirs(build, exist_ok=True)
    build = os.path.abspath(build)
    started = time.monotonic()
    warm = WarmUp(rows, build, survey, timeout)

    # Every task takes one processor, so JOBS bounds the whole run. An equivalence claim is proved
    # again on every run. The proofs and the warm-up builds go first, because each takes longer
    # than a mutant, then the unit rows, which need no warm-up, and the top-level rows, which wait
    # in their task for the warm-up of their size.
    claims = [row for row in rows if row.get("status", "").startswith("proved-equivalent")]
    unit_rows = [row for row in rows if not row["test"].startswith("top:")]
    top_rows = [row for row in rows if row["test"].startswith("top:")]
    results = {}
    proofs = {}
    row_cpu = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for size in warm.sizes():
            pool.submit(warm.at, size)
        for row in claims:
            proofs[row["id"]] = pool.submit(prove_row, row, os.path.join(build, "prove"), 1)
        futures = {pool.submit(run_one, row, build, timeout, survey, warm): row
                   for row in unit_rows + top_rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, killers, cpu = future.result()
            results[row["id"]] = outcome
            row_cpu += cpu
            minutes = (time.monotonic() - started) / 60
            print(f"mutant {row['id']} ({row['file']}:{row['line']}) {row['test']}: {outcome} "
                  f"after {minutes:.1f} min, {cpu:.0f} CPU s", flush=True)
            if survey:
                print(f"  killed by: {' '.join(killers) or 'none'}", flush=True)

    # a killed row needs no proof, and an equivalence claim whose proof fails is not killed
    killed = [row for row in rows if results[row["id"]] == "killed"]
    equivalent = [row for row in rows if results[row["id"]] != "killed" and row["id"] in proofs
                  and proofs[row["id"]].result()[0]]
    waived = [row for row in rows if results[row["id"]] != "killed"
              and row.get("status", "").startswith("waived")]
    missed = [row for row in rows if row not in killed + equivalent + waived]
    proof_cpu = sum(proof.result()[1] for proof in proofs.values())
    if record:
        for row in killed:
            row["status"] = "killed"
        write_table(table)
    print(f"{len(killed)} killed, {len(equivalent)} proved equivalent, {len(waived)} waived, "
          f"{len(missed)} not killed of {len(rows)} in {(time.monotonic() - started) / 60:.1f} min")
    print(f"CPU seconds: {row_cpu:.0f} in mutants, {warm.cpu:.0f} in unmodified builds and runs, "
          f"{proof_cpu:.0f} in proofs")
    for row in missed:
        print(f"  mutant {row['id']}: {results[row['id']]} ({row['file']}:{row['line']})")

    # at most two rows of the table may be waived
    waivers = [row for row in table if row.get("status", "").startswith("waived")]
    if len(waivers) > 2:
        print(f"{len(waivers)} rows are waived, more than the two allowed")
    return 0 if not missed and len(waivers) <= 2 else 1


def prove(build, ids, jobs):
    rows = [row for row in read_table() if row["id"] in ids]
    if not rows:
        print("no mutant rows with those ids")
        return 1
    return 0 if all([prove_row(row, build, jobs)[0] for row in rows]) else 1


# returns whether the row's mutant was proved equivalent, and the CPU seconds of the proof
def prove_row(row, build, jobs):
    config = os.path.abspath(os.path.join(os.path.dirname(block["table"]), f"m{row['id']}.eqy"))
    if not os.path.exists(config):
        print(f"mutant {row['id']}: no equivalence setup in {os.path.dirname(block['table'])}/")
        return False, 0.0

    # the setup reads the product from gold/ and the mutant from gate/
    work = os.path.abspath(os.path.join(build, f"p{row['id']}"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    os.symlink(os.path.abspath("rtl"), os.path.join(work, "gold"))
    shutil.copytree("rtl", os.path.join(work, "mutant", "rtl"))
    if not apply(row, os.path.join(work, "mutant")):
        print(f"mutant {row['id']}: line changed, proof not run")
        return False, 0.0
    os.symlink(os.path.join("mutant", "rtl"), os.path.join(work, "gate"))

    log_path = os.path.join(work, "eqy.log")
    with open(log_path, "w") as log:
        code, cpu = run_limited(f"eqy -f -d proof -j {jobs} {config}", work, log, os.environ, 1800)
    with open(log_path) as log:
        proved = code == 0 and "Successfully proved designs equivalent" in log.read()
    print(f"mutant {row['id']}: {'proved equivalent' if proved else 'NOT proved'}, {cpu:.0f} CPU s "
          f"(log in {log_path})", flush=True)
    return proved, cpu


def main():
    global block, block_name
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run", "prove"])
    parser.add_argument("--block", default="cdu", choices=sorted(BLOCKS))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    parser.add_argument("--ids", default="", help="row ids to run besides the units")
    parser.add_argument("--jobs", type=int, default=4, help="processors the run may use")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds before a mutant counts as not killed")
    parser.add_argument("--record", action="store_true", help="mark killed rows in the table")
    parser.add_argument("--survey", action="store_true",
                        help="also run every regression test against top-level rows at the full size "
                             "and list the killers")
    args = parser.parse_args()
    block_name = args.block
    block = BLOCKS[block_name]
    units = set(args.units.split())
    if args.command == "draw":
        return draw(args.count, units)
    if args.command == "prove":
        return prove(args.build, set(args.ids.replace(",", " ").split()), args.jobs)
    return run(args.build, units, set(args.ids.replace(",", " ").split()), max(args.jobs, 1),
               args.timeout, args.record, args.survey)


if __name__ == "__main__":
    sys.exit(main())
