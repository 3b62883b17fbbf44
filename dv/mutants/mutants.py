#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL mutants
# =============================================================================
"""Draw one-line faults into the mutant table, or run them.

draw: picks lines with shuf (half in control logic, half in data logic) from
      the RTL files that no row uses yet, optionally only from files that
      match --files, applies the first operator of the
      fixed list that fits each line, and appends the rows. Rows are never
      rewritten.
run:  applies each selected row to a copy of the tree and runs the row's
      test there. A row is killed when the test fails; a row whose copy does
      not build is reported as a build error, which is no kill.
equiv: applies each row of equiv.csv to a copy of its module and proves the
      copy equal to the original with eqy, with no constraint on the inputs.
"""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test", "ci"]

# Fixed operator list, tried in this order on the expression part of a line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>=-])>(?![>=])", ">="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("band-to-bor", r"(?<![&])&(?![&])", "|"),
    ("bor-to-band", r"(?<![|])\|(?![|])", "&"),
    ("xor-to-xnor", r"\^(?!~)", "~^"),
]

CONTROL_WORDS = re.compile(
    r"\b\w*(state|valid|ready|busy|full|empty|pending|open|last|ack|req|"
    r"enable|_en|flag|count|ptr|grant|sel|done|stop|start|error|drop)\w*\b"
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|wire\b|reg\b|integer\b|genvar\b|begin\b|end\b|else\s*$|"
    r"case\b|endcase|default\s*:\s*;|\.|\)|\(|assert|cover|assume|property)"
)


def rtl_files():
    files = []
    for sub in ("rtl", os.path.join("rtl", "lib")):
        folder = os.path.join(ROOT, sub)
        for name in sorted(os.listdir(folder)):
            if name.endswith(".v") and name != "isl_tsn_analyzer.v":
                files.append(os.path.join(sub, name))
    return files


def unit_test_for(path):
    """The most specific unit test whose file list names the file."""
    best = None
    unit_root = os.path.join(ROOT, "dv", "unit")
    for unit in sorted(os.listdir(unit_root)):
        flist = os.path.join(unit_root, unit, "files.f")
        if not os.path.isfile(flist):
            continue
        with open(flist) as handle:
            entries = [line.strip() for line in handle if line.strip()]
        rtl_entries = [entry for entry in entries if entry.startswith("rtl/")]
        if path in rtl_entries and (best is None or len(rtl_entries) < best[1]):
            best = (unit, len(rtl_entries))
    if best:
        return "test-unit-" + best[0]
    # Logic that only the whole design exercises falls to the integration test.
    return "test-integ-smoke"


def expression_span(text):
    """Start of the part of a line that a mutant may touch."""
    code = text.split("//")[0]
    for marker in ("<=", "=", "if (", "? "):
        index = code.find(marker)
        if index >= 0:
            return index + len(marker), len(code)
    return None


def mutate(text):
    span = expression_span(text)
    if span is None:
        return None
    start, stop = span
    body = text[start:stop]
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, body):
            # Arithmetic inside a select only moves a bit range, so it is passed over.
            depth = body[: match.start()].count("[") - body[: match.start()].count("]")
            if depth > 0 and name in ("plus-to-minus", "minus-to-plus"):
                continue
            new_body = body[: match.start()] + replacement + body[match.end():]
            return name, text[:start] + new_body + text[stop:]
    return None


def candidates(files):
    control, data = [], []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                text = text.rstrip("\n")
                if not text.strip() or SKIP_LINE.match(text):
                    continue
                if mutate(text) is None:
                    continue
                key = "%s:%d" % (path, number)
                (control if CONTROL_WORDS.search(text) else data).append(key)
    return control, data


def shuf(items, count, seed):
    if not items:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write(("%d\n" % seed) * 4096)
        source_name = source.name
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), "--random-source=" + source_name],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        os.unlink(source_name)
    return [line for line in result.stdout.splitlines() if line]


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to copies of the RTL only.\n")
        handle.write("# ci: yes runs in make mutants, equiv is proved equivalent by make mutants-equiv,\n")
        handle.write("# waived is listed with its reason in waivers.txt.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_rows():
    if not os.path.isfile(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines))


