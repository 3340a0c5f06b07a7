#!/usr/bin/env python3
"""Check one layout run of the OpenROAD flow and print its figures; anything missing fails."""
import glob
import re
import sys

work, variant = sys.argv[1], sys.argv[2]
design = sys.argv[3] if len(sys.argv) > 3 else "fc_cdu"
logs = f"{work}/logs/asap7/{design}/{variant}"
failures = []


def read(path):
    try:
        return open(path).read()
    except OSError:
        sys.exit(f"pnr report: {path} missing")


def section(text, name):
    match = re.search(rf"^== {re.escape(name)}\n(.*?)(?=^== |\Z)", text, re.S | re.M)
    if not match:
        sys.exit(f"pnr report: section '{name}' missing")
    return match.group(1)


def number(text, pattern, what):
    match = re.search(pattern, text, re.M)
    if not match:
        sys.exit(f"pnr report: no {what}")
    return match.group(1)


timing = read(f"{work}/{variant}_timing.log")
section(timing, "end")

area = float(number(section(timing, "area"), r"^Design area ([\d.]+) um\^2", "design area"))
cells_text = section(timing, "cells")
cells = int(number(cells_text, r"^logic cells (\d+)$", "logic cell count"))
nets_text = section(timing, "nets")
nets = int(number(nets_text, r"^signal nets (\d+)$", "signal net count"))
routed = int(number(nets_text, r"^routed nets (\d+)$", "routed net count"))
if routed != nets:
    failures.append(f"{nets - routed} of {nets} nets unrouted")

# worst slack per corner
slacks = {}
for corner in ("WC", "BC"):
    text = section(timing, f"corner {corner}")
    for kind in ("setup", "hold"):
        value = float(number(text, rf"^{kind} slack (-?[\d.eE+-]+)$", f"{kind} slack at {corner}"))
        slacks[corner, kind] = value
        if value < 0:
            failures.append(f"{kind} slack {value:.1f} ps at {corner}")

# router violations after the last detailed-route iteration
route_log = read(f"{logs}/5_2_route.log")
counts = re.findall(r"Number of violations = (\d+)", route_log)
if not counts:
    sys.exit("pnr report: no violation count in the detailed-route log")
drc = int(counts[-1])
if drc:
    failures.append(f"{drc} router DRC violations")

# every port but the clock has its own minimum and maximum delay
ports = re.findall(r"^(input|output) (\S+)$", section(timing, "ports"), re.M)
if not ports:
    sys.exit("pnr report: no ports listed")
sdc = read(f"{work}/{variant}_expanded.sdc").replace("\\\n", " ")
constrained = {}
for line in sdc.splitlines():
    match = re.match(r"set_(input|output)_delay\s.*?-(min|max)\b.*\[get_ports (?:\{([^}]*)\}|(\S+?))\]",
                     line)
    if match:
        direction, bound, braced, bare = match.groups()
        for name in (braced or bare).split():
            constrained.setdefault((direction, name), set()).add(bound)
    elif line.startswith(("set_input_delay", "set_output_delay")):
        sys.exit(f"pnr report: unparsed line in the written constraints: {line[:120]}")
clocks = {braced or bare for braced, bare in
          re.findall(r"create_clock .*\[get_ports (?:\{([^}]*)\}|(\S+?))\]", sdc)}
missing = [name for direction, name in ports if name not in clocks
           and constrained.get((direction, name)) != {"min", "max"}]
if missing:
    failures.append(f"{len(missing)} ports without both delays, first {missing[0]}")

# run time and peak memory over every step
seconds = 0.0
peak = 0
steps = sorted(glob.glob(f"{logs}/[1-6]_*.log"))
for path in steps:
    text = read(path)
    for elapsed in re.findall(r"Elapsed time: ([\d:.]+)\[h:\]min:sec", text):
        parts = [float(part) for part in elapsed.split(":")]
        while len(parts) < 3:
            parts.insert(0, 0.0)
        seconds += parts[0] * 3600 + parts[1] * 60 + parts[2]
    for memory in re.findall(r"Peak memory: (\d+)KB", text):
        peak = max(peak, int(memory))
if not steps or peak == 0:
    sys.exit("pnr report: no step logs with run time and memory")

print(f"{variant}: {cells} cells, area {area:.0f} um^2, {routed}/{nets} nets routed, "
      f"{drc} router DRC violations, {len(ports)} ports constrained")
for corner in ("WC", "BC"):
    print(f"  {corner}: worst setup slack {slacks[corner, 'setup']:.1f} ps, "
          f"worst hold slack {slacks[corner, 'hold']:.1f} ps")
print(f"  run time {seconds / 60:.0f} min over {len(steps)} steps, peak memory {peak / 1024:.0f} MB")
for failure in failures:
    print(f"  FAIL {failure}")
sys.exit(1 if failures else 0)
