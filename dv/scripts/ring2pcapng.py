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

# Records that hold no Ethernet frame start go to a fifth interface of this
# link type, with their header decoded in the packet comment
LINKTYPE_USER0 = 147
RECORD_INTERFACE = 4

TYPE_NAMES = {0: "frame", 1: "line", 2: "drop", 3: "step", 4: "trigger", 5: "stopped",
              15: "pad"}
KIND_NAMES = ["express", "start", "continuation", "verify", "respond", "bad-smd", "kind6",
              "kind7"]
CHECK_NAMES = ["bad", "fcs", "mcrc", "none"]
LINE_NAMES = ["error-run", "local-fault", "remote-fault", "ordered-set"]
SOURCE_NAMES = {0: "recbuf", 1: "staging", 2: "dma-error", 3: "stopped"}
L3_NAMES = ["none", "ipv4", "ipv6", "l3-3"]

# Time left code of a frame record: the top code saturates
LEFT_UNIT_NS = 8
LEFT_TOP = (15, 3)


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


def bits(word, hi, lo):
    return word >> lo & ((1 << (hi - lo + 1)) - 1)


def parse(record):
    word0, ns, word2, word3 = struct.unpack_from("<QQQQ", record)
    return {
        "type": bits(word0, 19, 16),
        "port": bits(word0, 21, 20),
        "epoch": bits(word0, 25, 22),
        "late": bits(word0, 26, 26),
        "unlocked": bits(word0, 27, 27),
        "source": bits(word0, 31, 28),
        "caplen": bits(word0, 45, 32),
        "left_exp": bits(word0, 31, 28),
        "left_man": bits(word0, 47, 46),
        "frac": bits(word0, 63, 48),
        "ns": ns,
        "word2": word2,
        "word3": word3,
        "wirelen": bits(word2, 13, 0),
        "kind": bits(word2, 18, 16),
        "data": record[HDR_OCTETS:],
        "record": record,
    }


def left_ns(exponent, mantissa):
    """Time left in the window of a frame record, ns, rounded down"""
    if exponent == 0:
        return mantissa * LEFT_UNIT_NS
    return (4 + mantissa) << (exponent + 2)


def flag_list(word, names):
    return [name for bit, name in names if bits(word, bit, bit)]


