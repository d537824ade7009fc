#!/usr/bin/env python3
# ============================================================================
# check_pcap.py : compares an egress capture with expected frames
# ============================================================================
"""Checks a capture written by the testbench against a frame case file.

The frame bytes are compared in order. tshark decodes the capture, and its
VLAN, PCP and PTP fields must match the flags the generator wrote with scapy.
Frames flagged as faults a receiver must drop are left out of the expected
list unless --keep-faults is given. Exits 0 only if every frame matches.
"""

import argparse
import pathlib
import shutil
import struct
import subprocess
import sys

FAULT_FLAGS = ("badfcs", "rxer", "cut", "badpre", "nosfd", "runt", "oversize")
FIELDS = ("ieee8021ad.id", "ieee8021ad.priority", "vlan.id", "vlan.priority", "ptp.v2.messagetype",
          "ptp.v2.sequenceid")
TAG_FIELDS = (("svlan", "ieee8021ad.id", "ieee8021ad.priority"), ("vlan", "vlan.id", "vlan.priority"))


def read_cases(path, keep_faults):
    frames = []
    for text in pathlib.Path(path).read_text().splitlines():
        words = text.split()
        if not words or words[0].startswith("#"):
            continue
        name, flags, data = words
        flag_map = {}
        for item in ([] if flags == "-" else flags.split(",")):
            key, _, value = item.partition("=")
            flag_map[key] = value
        short_preamble = "pre" in flag_map and int(flag_map["pre"]) < 1
        if not keep_faults and (short_preamble or any(key in flag_map for key in FAULT_FLAGS)):
            continue
        frames.append((name, flag_map, bytes.fromhex(data)))
    return frames


def read_pcap(path):
    blob = pathlib.Path(path).read_bytes()
    magic = struct.unpack("<I", blob[:4])[0]
    if magic not in (0xA1B2C3D4, 0xA1B23C4D):
        raise SystemExit(f"{path}: not a little-endian pcap file")
    frames = []
    offset = 24
    while offset + 16 <= len(blob):
        _, _, captured, _ = struct.unpack("<IIII", blob[offset:offset + 16])
        frames.append(blob[offset + 16:offset + 16 + captured])
        offset += 16 + captured
    return frames


def decode(path):
    if shutil.which("tshark") is None:
        raise SystemExit("tshark not found, the capture cannot be checked")
    command = ["tshark", "-r", str(path), "-T", "fields", "-E", "separator=/t", "-E", "occurrence=a",
               "-E", "aggregator=,"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise SystemExit(f"tshark failed: {result.stderr.strip()}")
    rows = []
    for text in result.stdout.splitlines():
        columns = (text.split("\t") + [""] * len(FIELDS))[:len(FIELDS)]
        rows.append(dict(zip(FIELDS, columns)))
    return rows


def expected_fields(flags):
    fields = {field: "" for field in FIELDS}
    for key, id_field, priority_field in TAG_FIELDS:
        if key in flags:
            vid, pcp = flags[key].split(":")
            fields[id_field] = str(int(vid))
            fields[priority_field] = str(int(pcp))
    if "ptp" in flags:
        message_type, sequence = flags["ptp"].split(":")
        fields["ptp.v2.messagetype"] = str(int(message_type))
        fields["ptp.v2.sequenceid"] = str(int(sequence))
    return fields


def normalize(value):
    parts = []
    for part in value.split(","):
        part = part.strip()
        if part == "":
            continue
        parts.append(str(int(part, 0)))
    return ",".join(parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("pcap")
    parser.add_argument("expect", nargs="+", help="case files, concatenated in order")
    parser.add_argument("--keep-faults", action="store_true")
    arguments = parser.parse_args()

    expected = []
    for path in arguments.expect:
        expected += read_cases(path, arguments.keep_faults)
    captured = read_pcap(arguments.pcap)
    decoded = decode(arguments.pcap)

    faults = []
    if len(captured) != len(expected):
        faults.append(f"{len(captured)} frames captured, {len(expected)} expected")
    if len(decoded) != len(captured):
        faults.append(f"tshark decoded {len(decoded)} of {len(captured)} frames")
    for index, ((name, flags, data), frame, fields) in enumerate(zip(expected, captured, decoded)):
        if frame != data:
            faults.append(f"frame {index} ({name}): bytes differ")
            continue
        for field, value in expected_fields(flags).items():
            if normalize(fields[field]) != value:
                faults.append(f"frame {index} ({name}): {field} is '{fields[field]}', expected '{value}'")

    for fault in faults:
        print(f"check_pcap: {fault}")
    print(f"check_pcap: {len(captured)} frames, {len(faults)} faults")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
