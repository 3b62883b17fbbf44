#!/usr/bin/env python3
# =============================================================================
# ring2pcapng.py : captured ring dump to pcapng
# =============================================================================

import argparse
import struct
import subprocess
import sys

HDR_OCTETS = 32
REC_FRAME = 0
KIND_EXPRESS = 0
KIND_START = 1
KIND_CONT = 2
LINKTYPE_ETHERNET = 1


# -----------------------------------------------------------------------------
# Ring dump
# -----------------------------------------------------------------------------
def read_records(path):
    records = []
    with open(path) as dump:
        for line in dump:
            line = line.strip()
            if not line:
                continue
            octets = b"".join(int(line[i:i + 16], 16).to_bytes(8, "little")
                              for i in range(0, len(line), 16))
            records.append(octets)
    return records


def parse(record):
    word0, ns, word2 = struct.unpack_from("<QQQ", record)
    return {
        "type": word0 >> 16 & 0xF,
        "port": word0 >> 20 & 0x3,
        "caplen": word0 >> 32 & 0x3FFF,
        "time": ns + (word0 >> 48) / 65536.0,
        "ns": ns,
        "wirelen": word2 & 0x3FFF,
        "kind": word2 >> 16 & 0x7,
        "data": record[HDR_OCTETS:],
    }


# -----------------------------------------------------------------------------
# pcapng blocks
# -----------------------------------------------------------------------------
def block(block_type, body):
    body += bytes(-len(body) % 4)
    length = len(body) + 12
    return struct.pack("<II", block_type, length) + body + struct.pack("<I", length)


def option(code, value):
    return struct.pack("<HH", code, len(value)) + value + bytes(-len(value) % 4)


def section_header():
    return block(0x0A0D0D0A, struct.pack("<IHHq", 0x1A2B3C4D, 1, 0, -1) + option(0, b""))


def interface(port):
    options = option(2, b"port%d" % port) + option(9, bytes([9])) + option(13, bytes([4]))
    return block(1, struct.pack("<HHI", LINKTYPE_ETHERNET, 0, 0) + options + option(0, b""))


def packet(port, ns, data, wirelen):
    body = struct.pack("<IIIII", port, ns >> 32, ns & 0xFFFFFFFF, len(data), wirelen) + data
    return block(6, body)


# -----------------------------------------------------------------------------
# Conversion
# -----------------------------------------------------------------------------
def convert(records):
    out = [section_header()] + [interface(port) for port in range(4)]
    frames = 0
    skipped = 0
    for record in records:
        fields = parse(record)
        if fields["type"] != REC_FRAME or fields["kind"] == KIND_CONT:
            skipped += 1
            continue
        if fields["kind"] not in (KIND_EXPRESS, KIND_START):
            skipped += 1
            continue
        data = fields["data"][:fields["caplen"]]
        out.append(packet(fields["port"], fields["ns"], data, fields["wirelen"]))
        frames += 1
    return b"".join(out), frames, skipped


def check(path, frames):
    # The PRP trailer heuristic takes some padded PTP frames for PRP, which
    # these links never carry, so it is turned off
    result = subprocess.run(["tshark", "-r", path, "--disable-protocol", "prp",
                             "-T", "fields", "-e", "frame.number",
                             "-e", "frame.protocols", "-e", "_ws.malformed"],
                            capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stderr)
        return False
    rows = [row.split("\t") for row in result.stdout.splitlines() if row]
    bad = [row for row in rows if not row[1].startswith("eth") or (len(row) > 2 and row[2])]
    print("RESULT pcapng: %d frames written, %d decoded by tshark, %d not decoded"
          % (frames, len(rows), len(bad)))
    for row in bad[:10]:
        print("not decoded:", row)
    return len(rows) == frames and not bad and frames > 0


def main():
    parser = argparse.ArgumentParser(description="Convert a ring dump into pcapng.")
    parser.add_argument("dump")
    parser.add_argument("output")
    parser.add_argument("--check", action="store_true", help="decode every frame with tshark")
    args = parser.parse_args()

    data, frames, skipped = convert(read_records(args.dump))
    with open(args.output, "wb") as out:
        out.write(data)
    print("%s: %d frames, %d other records" % (args.output, frames, skipped))
    if args.check and not check(args.output, frames):
        print("FAIL: tshark did not decode every frame")
        sys.exit(1)


if __name__ == "__main__":
    main()
