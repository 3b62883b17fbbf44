#!/usr/bin/env python3
# =============================================================================
# check_reports.py : judge one unit's layout from the flow's reports
# =============================================================================
"""Fails on a missing report or metric, a line it cannot read in the timing
report's path sections, a routing violation, a net left unrouted, or negative
setup or hold slack at either corner."""

import json
import re
import sys
from pathlib import Path


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def load_json(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics, key, source):
    if key not in metrics:
        fail(f"{source} has no {key}")
    return metrics[key]


# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
# Each worst-path section of the final report must name its path type, its
# corner and its slack, and every other line must be a path line.
PATH_LINE = re.compile(
    r"^((Startpoint|Endpoint|Path Group|Path Type|Corner): .+"
    r"|Fanout\s+Cap\s+Slew\s+Delay\s+Time\s+Description"
    r"|-+|\s*"
    r"|\s+(-?[\d.]+\s+)+\S.*"
    r"|\s+\S+ \(net\)"
    r"|\s+\(.+\))$")


def worst_paths(report):
    if not report.is_file():
        fail(f"missing report {report}")
    lines = report.read_text().splitlines()
    found = {}
    for kind in ("min", "max"):
        title = f"finish report_checks -path_delay {kind}"
        if title not in lines:
            fail(f"{report} has no section '{title}'")
        start = lines.index(title) + 2
        corner = slack = None
        for line in lines[start:]:
            if line.startswith("====="):
                break
            if not PATH_LINE.match(line):
                fail(f"{report}: unparsed line in '{title}': {line!r}")
            if line.startswith("Corner:"):
                corner = line.split()[1]
            match = re.match(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
            if match:
                slack = float(match.group(1))
        if corner is None or slack is None:
            fail(f"{report}: '{title}' names no corner or slack")
        found[kind] = (corner, slack)
    return found


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 3:
        fail("usage: check_reports.py WORK_HOME UNIT")
    work, unit = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"

    route = load_json(logs / "5_2_route.json")
    final = load_json(logs / "6_report.json")
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        fail(f"missing report {drc_report}")

    drc = metric(route, "detailedroute__route__drc_errors", "route")
    routed = metric(route, "detailedroute__route__net", "route")
    special = metric(route, "detailedroute__route__net__special", "route")
    antenna = metric(route, "detailedroute__antenna__violating__nets", "route")
    nets = metric(final, "finish__design__nets", "final report")
    cells = metric(final, "finish__design__instance__count__stdcell", "final report")
    macros = metric(final, "finish__design__instance__count__macros", "final report")
    setup = metric(final, "finish__timing__setup__ws", "final report")
    hold = metric(final, "finish__timing__hold__ws", "final report")
    paths = worst_paths(reports / "6_finish.rpt")

    problems = []
    if drc != 0 or drc_report.read_text().strip():
        problems.append(f"{drc} routing violations")
    if routed + special != nets:
        problems.append(f"{nets - routed - special} of {nets} nets unrouted")
    if antenna != 0:
        problems.append(f"{antenna} antenna nets")
    if setup < 0:
        problems.append(f"setup slack {setup:.1f} ps")
    if hold < 0:
        problems.append(f"hold slack {hold:.1f} ps")

    print(f"{unit}: {cells} cells, {macros} macros, {nets} nets, {drc} routing violations, "
          f"setup {setup:.1f} ps ({paths['max'][0]}), hold {hold:.1f} ps ({paths['min'][0]})")
    if problems:
        fail(f"{unit} not closed: " + ", ".join(problems))
    print(f"PASS: {unit} closed")


if __name__ == "__main__":
    main()