def command_draw(args):
    rows = read_rows()
    used = {(row["file"], int(row["line"])) for row in rows}
    files = [path for path in rtl_files() if re.search(args.files, path)]
    control, data = candidates(files)
    control = [key for key in control if (key.split(":")[0], int(key.split(":")[1])) not in used]
    data = [key for key in data if (key.split(":")[0], int(key.split(":")[1])) not in used]
    if args.kind == "control":
        half = args.count
    elif args.kind == "data":
        half = 0
    else:
        half = args.count // 2
    picked = [(key, "control") for key in shuf(control, half, args.seed)]
    picked += [(key, "data") for key in shuf(data, args.count - half, args.seed + 1)]
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for key, kind in picked:
        path, number = key.rsplit(":", 1)
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        operator, new_text = mutate(text)
        rows.append(
            {
                "id": str(next_id),
                "file": path,
                "line": number,
                "class": kind,
                "operator": operator,
                "old": text.strip(),
                "new": new_text.strip(),
                "test": unit_test_for(path),
                "ci": "no",
            }
        )
        next_id += 1
    write_table(rows)
    print("drew %d rows, table holds %d" % (len(picked), len(rows)))


def copy_tree(destination):
    ignore = shutil.ignore_patterns("build", ".git", "__pycache__")
    for name in ("rtl", "dv", "tools", "sw"):
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(destination, name), ignore=ignore)
    shutil.copy(os.path.join(ROOT, "Makefile"), destination)


def apply_row(row, folder):
    """Apply the row's fault to the copy of its file under folder."""
    target = os.path.join(folder, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    wanted = " ".join(row["old"].split())
    if index >= len(lines) or " ".join(lines[index].split()) != wanted:
        # The line may have moved or been realigned since the draw. A match that
        # differs only in spacing stands in, the one nearest to the drawn line
        # number where the text occurs more than once.
        matches = [number for number, text in enumerate(lines) if " ".join(text.split()) == wanted]
        if not matches:
            return False
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_row(row, work_root):
    folder = os.path.join(work_root, "m%s" % row["id"])
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    copy_tree(folder)
    if not apply_row(row, folder):
        return row, "line-gone", ""
    build = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Irtl/include", "-f", "rtl/isl_tsn_analyzer.f",
         "-f", "dv/models/models.f", "--top-module", "isl_tsn_analyzer"],
        cwd=folder,
        capture_output=True,
        text=True,
    )
    if build.returncode != 0:
        return row, "build-error", build.stdout + build.stderr
    result = subprocess.run(
        ["make", "-C", folder, row["test"], "BUILD=build"],
        capture_output=True,
        text=True,
    )
    log = result.stdout + result.stderr
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(log)
    return row, ("survived" if result.returncode == 0 else "killed"), log


EQUIV_TABLE = os.path.join(ROOT, "dv", "mutants", "equiv.csv")

EQUIV_CONFIG = """[gold]
{models}read_verilog -sv -I{include} {gold}
prep -top {top}
flatten

[gate]
{models}read_verilog -sv -I{include} {gate}
prep -top {top}
flatten

{match}[strategy sby]
use sby
depth {depth}
engine abc pdr
"""


def read_equiv():
    with open(EQUIV_TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines))


