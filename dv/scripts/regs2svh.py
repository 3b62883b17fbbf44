#!/usr/bin/env python3
# =============================================================================
# regs2svh.py : register header to SystemVerilog macros
# =============================================================================

import os
import re
import sys

DEFINE = re.compile(r"^#define\s+(ISL_\w+)(\([\w, ]*\))?\s+(.+?)\s*(/\*.*)?$")
HEX = re.compile(r"\b0x([0-9A-Fa-f]+)(?:u|ul|ull|U|UL|ULL)?\b")
DEC = re.compile(r"\b([0-9]+)(?:u|ul|ull|U|UL|ULL)\b")
REFERENCE = re.compile(r"\b(ISL_\w+)")
CAST = re.compile(r"\((?:uint32_t|uint64_t|unsigned)\)")


def convert(value):
    value = CAST.sub("", value)
    value = REFERENCE.sub(lambda m: "`SW_" + m.group(1), value)
    value = HEX.sub(lambda m: "64'h" + m.group(1), value)
    return DEC.sub(lambda m: m.group(1), value)


def main():
    source, target = sys.argv[1], sys.argv[2]
    lines = ["// Generated from %s by dv/scripts/regs2svh.py, do not edit" % source,
             "`ifndef SW_ISL_TSN_REGS_SVH", "`define SW_ISL_TSN_REGS_SVH"]
    with open(source) as header:
        for line in header:
            match = DEFINE.match(line.strip())
            if not match or match.group(1).endswith("_H"):
                continue
            name, arguments, value = match.group(1), match.group(2) or "", match.group(3)
            lines.append("`define SW_%s%s %s" % (name, arguments.replace(" ", ""),
                                                  convert(value)))
    lines.append("`endif")
    # Parallel make calls may build the same file, so it appears whole or not at all
    partial = "%s.%d" % (target, os.getpid())
    with open(partial, "w") as out:
        out.write("\n".join(lines) + "\n")
    os.replace(partial, target)


if __name__ == "__main__":
    main()
