#!/usr/bin/env python3
"""Summarize the synthesis timing log; a missing section is a failure."""
import re
import sys

out, links = sys.argv[1], sys.argv[2]
text = open(f"{out}/timing.log").read()
sections = {}
for name in ("area", "cells", "worst setup slack", "worst hold slack", "paths"):
    match = re.search(rf"== {name}\n(.*?)(?=\n== |\Z)", text, re.S)
    if not match:
        sys.exit(f"synth report: section '{name}' missing")
    sections[name] = match.group(1).strip()
area = re.search(r"Design area ([\d.]+)", sections["area"])
cells = re.search(r"^(\d+)", sections["cells"], re.M)
setup = re.search(r"worst slack(?: max)? (-?[\d.]+)", sections["worst setup slack"])
hold = re.search(r"worst slack(?: min)? (-?[\d.]+)", sections["worst hold slack"])
if not (area and cells and setup and hold):
    sys.exit("synth report: unparsed line in the timing log")
print(f"links {links}: {cells.group(1)} cells, area {area.group(1)} um^2, "
      f"worst setup slack {setup.group(1)} ps, worst hold slack {hold.group(1)} ps at the slow corner")
print("worst endpoints:")
for line in sections["paths"].splitlines()[:16]:
    print("  " + line)
