#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs applied to a copy)."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = "dv/mutants/table.tsv"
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
    (r"(?<![<>=!])>(?!=)", ">="),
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

# unit of each file, and the test that a mutant of it runs against
UNITS = {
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
}


def unit_of(path):
    base = os.path.basename(path)
    for prefix, value in sorted(UNITS.items(), key=lambda item: -len(item[0])):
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
                if not stripped or stripped.startswith(("`", "input", "output", "logic", "parameter",
                                                        "localparam", "import", "module", "typedef")):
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
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    fields = FIELDS + (["status"] if any(row.get("status") for row in rows) else [])
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n",
                                extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def draw(count):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidate_lines() if (entry[0], str(entry[1])) not in taken]
    lookup = {f"{path}:{number}": (path, number, kind, text) for path, number, kind, text in pool}
    order = shuffled(sorted(lookup))
    # round robin over units, alternating control and data, each from the shuffled order
    by_unit = {}
    for key in order:
        path, number, kind, text = lookup[key]
        by_unit.setdefault(unit_of(path)[0], []).append(lookup[key])
    units = shuffled(sorted(by_unit))
    want = {"control": count // 2, "data": count - count // 2}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    turn = 0
    while any(want.values()) and any(by_unit.values()):
        kind_wanted = "control" if turn % 2 == 0 else "data"
        if want[kind_wanted] == 0:
            kind_wanted = "data" if kind_wanted == "control" else "control"
        unit = units[turn % len(units)]
        turn += 1
        candidates = [entry for entry in by_unit[unit] if entry[2] == kind_wanted]
        if not candidates:
            continue
        path, number, kind, text = candidates[0]
        by_unit[unit].remove(candidates[0])
        want[kind] -= 1
        rows.append({"id": next_id, "unit": unit, "file": path, "line": number, "class": kind,
                     "old": text.strip(), "new": mutate(text).strip(), "test": unit_of(path)[1]})
        next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE}")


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
    with open("dv/tests/cases/regression.list") as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def build_environment(build_jobs):
    # nproc follows OMP_NUM_THREADS, and JOBS is read first by every build script
    environment = dict(os.environ, OMP_NUM_THREADS=str(build_jobs), JOBS=str(build_jobs))
    if shutil.which("ccache"):
        environment.setdefault("OBJCACHE", "ccache")
    environment.setdefault("CCACHE_DIR", os.path.abspath("build/ccache"))
    environment.setdefault("CCACHE_BASEDIR", os.getcwd())
    environment.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return environment


def copy_sources(copy):
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "scripts", "sw"):
        if os.path.exists(item):
            shutil.copytree(item, os.path.join(copy, item))


def size_arguments(links):
    if not links:
        return {}, ""
    return {"PARAMS": f"-GNumLinks={links}", "EXTRA_VERILATOR_ARGS": f"-CFLAGS -DFC_TB_LINKS={links}"}, \
        f" +links={links}"


