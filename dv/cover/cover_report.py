#!/usr/bin/env python3
# =============================================================================
# cover_report.py : line, branch and cover point figures from coverage data
# =============================================================================
"""Read a merged coverage database and judge it.

Line and branch points of files under rtl/ are summed over every instance,
parameter set and testbench, since each build names its hierarchy and its
parameterized modules differently. The totals are
also taken from the coverage tool's own summary of the same points, and the
two must agree. Every cover point named in the points list must be present and
hit, and no cover point may be missing from the list. Every run named on the
command line must have left its data file.

A run or cover point may be listed in the known issues as an item of the
coverage target (coverage:ITEM,ITEM). Its failure is then reported as known,
and the script exits with 3 (KNOWN_ONLY) when nothing else failed. A listed item
that did not fail is reported too. Line and branch figures are never known.
"""

import argparse
import collections
import os
import re
import subprocess
import sys

KNOWN_ONLY = 3
KNOWN_TARGET = "coverage"
RUN_PREFIX = "cov-run-"

FIELD_SEP = "\x01"
VALUE_SEP = "\x02"
ENTRY = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_points_list(path):
    names = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            name = text.split()[0]
            if name in names:
                fail(f"{path}:{number}: cover point {name} listed twice")
            names.append(name)
    if not names:
        fail(f"{path}: no cover points listed")
    return names


def read_known_items(path):
    items = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.split():
                continue
            target, _, names = text.split()[0].partition(":")
            if target != KNOWN_TARGET:
                continue
            if not names:
                fail(f"{path}:{number}: {KNOWN_TARGET} listed without a run or cover point")
            for name in names.split(","):
                if not name or name in items:
                    fail(f"{path}:{number}: empty or repeated item {name!r}")
                items.append(name)
    return items


def run_data_name(run):
    return run[len(RUN_PREFIX):].replace("-", "_") + ".dat"


