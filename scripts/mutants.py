#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs applied to a copy)."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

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
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of rtl/, never to the product\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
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
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run(build, units):
    rows = [row for row in read_table() if row["unit"] in units]
    if not rows:
        print("no mutant rows for the enabled units")
        return 1
    killed = 0
    survivors = []
    for row in rows:
        copy = os.path.join(build, f"m{row['id']}")
        shutil.rmtree(copy, ignore_errors=True)
        os.makedirs(copy)
        for item in ("rtl", "dv", "scripts", "sw"):
            if os.path.exists(item):
                shutil.copytree(item, os.path.join(copy, item))
        if not apply(row, copy):
            print(f"mutant {row['id']}: line changed, row must be redrawn")
            survivors.append(row)
            continue
        # a mutant that does not elaborate is no kill, and its row leaves the table
        elaborate = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                    "-f", "rtl/fc_cdu.f", "--top-module", "fc_cdu"],
                                   cwd=copy, capture_output=True, text=True)
        if elaborate.returncode != 0:
            print(f"mutant {row['id']}: does not build, row must leave the table")
            survivors.append(row)
            continue
        kind, name = row["test"].split(":", 1)
        if kind == "unit":
            command = [f"dv/unit/{name}/run.sh", "build/unit"]
        else:
            command = ["bash", "-c", f"dv/tb/build.sh build/tb && build/tb/fc_tb +test={name} +seed=1"]
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=1800)
        if result.returncode != 0:
            killed += 1
            print(f"mutant {row['id']} ({row['file']}:{row['line']}): killed by {row['test']}")
        else:
            survivors.append(row)
            print(f"mutant {row['id']} ({row['file']}:{row['line']}): SURVIVED {row['test']}")
        shutil.rmtree(copy, ignore_errors=True)
    print(f"{killed} killed, {len(survivors)} survived of {len(rows)}")
    return 0 if not survivors else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count)
        return 0
    return run(args.build, set(args.units.split()))


if __name__ == "__main__":
    sys.exit(main())
