#!/usr/bin/env python3
"""Summarize one synthesis timing log; a missing section is a failure."""
import re
import sys

log, label = sys.argv[1], sys.argv[2]
text = open(log).read()
sections = {}
for name in ("area", "cells", "cells by unit", "worst setup slack", "worst hold slack", "paths"):
    match = re.search(rf"== {name}\n(.*?)(?=\n== |\Z)", text, re.S)
    if not match:
        sys.exit(f"synth report: section '{name}' missing in {log}")
    sections[name] = match.group(1).strip()
area = re.search(r"Design area ([\d.]+)", sections["area"])
cells = re.search(r"^(\d+)", sections["cells"], re.M)
setup = re.search(r"worst slack(?: max)? (-?[\d.]+)", sections["worst setup slack"])
hold = re.search(r"worst slack(?: min)? (-?[\d.]+)", sections["worst hold slack"])
units = [line.split(" ", 1) for line in sections["cells by unit"].splitlines()]
if not (area and cells and setup and hold and units) or any(
        len(unit) != 2 or not unit[0].isdigit() for unit in units):
    sys.exit(f"synth report: unparsed line in {log}")
total = int(cells.group(1))
leaves = max(sum(int(count) for count, _ in units), 1)
print(f"{label}: {total} cells, area {area.group(1)} um^2, "
      f"worst setup slack {setup.group(1)} ps, worst hold slack {hold.group(1)} ps at the slow corner")
print("cells by unit:")
for count, unit in units:
    print(f"  {unit:24} {int(count):9,} {100 * int(count) / leaves:5.1f} %")
print("worst endpoints:")
for line in sections["paths"].splitlines()[:16]:
    print("  " + line)
if float(setup.group(1)) < 0 or float(hold.group(1)) < 0:
    sys.exit(f"synth report: negative slack in {label}")
