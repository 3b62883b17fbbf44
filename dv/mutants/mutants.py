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
      copy equal to the original, with eqy and no constraint on the inputs,
      or for a row that names a reset with a SymbiYosys miter that starts
      both copies in one state, asserts the reset in the first cycle and
      leaves every input free after it. Such a row may add an assumption
      module (assume: in its files), which restricts the inputs and may limit
      the comparison of an output to the cycles it names. A row whose depth
      is "induct" is proved net by net with Yosys's equivalence passes
      instead, and one whose depth is "induct-slang" likewise, read with the
      slang frontend. Every row has a time limit, and a row that reaches it
      is not proved.
"""

import argparse
import csv
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import ThreadPoolExecutor

class JobSlots:
    """Slots of the job server of the make that started this script.

    Every run holds one slot. The first comes with the script itself, and
    each further one is a token read from make's job server. Without a job
    server (the script started alone) the pool's worker count is the limit.
    """

    def __init__(self):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.server = os.open(match.group(1), os.O_RDWR) if match else None
        self.own_free = True
        self.lock = threading.Lock()

    def take(self):
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.server is None:
            return None
        return os.read(self.server, 1)

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.server, token)

    def run(self, function, *args):
        token = self.take()
        try:
            return function(*args)
        finally:
            self.give(token)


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
    # The whole design must still elaborate. slang takes seconds where a
    # Verilator lint of the design takes two minutes of one core. A constant
    # index beyond an array is only a warning, as in Verilator and the
    # simulator, because a loop bound mutant makes one.
    build = subprocess.run(
        ["slang", "--top", "isl_tsn_analyzer", "-Irtl/include", "-f", "rtl/isl_tsn_analyzer.f",
         "-f", "dv/models/models.f", "--error-limit", "20", "-Wno-error=index-oob", "-Wno-error=range-oob"],
        cwd=folder,
        capture_output=True,
        text=True,
    )
    if build.returncode != 0:
        return row, "build-error", build.stdout + build.stderr

    # The test column is a make target, optionally followed by make variables
    # that shorten it (a seed list or a plusarg).
    result = subprocess.run(
        ["make", "-C", folder] + row["test"].split() + ["BUILD=build"],
        capture_output=True,
        text=True,
    )
    log = result.stdout + result.stderr
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(log)
    return row, ("survived" if result.returncode == 0 else "killed"), log


EQUIV_TABLE = os.path.join(ROOT, "dv", "mutants", "equiv.csv")

# Seconds allowed to a row of equiv.csv that eqy or a run from reset proves.
# Row 34, the one such row, takes under a minute alone.
EQUIV_LIMIT = 600


def run_limited(command, folder, limit):
    """Run a command in its own process group and stop the group at the limit.

    Returns the exit code, or None when the limit was reached, and the output.
    """
    process = subprocess.Popen(
        command,
        cwd=folder,
        stdout=subprocess.PIPE,
        stderr=subprocess.STDOUT,
        text=True,
        start_new_session=True,
    )
    try:
        output, _ = process.communicate(timeout=limit)
        return process.returncode, output
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output + "\nstopped at the limit of %d s\n" % limit


def equiv_limit(spec):
    value = (spec.get("limit") or "").strip()
    return int(value) if value else EQUIV_LIMIT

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
    models += [path[len("box:"):] for path in spec["files"].split() if path.startswith("box:")]
    assumptions = [path[len("assume:"):] for path in spec["files"].split() if path.startswith("assume:")]
    files = [path for path in spec["files"].split() if not path.startswith(("dv/models/", "box:", "assume:"))]
    for side in ("gold", "gate"):
        for path in files:
            os.makedirs(os.path.dirname(os.path.join(folder, side, path)), exist_ok=True)
            shutil.copy(os.path.join(ROOT, path), os.path.join(folder, side, path))
    if row["file"] not in files or not apply_row(row, os.path.join(folder, "gate")):
        return row, "line-gone"
    if spec["reset"] != "-":
        return reset_row(row, spec, folder, files, models, assumptions)
    if assumptions:
        # Assumptions are only read into a miter from reset
        return row, "not-proved"
    if spec["depth"] in ("induct", "induct-slang"):
        return induct_row(row, spec, folder, files, models)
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
                models="".join("read_verilog -lib -I%s %s\n" % (os.path.join(ROOT, "rtl", "include"), os.path.join(ROOT, path)) for path in models),
                top=spec["top"],
                depth=spec["depth"],
                match=match,
            )
        )
    returncode, log = run_limited(
        ["eqy", "-f", "-j", "2", "-d", os.path.join(folder, "work"), config], folder, equiv_limit(spec)
    )
    with open(os.path.join(folder, "eqy.log"), "w") as handle:
        handle.write(log)
    if returncode is None:
        return row, "timed-out"
    proved = returncode == 0 and "Successfully proved designs equivalent" in log
    return row, ("proved" if proved else "not-proved")


INDUCT_SIDE = """{models}{read}
prep -top {top}
flatten
{evert}{hide}memory_map
setundef -zero
opt -fast
rename {top} {side}
design -stash {side}
"""

INDUCT_TAIL = """design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
"""

# An induction run that goes past this many seconds counts as not proved.
INDUCT_LIMIT = 900


def induct_row(row, spec, folder, files, models):
    """Prove the copies equal net by net, matched by name, with induction over the registers.

    Black boxes are turned into ports before the match, so that their inputs
    are compared as outputs and their outputs are shared inputs of both copies.
    Unmatched nets (wildcards allowed) are given private names, so they are
    proved inside the logic around them. Undefined values are taken as zero.

    Yosys's own frontend lowers a write to a constant index beyond a vector
    into a write to an undefined constant, and the process then reads that
    value back wherever an undefined bit of the same block is read, which
    the simulator never does (it drops the write and reads an unknown). The
    slang frontend drops the write as the simulator does, so a row whose
    fault writes or reads beyond a vector is read with it (depth
    "induct-slang").
    """
    include = os.path.join(ROOT, "rtl", "include")
    boxes = []
    for path in models:
        with open(os.path.join(ROOT, path)) as handle:
            boxes += re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M)
    evert = "".join("expose -evert %s/t:%s\n" % (spec["top"], name) for name in boxes)
    unmatched = [name for name in spec["unmatched"].split() if name != "-"]
    hide = "".join("rename -hide %s/w:%s\n" % (spec["top"], name) for name in unmatched)
    slang = spec["depth"] == "induct-slang"
    script = ""
    for side in ("gold", "gate"):
        paths = " ".join(os.path.join(folder, side, path) for path in files)
        if slang:
            read = "read_slang -I%s %s --top %s" % (include, paths, spec["top"])
        else:
            read = "read_verilog -sv -I%s %s" % (include, paths)
        script += INDUCT_SIDE.format(
            models="".join("read_verilog -lib -I%s %s\n" % (include, os.path.join(ROOT, path)) for path in models),
            read=read,
            top=spec["top"],
            side=side,
            evert=evert,
            hide=hide,
        )
    with open(os.path.join(folder, "induct.ys"), "w") as handle:
        handle.write(script + INDUCT_TAIL)
    try:
        result = subprocess.run(
            ["yosys"] + (["-m", "slang"] if slang else []) + ["-q", "-l", "induct.log", "induct.ys"],
            cwd=folder,
            capture_output=True,
            text=True,
            timeout=INDUCT_LIMIT,
        )
    except subprocess.TimeoutExpired:
        return row, "not-proved"
    with open(os.path.join(folder, "induct.log")) as handle:
        proved = result.returncode == 0 and "Equivalence successfully proven!" in handle.read()
    return row, ("proved" if proved else "not-proved")


RESET_SBY = """[options]
mode {mode}