# The unmodified testbench is built first, in a copy laid out like a mutant's, so the compiler cache
# holds every object a mutant leaves alone. Each top-level test must pass on it, or its failure on a
# mutant would prove nothing. The tests run side by side, and the ones that pass at the reduced link
# count run there against their mutants too.
class WarmUp:
    def __init__(self, rows, build, build_jobs, links):
        self.tests = sorted({tuple((row["test"].split(":", 1)[1] + ":1").split(":")[:2]) for row in rows
                             if row["test"].startswith("top:")})
        self.build = build
        self.build_jobs = build_jobs
        self.links = links
        self.reduced = set()
        self.full = set()

    def check(self, links, tests):
        name = f"unmodified_links{links}" if links else "unmodified"
        copy = os.path.join(self.build, name)
        copy_sources(copy)
        environment = dict(build_environment(self.build_jobs), **size_arguments(links)[0])
        build_log = os.path.join(self.build, f"{name}.log")
        with open(build_log, "w") as log:
            code = subprocess.run(["bash", "-c", "dv/tb/build.sh build/tb"], cwd=copy, stdout=log,
                                  stderr=subprocess.STDOUT, env=environment).returncode
        if code != 0:
            print(f"unmodified design does not build{f' at {links} links' if links else ''}, see {build_log}")
            return set()

        def run_test(test):
            command = f"build/tb/fc_tb +test={test[0]} +seed={test[1]}{size_arguments(links)[1]}"
            with open(os.path.join(self.build, f"{name}_{test[0]}_{test[1]}.log"), "w") as log:
                log.write(f"== {command}\n")
                log.flush()
                return subprocess.run(["bash", "-c", command], cwd=copy, stdout=log,
                                      stderr=subprocess.STDOUT).returncode == 0

        with concurrent.futures.ThreadPoolExecutor(max_workers=max(len(tests), 1)) as pool:
            passed = {test for test, ok in zip(tests, pool.map(run_test, tests)) if ok}
        size = f" at {links} links" if links else ""
        if passed:
            print(f"unmodified design passes{size}: {' '.join(f'{t}:{s}' for t, s in sorted(passed))}",
                  flush=True)
        if set(tests) - passed:
            print(f"unmodified design fails{size}: "
                  f"{' '.join(f'{t}:{s}' for t, s in sorted(set(tests) - passed))}, see {self.build}/{name}_*.log",
                  flush=True)
        return passed

    # Both sizes build side by side. Every test must pass at the full size, which also serves the
    # rows whose mutants survive the reduced size.
    def start(self):
        if not self.tests:
            return True
        if self.links:
            self.build_jobs = max(self.build_jobs // 2, 1)
        with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
            full = pool.submit(self.check, 0, self.tests)
            if self.links:
                self.reduced = self.check(self.links, self.tests)
            self.full = full.result()
        return set(self.tests) <= self.full


def run_one(row, build, build_jobs, timeout, survey, warm):
    kind, name = row["test"].split(":", 1)
    if kind == "top":
        test = tuple((name + ":1").split(":")[:2])
        if test in warm.reduced and not survey:
            outcome, killers = attempt(row, build, build_jobs, timeout, False, warm.links)
            if outcome in ("killed", "line-gone"):
                return outcome, killers
    return attempt(row, build, build_jobs, timeout, survey, 0)


def attempt(row, build, build_jobs, timeout, survey, links):
    suffix = f"_links{links}" if links else ""
    copy = os.path.join(build, f"m{row['id']}{suffix}")
    copy_sources(copy)
    if not apply(row, copy):
        return "line-gone", []

    # a mutant that does not elaborate is no kill, and its row leaves the table
    elaborate = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                "-f", "rtl/fc_cdu.f", "--top-module", "fc_cdu"],
                               cwd=copy, capture_output=True, text=True)
    if elaborate.returncode != 0:
        return "no-build", []

    kind, name = row["test"].split(":", 1)
    tests = []
    if kind == "unit":
        build_command = f"dv/unit/{name}/run.sh build/unit"
    else:
        test, _, seed = name.partition(":")
        build_command = "dv/tb/build.sh build/tb"
        tests = [(test, seed or "1")]
        if survey:
            tests += [tuple(entry) for entry in regression_tests() if tuple(entry) != tests[0]]

    environment = dict(build_environment(build_jobs), **size_arguments(links)[0])
    log_path = os.path.join(build, f"m{row['id']}{suffix}.log")
    # The limits count the CPU seconds of each process, so a loaded machine cannot turn a slow mutant
    # into a survivor. A run stopped by its limit counts as a timeout, never as a kill. The wall-clock
    # limit, four times as long, catches a process that waits without using the CPU.
    codes = []
    with open(log_path, "w") as log:
        for command in [build_command] + [f"build/tb/fc_tb +test={test} +seed={seed}{size_arguments(links)[1]}"
                                          for test, seed in tests]:
            limit = min(timeout, 900) if command != build_command else timeout
            log.write(f"== {command}\n")
            log.flush()
            start = log.tell()
            process = subprocess.Popen(["bash", "-c", f"ulimit -S -t {limit}; {command}"], cwd=copy, stdout=log,
                                       stderr=subprocess.STDOUT, env=environment, start_new_session=True)
            try:
                code = process.wait(timeout=4 * limit)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                code = None
            with open(log_path) as output:
                output.seek(start)
                stopped = re.search(r"CPU time limit exceeded|\bKilled\b", output.read())
            if code in (-signal.SIGXCPU, 128 + signal.SIGXCPU, -signal.SIGKILL, 128 + signal.SIGKILL) or stopped:
                code = None
            codes.append(code)
            log.write(f"== exit {code}\n")
            if command == build_command and code != 0:
                break
    with open(log_path) as log:
        text = log.read()

    # a test binary that was never built did not run, so it kills nothing
    if codes[0] is None:
        return "timeout", []
    if codes[0] != 0 and (tests or re.search(r"%Error: Exiting due to|make(\[\d+\])?: \*\*\*|^build failed",
                                              text, re.MULTILINE)):
        return "no-build", []
    if tests:
        killers = [f"{test}:{seed}" for (test, seed), code in zip(tests, codes[1:]) if code not in (0, None)]
        outcome = "killed" if codes[1] not in (0, None) else ("timeout" if codes[1] is None else "survived")
    else:
        killers = []
        outcome = "killed" if codes[0] != 0 else "survived"
    shutil.rmtree(copy, ignore_errors=True)
    return outcome, killers