def describe(fields):
    """Every header field of a record as one line of text"""
    word2 = fields["word2"]
    word3 = fields["word3"]
    kind = fields["type"]
    text = ["record=%s" % TYPE_NAMES.get(kind, "type%d" % kind), "port=%d" % fields["port"],
            "time=%d.%05d" % (fields["ns"], fields["frac"] * 100000 // 65536),
            "epoch=%d" % fields["epoch"]]
    text += flag_list(fields["late"] << 1 | fields["unlocked"] << 2,
                      [(1, "late"), (2, "unlocked")])
    if kind == REC_FRAME:
        text += ["seq=%d" % bits(word2, 63, 32), "kind=%s" % KIND_NAMES[fields["kind"]],
                 "check=%s" % CHECK_NAMES[bits(word2, 15, 14)], "wirelen=%d" % fields["wirelen"],
                 "caplen=%d" % fields["caplen"]]
        if fields["kind"] in (1, 2):
            text.append("frame=%d" % bits(word2, 20, 19))
        if fields["kind"] == 2:
            text.append("frag=%d" % bits(word2, 22, 21))
        text += flag_list(word2, [(23, "code-error"), (24, "giant"), (25, "runt"),
                                  (26, "frag-break"), (27, "bad-preamble"), (28, "truncated"),
                                  (29, "pt-seq"), (30, "pt-short"), (31, "frame-end")])
        text += ["tc=%d" % bits(word3, 31, 29), "vlans=%d" % bits(word3, 50, 49),
                 "l3=%s" % L3_NAMES[bits(word3, 52, 51)], "cmp=0x%04x" % bits(word3, 15, 0)]
        if bits(word3, 28, 28):
            text.append("handle=%d" % bits(word3, 27, 16))
        if bits(word3, 48, 48):
            text.append("rtag-seq=%d" % bits(word3, 47, 32))
        if bits(word3, 54, 54):
            text += ["ptp-type=%d" % bits(word3, 58, 55)]
            if not bits(word3, 48, 48):
                text.append("ptp-seq=%d" % bits(word3, 47, 32))
        text += flag_list(word3, [(53, "udp"), (59, "gate-open-first"), (60, "gate-open-last"),
                                  (61, "gate-closed"), (62, "guard-band"), (63, "pt-gate")])
        if not bits(word2, 28, 28):
            code = (fields["left_exp"], fields["left_man"])
            text.append("gate-left-ns=%s%d" % (">=" if code == LEFT_TOP else "",
                                                left_ns(*code)))
    elif kind == 1:
        text += ["line=%s" % LINE_NAMES[bits(word2, 1, 0)],
                 "ordered-set=0x%06x" % bits(word2, 31, 8)]
    elif kind == 2:
        text += ["source=%s" % SOURCE_NAMES.get(fields["source"], str(fields["source"])),
                 "records=%d" % bits(word2, 31, 0), "octets=%d" % bits(word2, 63, 32)]
        if fields["source"] == 0:
            text += ["first-seq=%d" % bits(word3, 31, 0), "span-ns=%d" % bits(word3, 63, 32)]
        else:
            text.append("first-time=%d" % word3)
    elif kind == 3:
        offset = word2 - (1 << 64) if word2 >> 63 else word2
        text.append("offset-ns=%d" % offset)
    return " ".join(text)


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


def interface(name, link_type):
    options = option(2, name) + option(9, bytes([9])) + option(13, bytes([4]))
    return block(1, struct.pack("<HHI", link_type, 0, 0) + options + option(0, b""))


def packet(interface_id, ns, data, wirelen, comment):
    body = struct.pack("<IIIII", interface_id, ns >> 32, ns & 0xFFFFFFFF, len(data), wirelen)
    body += data + bytes(-len(data) % 4) + option(1, comment.encode()) + option(0, b"")
    return block(6, body)


# -----------------------------------------------------------------------------
# Conversion
# -----------------------------------------------------------------------------
ERROR_FLAGS = 0x1F800000   # CODE_ERR, GIANT, RUNT, FRAG_BREAK, BAD_PRE, TRUNC
CHECK_FCS = 1
CHECK_MCRC = 2


def good_fcs(fields):
    return bits(fields["word2"], 15, 14) == CHECK_FCS and not fields["word2"] & ERROR_FLAGS


def whole(fields):
    return fields["caplen"] == fields["wirelen"]


def convert(records):
    """Every record goes into the file with its header decoded as the packet
    comment. Good express frames, unfragmented start frames and preemptable
    frames whose fragments were all captured whole go to their port's
    interface as Ethernet frames. Every other record, fragments included,
    goes whole to the record interface."""
    out = [section_header()] + [interface(b"port%d" % port, LINKTYPE_ETHERNET)
                                for port in range(4)]
    out.append(interface(b"records", LINKTYPE_USER0))
    frames = 0
    others = 0
    assembly = [None] * 4
    for record in records:
        fields = parse(record)
        comment = describe(fields)
        port = fields["port"]
        kind = fields["kind"]
        check_result = bits(fields["word2"], 15, 14)
        frame_number = bits(fields["word2"], 20, 19)
        ethernet = None
        if fields["type"] == REC_FRAME and kind == KIND_EXPRESS and good_fcs(fields):
            ethernet = fields["data"][:fields["caplen"]]
        elif fields["type"] == REC_FRAME and kind == KIND_START:
            assembly[port] = None
            if good_fcs(fields):
                ethernet = fields["data"][:fields["caplen"]]
            elif check_result == CHECK_MCRC and whole(fields) and fields["wirelen"] >= 4:
                assembly[port] = {"frame": frame_number, "ns": fields["ns"], "count": 1,
                                  "data": fields["data"][:fields["wirelen"] - 4]}
        elif fields["type"] == REC_FRAME and kind == KIND_CONT:
            held = assembly[port]
            assembly[port] = None
            resumes = (held is not None and held["frame"] == frame_number and whole(fields)
                       and not fields["word2"] & ERROR_FLAGS)
            if resumes and check_result == CHECK_MCRC and fields["wirelen"] >= 4:
                held["data"] += fields["data"][:fields["wirelen"] - 4]
                held["count"] += 1
                assembly[port] = held
            elif resumes and check_result == CHECK_FCS:
                assembled = held["data"] + fields["data"][:fields["wirelen"]]
                note = "assembled from %d fragments, last: %s" % (held["count"] + 1, comment)
                out.append(packet(port, held["ns"], assembled, len(assembled), note))
                frames += 1
        if ethernet is not None:
            out.append(packet(port, fields["ns"], ethernet, fields["wirelen"], comment))
            frames += 1
        else:
            raw = fields["record"]
            out.append(packet(RECORD_INTERFACE, fields["ns"], raw, len(raw), comment))
            others += 1
    return b"".join(out), frames, others


def check(path, frames, others):
    # The PRP and F5 trailer heuristics take the random padding of some PTP
    # frames for trailers, which these links never carry, so they are off
    try:
        result = subprocess.run(["tshark", "-r", path, "--disable-protocol", "prp",
                                 "--disable-protocol", "f5ethtrailer",
                                 "-T", "fields", "-E", "occurrence=f",
                                 "-e", "frame.interface_id", "-e", "frame.protocols",
                                 "-e", "frame.comment", "-e", "_ws.malformed"],
                                capture_output=True, text=True)
    except FileNotFoundError:
        print("tshark is not installed")
        return False
    if result.returncode != 0:
        print(result.stderr)
        return False
    rows = [(row.split("\t") + ["", "", "", ""])[:4] for row in result.stdout.splitlines() if row]
    eth = [row for row in rows if row[0] != str(RECORD_INTERFACE)]
    bad = [row for row in eth if not row[1].startswith("eth") or row[3]]
    uncommented = [row for row in rows
                   if not row[2].startswith("record=") and not row[2].startswith("assembled")]
    print("RESULT pcapng: %d frames written, %d decoded by tshark, %d not decoded, %d other "
          "records, %d packets without their header comment"
          % (frames, len(eth), len(bad), len(rows) - len(eth), len(uncommented)))
    for row in bad[:10]:
        print("not decoded:", row)
    return (len(eth) == frames and len(rows) - len(eth) == others and not bad and
            not uncommented and frames > 0)


def main():
    parser = argparse.ArgumentParser(description="Convert a ring dump into pcapng.")
    parser.add_argument("dump")
    parser.add_argument("output")
    parser.add_argument("--check", action="store_true", help="decode every frame with tshark")
    args = parser.parse_args()

    data, frames, others = convert(read_records(args.dump))
    with open(args.output, "wb") as out:
        out.write(data)
    print("%s: %d frames, %d other records" % (args.output, frames, others))
    if args.check and not check(args.output, frames, others):
        print("FAIL: tshark did not decode every frame")
        sys.exit(1)


if __name__ == "__main__":
    main()