[engines]
abc {engine}

[script]
read_rtlil reset_miter.il
hierarchy -top reset_miter
techmap
opt -fast
setundef -zero

[files]
reset_miter.il
"""


def tie_initial_state(path):
    """Start the gate copy in the gold copy's initial state.

    Every flop of the gate copy is read through a multiplexer that shows the
    gold copy's flop of the same name in the first cycle, so both copies begin
    from one arbitrary state, as the two versions of one chip would. Returns
    the number of flops tied, or None where the netlist holds a memory or a
    flop that has no partner.
    """
    with open(path) as handle:
        lines = handle.read().split("\n")
    if any(re.match(r"\s*cell \$mem", line) for line in lines):
        return None
    widths = {}
    for line in lines:
        match = re.match(r"\s*wire\s+(.*?)\s*([\\$]\S+)$", line)
        if match:
            words = match.group(1).split()
            widths[match.group(2)] = int(words[words.index("width") + 1]) if "width" in words else 1
    tied = []
    in_flop = False
    for index, line in enumerate(lines):
        if re.match(r"\s*cell \$(dff|ff|dffe|sdff|sdffe|sdffce|adff|adffe|aldff|dffsr) ", line):
            in_flop = True
        elif in_flop and re.match(r"\s*end$", line):
            in_flop = False
        elif in_flop:
            match = re.match(r"(\s*connect \\Q )(\S+)$", line)
            if match and not match.group(2).startswith("\\gate."):
                continue
            if match:
                name = match.group(2)[len("\\gate."):]
                if widths.get("\\gold." + name) != widths.get("\\gate." + name):
                    return None
                lines[index] = "%s\\gate.%s$state" % (match.group(1), name)
                tied.append(name)
            elif re.match(r"\s*connect \\Q ", line):
                return None
    declared = []
    added = []
    for number, name in enumerate(tied):
        width = widths["\\gate." + name]
        declared.append("  wire width %d \\gate.%s$state" % (width, name))
        added += [
            "  cell $mux $tie$%d" % number,
            "    parameter \\WIDTH %d" % width,
            "    connect \\A \\gate.%s$state" % name,
            "    connect \\B \\gold.%s" % name,
            "    connect \\S \\first",
            "    connect \\Y \\gate.%s" % name,
            "  end",
        ]
    boxes = tie_black_boxes(lines, widths, declared, added)
    if boxes is None:
        return None
    top = lines.index("module \\reset_miter")
    last = lines.index("end", top)
    lines[last:last] = added
    lines[top + 1 : top + 1] = declared
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return len(tied)


def tie_black_boxes(lines, widths, declared, added):
    """Give the gate copy's black boxes the gold copy's outputs.

    The outputs are equal only while the inputs are, so every input of each
    pair of black boxes is asserted equal. The gold box's outputs are left
    undriven, which the proof takes as free at every step. Returns the number of boxes tied,
    or None where a box has no partner or a pin that is not a whole wire.
    """
    directions = {}
    module = None
    for line in lines:
        match = re.match(r"module (\S+)$", line)
        if match:
            module = match.group(1)
            directions[module] = {}
        match = re.match(r"\s*wire\s+(.*?)\s*(\\\S+)$", line)
        if module and match:
            words = match.group(1).split()
            for word in ("input", "output", "inout"):
                if word in words:
                    directions[module][match.group(2)] = word
    cells = {}
    current = None
    for line in lines:
        match = re.match(r"\s*cell (\\\S+) (\\\S+)$", line)
        if match:
            current = match.group(2)
            cells[current] = {"type": match.group(1), "pins": {}}
        elif current and re.match(r"\s*end$", line):
            current = None
        elif current:
            match = re.match(r"\s*connect (\\\S+) (\S+)$", line)
            if match:
                cells[current]["pins"][match.group(1)] = match.group(2)
            elif re.match(r"\s*connect ", line):
                return None
    count = 0
    remove = set()
    for name, cell in cells.items():
        if not name.startswith("\\gate."):
            continue
        partner = cells.get("\\gold." + name[len("\\gate."):])
        ports = directions.get(cell["type"])
        if partner is None or ports is None:
            return None
        for pin, signal in cell["pins"].items():
            other = partner["pins"].get(pin)
            if other is None or (signal not in widths and pin != "\\clk"):
                return None
            if other == signal:
                continue
            width = widths[signal]
            if ports.get(pin) == "output":
                loose = "%s$%s" % (name, pin[1:])
                declared.append("  wire width %d %s" % (width, loose))
                for index, line in enumerate(lines):
                    if line.strip() == "cell %s %s" % (cell["type"], name):
                        break
                while lines[index].strip() != "connect %s %s" % (pin, signal):
                    index += 1
                lines[index] = lines[index].replace(signal, loose)
                added.append("  connect %s %s" % (signal, other))
            else:
                same = "$box_eq$%d" % len(added)
                declared.append("  wire %s" % same)
                added += [
                    "  cell $eq %s$cell" % same,
                    "    parameter \\A_SIGNED 0",
                    "    parameter \\B_SIGNED 0",
                    "    parameter \\A_WIDTH %d" % width,
                    "    parameter \\B_WIDTH %d" % width,
                    "    parameter \\Y_WIDTH 1",
                    "    connect \\A %s" % signal,
                    "    connect \\B %s" % other,
                    "    connect \\Y %s" % same,
                    "  end",
                    "  cell $assert %s$check" % same,
                    "    connect \\A %s" % same,
                    "    connect \\EN 1'1",
                    "  end",
                ]
        count += 1
        remove.update((name, "\\gold." + name[len("\\gate."):]))

    # The proof takes the boxes' outputs as free inputs, so the cells go.
    kept = []
    skipping = False
    for line in lines:
        match = re.match(r"\s*cell \S+ (\S+)$", line)
        if match and match.group(1) in remove:
            skipping = True
        elif skipping and re.match(r"\s*end$", line):
            skipping = False
            continue
        if not skipping:
            kept.append(line)
    lines[:] = kept
    return count


def module_ports(top, paths, include, models, folder):
    """Return the top module's ports as (name, direction, width), in order."""
    script = "".join("read_verilog -lib -I%s %s; " % (include, path) for path in models)
    script += "read_verilog -sv -I%s %s; prep -top %s; write_json ports.json" % (include, " ".join(paths), top)
    subprocess.run(["yosys", "-q", "-p", script], cwd=folder, check=True, capture_output=True)
    with open(os.path.join(folder, "ports.json")) as handle:
        ports = json.load(handle)["modules"][top]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def rename_modules(paths, suffix):
    """Give every module defined in paths, and every use of it there, a suffix."""
    texts = {path: open(path).read() for path in paths}
    names = set()
    for text in texts.values():
        names.update(re.findall(r"^\s*module\s+(\w+)", text, re.M))
    for path, text in texts.items():
        for name in names:
            text = re.sub(r"\b%s\b(?!\.)" % name, name + suffix, text)
        with open(path, "w") as handle:
            handle.write(text)