def read_database(path):
    entries = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            match = ENTRY.match(text)
            if not match:
                fail(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split(FIELD_SEP):
                if not item:
                    continue
                if VALUE_SEP not in item:
                    fail(f"{path}:{number}: field without a value")
                key, value = item.split(VALUE_SEP, 1)
                fields[key] = value
            if "t" not in fields or "f" not in fields:
                fail(f"{path}:{number}: entry without type or file")
            entries.append((fields, int(match.group(2))))
    if not entries:
        fail(f"{path}: no coverage entries")
    return entries


def tool_summary(path):
    result = subprocess.run(["verilator_coverage", "--report", "summary", path],
                            capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"verilator_coverage --report summary failed: {result.stderr.strip()}")
    figures = {}
    for text in result.stdout.splitlines():
        match = re.match(r"\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text)
        if match:
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch"):
        if kind not in figures:
            fail(f"no {kind} figure in the coverage tool's summary")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("database")
    parser.add_argument("--points", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--threshold", type=float, required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--runs-failed", action="store_true")
    args = parser.parse_args()

    listed = read_points_list(args.points)
    known = read_known_items(args.known)
    runs = args.runs.split()
    if not runs:
        fail("no runs named")
    for run in runs:
        if not run.startswith(RUN_PREFIX):
            fail(f"run {run} is not a coverage run target")
    for name in known:
        if name not in runs and name not in listed:
            fail(f"known issue item {name} is neither a coverage run nor a listed cover point")
    entries = read_database(args.database)

    # Runs that left no data. A passing run always leaves its file.
    expected = {run_data_name(run): run for run in runs}
    present = set(name for name in os.listdir(args.data) if name.endswith(".dat"))
    failed_runs = [run for name, run in expected.items() if name not in present]

    # Line and branch points of the RTL, without the instance name and the
    # parameter suffix that Verilator adds to a module's name
    code = collections.Counter()
    for fields, count in entries:
        if fields["t"] in ("line", "branch") and fields["f"].startswith("rtl/"):
            fields = dict(fields)
            fields["page"] = re.sub(r"__P\d+$", "", fields.get("page", ""))
            key = tuple((k, v) for k, v in sorted(fields.items()) if k != "h")
            code[key] += count

    # Cover points of the cover files, summed over instances
    points = collections.Counter()
    for fields, count in entries:
        if fields["t"] == "user" and fields["f"].startswith("dv/cover/"):
            points[fields.get("o", "")] += count
        elif fields["t"] == "covergroup" and fields["f"].startswith("dv/cover/"):
            points[fields.get("h", "")] += count

    # Per-file figures
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    totals = {"line": [0, 0], "branch": [0, 0]}
    for key, count in code.items():
        fields = dict(key)
        kind = fields["t"]
        per_file[fields["f"]][kind][1] += 1
        totals[kind][1] += 1
        if count > 0:
            per_file[fields["f"]][kind][0] += 1
            totals[kind][0] += 1
    if totals["line"][1] == 0 or totals["branch"][1] == 0:
        fail("no RTL line or branch points in the database")

    # The coverage tool's own totals of the same points
    merged = os.path.join(os.path.dirname(args.report) or ".", "rtl_merged.dat")
    with open(merged, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, count in sorted(code.items()):
            text = FIELD_SEP + FIELD_SEP.join(k + VALUE_SEP + v for k, v in key)
            handle.write(f"C '{text}' {count}\n")
    figures = tool_summary(merged)
    for kind in ("line", "branch"):
        if figures[kind] != tuple(totals[kind]):
            fail(f"{kind} points {totals[kind]} disagree with the tool's {figures[kind]}")

    # Report
    lines = []
    lines.append(f"{'file':40s} {'lines':>15s} {'branches':>15s}")
    for name in sorted(per_file):
        figure = per_file[name]
        line_hit, line_total = figure["line"]
        branch_hit, branch_total = figure["branch"]
        lines.append(f"{name:40s} {line_hit:6d}/{line_total:<6d}{percent(line_hit, line_total):5.1f}% "
                     f"{branch_hit:6d}/{branch_total:<6d}{percent(branch_hit, branch_total):5.1f}%")
    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    lines.append(f"{'total':40s} {totals['line'][0]:6d}/{totals['line'][1]:<6d}{line_figure:5.1f}% "
                 f"{totals['branch'][0]:6d}/{totals['branch'][1]:<6d}{branch_figure:5.1f}%")
    lines.append("")

    failures = []
    known_failures = []
    for name in listed:
        if name not in points:
            lines.append(f"MISSING  {name}")
            failures.append(f"cover point {name} not in the database")
        elif points[name] == 0:
            lines.append(f"UNHIT    {name}")
            if name in known:
                known_failures.append(name)
            else:
                failures.append(f"cover point {name} not hit")
        else:
            lines.append(f"HIT      {name} {points[name]}")
    for name in sorted(points):
        if name not in listed:
            failures.append(f"cover point {name} is not in {args.points}")

    # Runs
    for run in runs:
        if run not in failed_runs:
            continue
        lines.append(f"FAILED   {run}")
        if run in known:
            known_failures.append(run)
        else:
            failures.append(f"run {run} failed or left no data")
    for name in sorted(present - set(expected)):
        failures.append(f"data file {name} belongs to no run")
    if args.runs_failed and not failed_runs:
        failures.append("a build or run failed, yet every run left its data")

    if line_figure < args.threshold:
        failures.append(f"line coverage {line_figure:.1f}% below {args.threshold:.0f}%")
    if branch_figure < args.threshold:
        failures.append(f"branch coverage {branch_figure:.1f}% below {args.threshold:.0f}%")

    with open(args.report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    hit = sum(1 for name in listed if points.get(name, 0) > 0)
    print(f"RESULT line coverage {line_figure:.1f}% ({totals['line'][0]}/{totals['line'][1]})")
    print(f"RESULT branch coverage {branch_figure:.1f}% ({totals['branch'][0]}/{totals['branch'][1]})")
    print(f"RESULT cover points hit {hit} of {len(listed)}")
    print(f"RESULT runs passed {len(runs) - len(failed_runs)} of {len(runs)}")
    print(f"report {args.report}")
    for name in known:
        if name in known_failures:
            print(f"coverage: known issue: {name}")
        else:
            print(f"coverage: listed but passed: {name}")
    for failure in failures:
        print(f"coverage: {failure}")
    if failures:
        sys.exit(1)
    sys.exit(KNOWN_ONLY if known_failures else 0)


if __name__ == "__main__":
    main()