def run(build, units, ids, jobs, build_jobs, timeout, record, survey, links):
    table = read_table()
    rows = [row for row in table if row["unit"] in units or row["id"] in ids]
    if not rows:
        print("no mutant rows for the enabled units")
        return 1
    os.makedirs(build, exist_ok=True)
    build = os.path.abspath(build)
    started = time.monotonic()
    warm = WarmUp(rows, build, max(jobs * build_jobs, 1), 0 if survey else links)

    # An equivalence claim is proved again on every run. The proofs go first, because each takes
    # longer than any mutant, and each may use every core, as eqy runs thousands of short solver
    # jobs that the mutant builds leave room for. Unit rows come next, as each runs a whole suite,
    # and they need no warm-up, so they start beside it. Top-level rows wait for the warm-up.
    claims = [row for row in rows if row.get("status", "").startswith("proved-equivalent")]
    unit_rows = [row for row in rows if not row["test"].startswith("top:")]
    top_rows = [row for row in rows if row["test"].startswith("top:")]
    results = {}
    proofs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=1) as single, \
            concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        warming = single.submit(warm.start)
        for row in claims:
            proofs[row["id"]] = pool.submit(prove, os.path.join(build, "prove"), {row["id"]}, max(jobs, 2))
        futures = {pool.submit(run_one, row, build, build_jobs, timeout, survey, warm): row for row in unit_rows}
        warmed = warming.result()
        if warmed:
            futures.update({pool.submit(run_one, row, build, build_jobs, timeout, survey, warm): row
                            for row in top_rows})
        else:
            results.update({row["id"]: "unchecked" for row in top_rows})
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, killers = future.result()
            results[row["id"]] = outcome
            minutes = (time.monotonic() - started) / 60
            print(f"mutant {row['id']} ({row['file']}:{row['line']}) {row['test']}: {outcome} "
                  f"after {minutes:.1f} min", flush=True)
            if survey:
                print(f"  killed by: {' '.join(killers) or 'none'}", flush=True)

    killed = [row for row in rows if results[row["id"]] == "killed"]
    waived = [row for row in rows if results[row["id"]] != "killed"
              and row.get("status", "").startswith(("waived", "proved-equivalent"))]
    missed = [row for row in rows if results[row["id"]] != "killed" and row not in waived]
    if record:
        for row in killed:
            row["status"] = "killed"
        write_table(table)
    print(f"{len(killed)} killed, {len(waived)} waived, {len(missed)} not killed of {len(rows)} "
          f"in {(time.monotonic() - started) / 60:.1f} min")
    for row in missed:
        print(f"  mutant {row['id']}: {results[row['id']]} ({row['file']}:{row['line']})")

    # a killed row needs no proof, and at most two rows may be waived
    unproved = sum(proofs[row["id"]].result() for row in waived if row["id"] in proofs)
    waivers = [row for row in table if row.get("status", "").startswith("waived")]
    if len(waivers) > 2:
        print(f"{len(waivers)} rows are waived, more than the two allowed")
    return 0 if warmed and not missed and not unproved and len(waivers) <= 2 else 1


def prove(build, ids, jobs):
    rows = [row for row in read_table() if row["id"] in ids]
    if not rows:
        print("no mutant rows with those ids")
        return 1
    status = 0
    for row in rows:
        config = os.path.abspath(f"dv/mutants/m{row['id']}.eqy")
        if not os.path.exists(config):
            print(f"mutant {row['id']}: no equivalence setup in dv/mutants/")
            status = 1
            continue

        # the setup reads the product from gold/ and the mutant from gate/
        work = os.path.abspath(os.path.join(build, f"p{row['id']}"))
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        os.symlink(os.path.abspath("rtl"), os.path.join(work, "gold"))
        shutil.copytree("rtl", os.path.join(work, "mutant", "rtl"))
        if not apply(row, os.path.join(work, "mutant")):
            print(f"mutant {row['id']}: line changed, proof not run")
            status = 1
            continue
        os.symlink(os.path.join("mutant", "rtl"), os.path.join(work, "gate"))

        with open(os.path.join(work, "eqy.log"), "w") as log:
            result = subprocess.run(["eqy", "-f", "-d", "proof", "-j", str(jobs), config], cwd=work,
                                    stdout=log, stderr=subprocess.STDOUT)
        with open(os.path.join(work, "eqy.log")) as log:
            text = log.read()
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in text
        print(f"mutant {row['id']}: {'proved equivalent' if proved else 'NOT proved'} "
              f"(log in {work}/eqy.log)")
        status |= 0 if proved else 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run", "prove"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    parser.add_argument("--ids", default="", help="row ids to run besides the units")
    parser.add_argument("--jobs", type=int, default=4, help="mutants run at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="make jobs of each Verilator build")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds before a mutant counts as not killed")
    parser.add_argument("--links", type=int, default=0,
                        help="reduced link count of the top-level builds, 0 for the full size")
    parser.add_argument("--record", action="store_true", help="mark killed rows in the table")
    parser.add_argument("--survey", action="store_true",
                        help="also run every regression test against top-level rows and list the killers")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count)
        return 0
    if args.command == "prove":
        return prove(args.build, set(args.ids.replace(",", " ").split()), args.jobs)
    return run(args.build, set(args.units.split()), set(args.ids.replace(",", " ").split()), args.jobs,
               args.build_jobs, args.timeout, args.record, args.survey, args.links)


if __name__ == "__main__":
    sys.exit(main())