def reset_harness(top, ports, reset, assumption=None):
    """Miter of the two copies: reset in the first cycle, every input free after.

    An assumption module, given as (name, ports), is placed in the miter. Its
    inputs are taken by name from first, the miter's inputs and the copies'
    outputs (gold_<output>, gate_<output>). An output compare_<output> limits
    the comparison of that output to the cycles in which it is high.
    """
    name, level = reset.split("=")
    inputs = [port for port, direction, _ in ports if direction == "input"]
    outputs = [port for port, direction, _ in ports if direction == "output"]
    compared = set()
    if assumption:
        for port, direction, _ in assumption[1]:
            if direction == "output":
                if not port.startswith("compare_") or port[len("compare_"):] not in outputs:
                    raise ValueError("assumption output %s names no output of %s" % (port, top))
                compared.add(port[len("compare_"):])
            elif port != "first" and port not in inputs and not (
                port.startswith(("gold_", "gate_")) and port[5:] in outputs
            ):
                raise ValueError("assumption input %s names no signal of the miter" % port)
    lines = ["module reset_miter (", "    input wire clk"]
    for port, direction, width in ports:
        if direction == "input" and port != "clk":
            lines[-1] += ","
            lines.append("    input wire [%d:0] %s" % (width - 1, port))
    lines += [");", "", "  reg first = 1'b1;", "", "  always @(posedge clk) first <= 1'b0;", ""]
    lines.append("  always @* if (first) assume (%s == 1'b%s);" % (name, level))
    lines.append("")
    for port, direction, width in ports:
        if direction == "output":
            lines.append("  wire [%d:0] gold_%s, gate_%s;" % (width - 1, port, port))
    for instance, module in (("gold", top), ("gate", top + "_gate")):
        connections = []
        for port, direction, _ in ports:
            signal = "%s_%s" % (instance, port) if direction == "output" else port
            connections.append("      .%s(%s)" % (port, signal))
        lines += ["", "  %s %s (" % (module, instance), ",\n".join(connections), "  );"]
    if assumption:
        connections = ["      .%s(%s)" % (port, port) for port, _, _ in assumption[1]]
        lines += [""] + ["  wire compare_%s;" % port for port in sorted(compared)]
        lines += ["", "  %s assumptions (" % assumption[0], ",\n".join(connections), "  );"]
    lines += ["", "  // Outputs after the reset cycle"]
    for port in outputs:
        enable = " && compare_%s" % port if port in compared else ""
        lines.append("  always @* if (!first%s) assert (gold_%s == gate_%s);" % (enable, port, port))
    lines += ["", "endmodule", ""]
    return "\n".join(lines)


