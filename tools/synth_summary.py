#!/usr/bin/env python3
# =============================================================================
# synth_summary.py : slack per clock and area per unit after synthesis
# =============================================================================
# usage: synth_summary.py BUILD_DIR TOP
import glob
import re
import sys
from collections import Counter

build, top = sys.argv[1], sys.argv[2]

# Instance paths that make one row each; others are grouped at their first level
UNIT_DEPTH = {
    "g_port": 2,
    "u_analysis": 2,
}

CELL_LINE = re.compile(r"^\s+([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")


def unit_of(name):
    name = name.lstrip("\\")
    parts = re.split(r"\.(?![^\[]*\])", name)
    if len(parts) == 1:
        return "(top glue)"
    first = re.sub(r"\[\d+\]$", "", parts[0])
    depth = UNIT_DEPTH.get(first, 1)
    unit = parts[:min(depth, len(parts) - 1)]
    # Per-port copies are summed over the four ports
    return ".".join(re.sub(r"\[\d+\]", "[*]", p) for p in unit)


cells = Counter()
flops = Counter()
macros = Counter()
with open(f"{build}/{top}.v") as netlist:
    for line in netlist:
        match = CELL_LINE.match(line)
        if not match:
            continue
        kind, name = match.groups()
        if kind in ("module", "input", "output", "wire", "inout", "assign"):
            continue
        unit = unit_of(name)
        cells[unit] += 1
        if kind.startswith("DFF") or kind.startswith("DHL") or kind.startswith("DLL"):
            flops[unit] += 1
        elif kind.startswith("fake"):
            macros[unit] += 1

if not cells:
    sys.exit(f"no cells found in {build}/{top}.v")

# -----------------------------------------------------------------------------
# Slack per clock
# -----------------------------------------------------------------------------
# The estimate's note names every clock that is missed, and the worst slack
result = None
with open(f"{build}/synth.log") as log:
    for line in log:
        if "FLOW-040" in line:
            result = line.strip()
if result is None:
    sys.exit(f"no synthesis result in {build}/synth.log")
print(result)

# Worst register endpoint of each clock (a virtual clock has none)
for path in sorted(glob.glob(f"{build}/{top}.clock_*")):
    clock = path[len(f"{build}/{top}.clock_"):]
    with open(path) as report:
        text = report.read()
    match = re.search(r"^Endpoint (\S+), slack (-?[0-9.]+)", text, re.M)
    if match:
        print(f"clock {clock}: worst register endpoint {match.group(1)}, slack {float(match.group(2)):.1f} ps in the path report")
    elif "no path is named" in text:
        print(f"clock {clock}: no register endpoint")
    else:
        sys.exit(f"unparsed clock report {path}")

# -----------------------------------------------------------------------------
# Area per unit
# -----------------------------------------------------------------------------
rows = sorted(cells, key=lambda u: -cells[u])
width = max(len(u) for u in rows)
print(f"{'unit':<{width}} {'cells':>10} {'flops':>9} {'macros':>7}")
for unit in rows:
    print(f"{unit:<{width}} {cells[unit]:>10,} {flops[unit]:>9,} {macros[unit]:>7,}")
print(f"{'total':<{width}} {sum(cells.values()):>10,} {sum(flops.values()):>9,} {sum(macros.values()):>7,}")