def equiv_row(row, spec, work_root):
    """Prove the mutated module equal to the original with no constraint."""
    folder = os.path.join(work_root, "m%s" % row["id"])
    if os.path.isdir(folder):
        shutil.rmtree(folder)
    # Macro models are read as black boxes, so both sides meet them at their pins.
    models = [path for path in spec["files"].split() if path.startswith("dv/models/")]
    files = [path for path in spec["files"].split() if path not in models]
    for side in ("gold", "gate"):
        for path in files:
            os.makedirs(os.path.dirname(os.path.join(folder, side, path)), exist_ok=True)
            shutil.copy(os.path.join(ROOT, path), os.path.join(folder, side, path))
    if row["file"] not in files or not apply_row(row, os.path.join(folder, "gate")):
        return row, "line-gone"
    config = os.path.join(folder, "m%s.eqy" % row["id"])
    # Nets left unmatched are proved inside the logic around them, which
    # carries the relation between them that the fault depends on. With
    # "registers", only registers are matched, which keeps a large module to
    # a few partitions.
    match = ""
    if spec["unmatched"] == "registers":
        match = "[match *]\nnodefault\ngold-match *_reg\n\n"
    elif spec["unmatched"] != "-":
        match = "[match *]\n" + "".join("gold-nomatch %s\n" % name for name in spec["unmatched"].split()) + "\n"
    with open(config, "w") as handle:
        handle.write(
            EQUIV_CONFIG.format(
                include=os.path.join(ROOT, "rtl", "include"),
                gold=" ".join(os.path.join(folder, "gold", path) for path in files),
                gate=" ".join(os.path.join(folder, "gate", path) for path in files),
                models="".join("read_verilog -lib %s\n" % os.path.join(ROOT, path) for path in models),
                top=spec["top"],
                depth=spec["depth"],
                match=match,
            )
        )
    result = subprocess.run(
        ["eqy", "-f", "-j", "2", "-d", os.path.join(folder, "work"), config],
        cwd=folder,
        capture_output=True,
        text=True,
    )
    log = result.stdout + result.stderr
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(log)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in log
    return row, ("proved" if proved else "not-proved")


def command_equiv(args):
    rows = {row["id"]: row for row in read_rows()}
    specs = read_equiv()
    if args.ids:
        wanted = set(args.ids.split(","))
        specs = [spec for spec in specs if spec["id"] in wanted]
    missing = [spec["id"] for spec in specs if spec["id"] not in rows]
    if missing:
        print("equivalence rows not in the table: %s" % ",".join(missing))
        return 1
    work_root = os.path.join(ROOT, "build", "mutants", "equiv")
    os.makedirs(work_root, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda spec: equiv_row(rows[spec["id"]], spec, work_root), specs))
    proved = 0
    for row, verdict in results:
        print("mutant %3s %-12s %s:%s %s" % (row["id"], verdict, row["file"], row["line"], row["operator"]))
        proved += verdict == "proved"
    print("equivalence: %d proved, %d not proved" % (proved, len(results) - proved))
    return 0 if proved == len(results) and results else 1


def command_run(args):
    rows = read_rows()
    selected = [row for row in rows if args.all or row["ci"] == "yes"]
    if args.ids:
        wanted = set(args.ids.split(","))
        selected = [row for row in rows if row["id"] in wanted]
    work_root = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work_root, exist_ok=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, work_root), selected))
    killed = survived = other = 0
    for row, verdict, _ in results:
        print("mutant %3s %-10s %-12s %s:%s %s" % (row["id"], row["class"], verdict, row["file"], row["line"], row["test"]))
        if verdict == "killed":
            killed += 1
        elif verdict == "survived":
            survived += 1
        else:
            other += 1
    print("mutants: %d killed, %d survived, %d not run (build error or line gone)" % (killed, survived, other))
    return 0 if survived == 0 and other == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw")
    draw.add_argument("--count", type=int, default=30)
    draw.add_argument("--seed", type=int, default=20261220)
    draw.add_argument("--kind", choices=["both", "control", "data"], default="both")
    draw.add_argument("--files", default="", help="regular expression that the drawn files match")
    run = sub.add_parser("run")
    run.add_argument("--all", action="store_true")
    run.add_argument("--ids", default="")
    run.add_argument("--jobs", type=int, default=4)
    equiv = sub.add_parser("equiv")
    equiv.add_argument("--ids", default="")
    equiv.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.command == "equiv":
        return command_equiv(args)
    if args.command == "draw":
        command_draw(args)
        return 0
    return command_run(args)


if __name__ == "__main__":
    sys.exit(main())