def reset_row(row, spec, folder, files, models, assumptions=()):
    """Prove the two copies equal from a common reset, every input free after it."""
    include = os.path.join(ROOT, "rtl", "include")
    gold = [os.path.join(folder, "gold", path) for path in files]
    gate = [os.path.join(folder, "gate", path) for path in files]
    model_paths = [os.path.join(ROOT, path) for path in models]
    assumption_paths = [os.path.join(ROOT, path) for path in assumptions]
    rename_modules(gate, "_gate")
    ports = module_ports(spec["top"], gold, include, model_paths, folder)
    assumption = None
    if assumption_paths:
        # One assumption module a row, the only module of its file
        with open(assumption_paths[0]) as handle:
            names = re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M)
        if len(assumption_paths) != 1 or len(names) != 1:
            return row, "not-proved"
        assumption = (names[0], module_ports(names[0], assumption_paths, include, [], folder))
    try:
        harness = reset_harness(spec["top"], ports, spec["reset"], assumption)
    except ValueError as error:
        print("mutant %s: %s" % (row["id"], error))
        return row, "not-proved"
    with open(os.path.join(folder, "reset_miter.sv"), "w") as handle:
        handle.write(harness)
    script = "".join("read_verilog -lib -I%s %s; " % (include, path) for path in model_paths)
    script += "read_verilog -sv -formal -I%s %s %s %s reset_miter.sv; " % (
        include,
        " ".join(gold),
        " ".join(gate),
        " ".join(assumption_paths),
    )
    script += "prep -top reset_miter; flatten; memory_map; setundef -zero; opt_clean; write_rtlil reset_miter.il"
    result = subprocess.run(["yosys", "-q", "-p", script], cwd=folder, capture_output=True, text=True)
    if result.returncode != 0 or not tie_initial_state(os.path.join(folder, "reset_miter.il")):
        return row, "not-proved"
    config = os.path.join(folder, "m%s.sby" % row["id"])
    # depth "pdr" asks for an unbounded proof, a number for a bounded one.
    # "scorr" first merges the registers that induction proves equal in the
    # two copies, which leaves PDR only the logic that the fault reaches.
    if spec["depth"] == "pdr":
        settings = {"mode": "prove", "engine": "pdr"}
    elif spec["depth"] == "scorr":
        settings = {"mode": "prove", "engine": "scorr; pdr"}
    else:
        settings = {"mode": "bmc\ndepth %d" % int(spec["depth"]), "engine": "bmc3"}
    with open(config, "w") as handle:
        handle.write(RESET_SBY.format(**settings))
    returncode, log = run_limited(["sby", "-f", "-d", os.path.join(folder, "work"), config], folder, equiv_limit(spec))
    with open(os.path.join(folder, "sby.log"), "w") as handle:
        handle.write(log)
    if returncode is None:
        return row, "timed-out"
    try:
        with open(os.path.join(folder, "work", "status")) as handle:
            status = handle.read().split()
    except OSError:
        status = []
    proved = returncode == 0 and status[:1] == ["PASS"]
    return row, ("proved" if proved else "not-proved")


def timed(function, *args):
    start = time.monotonic()
    result = function(*args)
    return result, time.monotonic() - start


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
        slots = JobSlots()
        results = list(pool.map(lambda spec: slots.run(timed, equiv_row, rows[spec["id"]], spec, work_root), specs))
    proved = 0
    for (row, verdict), seconds in results:
        print("mutant %3s %-12s %s:%s %s (%d s)" % (row["id"], verdict, row["file"], row["line"], row["operator"], seconds))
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
        slots = JobSlots()
        results = list(pool.map(lambda row: slots.run(timed, run_row, row, work_root), selected))
    killed = survived = other = 0
    for (row, verdict, _), seconds in results:
        print(
            "mutant %3s %-10s %-12s %s:%s %s (%d s)"
            % (row["id"], row["class"], verdict, row["file"], row["line"], row["test"], seconds)
        )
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
