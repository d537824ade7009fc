#!/usr/bin/env python3
# ============================================================================
# gen_frames.py : builds the frame case files with scapy
# ============================================================================
"""Writes dv/tests/cases/frames_*.txt.

Each data line holds a name, a flag list and the frame bytes in hex without
the FCS, which the PHY model appends. Flags are comma separated, '-' if none:

  badfcs        the PHY model inverts bit 0 of the FCS
  rxer=N        rx_er (GMII) or an error character (XGMII) on byte N after the SFD
  cut=N         only N bytes after the SFD are sent, FCS included
  pre=N         N preamble bytes before the SFD instead of 7 (GMII only)
  badpre        a corrupted preamble byte
  nosfd         the SFD is sent as 0x55
  runt, oversize, bcast, mcast   classification hints
  vlan=V:P      C-tag (or the only tag) VID and PCP, as tshark must decode them
  svlan=V:P     outer S-tag VID and PCP
  ptp=T:S       PTP message type and sequence id
"""

import argparse
import pathlib
import random
import struct

from scapy.layers.l2 import Dot1AD, Dot1Q, Ether
from scapy.packet import Raw

SIZES = (64, 65, 66, 127, 128, 1518, 1522)
UNICAST_DA = "02:00:00:00:00:01"
UNICAST_SA = "02:00:00:00:00:02"
BROADCAST = "ff:ff:ff:ff:ff:ff"
MULTICAST = "01:00:5e:00:00:fb"
PTP_GENERAL = "01:1b:19:00:00:00"
PTP_PEER = "01:80:c2:00:00:0e"
PTP_ETHERTYPE = 0x88F7
TEST_ETHERTYPE = 0x88B5
FCS_BYTES = 4

PTP_MESSAGES = (
    ("sync", 0x0, 44, PTP_GENERAL),
    ("delay_req", 0x1, 44, PTP_GENERAL),
    ("pdelay_req", 0x2, 54, PTP_PEER),
    ("pdelay_resp", 0x3, 54, PTP_PEER),
    ("follow_up", 0x8, 44, PTP_GENERAL),
    ("delay_resp", 0x9, 54, PTP_GENERAL),
    ("pdelay_resp_follow_up", 0xA, 54, PTP_PEER),
    ("announce", 0xB, 64, PTP_GENERAL),
)


def padded(packet, size, rng):
    """Fills the packet with random bytes up to size bytes on the wire."""
    missing = size - FCS_BYTES - len(packet)
    if missing < 0:
        raise ValueError(f"header longer than a {size}-byte frame")
    return bytes(packet / Raw(bytes(rng.getrandbits(8) for _ in range(missing))))


def header(kind, destination, vid, pcp, outer_vid, outer_pcp, ethertype):
    frame = Ether(dst=destination, src=UNICAST_SA)
    if kind == "double":
        frame = frame / Dot1AD(vlan=outer_vid, prio=outer_pcp) / Dot1Q(vlan=vid, prio=pcp, type=ethertype)
    elif kind == "single":
        frame = frame / Dot1Q(vlan=vid, prio=pcp, type=ethertype)
    else:
        frame.type = ethertype
    return frame


def tag_flags(kind, vid, pcp, outer_vid, outer_pcp):
    if kind == "double":
        return [f"svlan={outer_vid}:{outer_pcp}", f"vlan={vid}:{pcp}"]
    if kind == "single":
        return [f"vlan={vid}:{pcp}"]
    return []


def ptp_message(message_type, length, sequence):
    """PTPv2 common header plus a zero body, domain 0."""
    common = struct.pack(
        ">BBHBBH8s4s10sHBb",
        message_type,
        2,
        length,
        0,
        0,
        0x0200 if message_type in (0x0, 0x3) else 0,
        bytes(8),
        bytes(4),
        bytes.fromhex("0200000000000001") + struct.pack(">H", 1),
        sequence,
        {0x0: 0, 0x1: 1, 0x8: 2, 0x9: 3}.get(message_type, 5),
        0x7F,
    )
    return common + bytes(length - len(common))


def line(name, flags, data):
    return f"{name} {','.join(flags) if flags else '-'} {data.hex()}"


def sizes_set(rng):
    rows = []
    for kind in ("untagged", "single", "double"):
        for size in SIZES:
            vid, pcp = rng.randrange(1, 4095), rng.randrange(8)
            outer_vid, outer_pcp = rng.randrange(1, 4095), rng.randrange(8)
            frame = header(kind, UNICAST_DA, vid, pcp, outer_vid, outer_pcp, TEST_ETHERTYPE)
            rows.append(line(f"{kind}_{size}", tag_flags(kind, vid, pcp, outer_vid, outer_pcp),
                             padded(frame, size, rng)))
    return rows


def kinds_set(rng):
    rows = []
    for kind in ("untagged", "single", "double"):
        for name, destination, flag in (("bcast", BROADCAST, "bcast"), ("mcast", MULTICAST, "mcast")):
            vid, pcp = rng.randrange(1, 4095), rng.randrange(8)
            outer_vid, outer_pcp = rng.randrange(1, 4095), rng.randrange(8)
            frame = header(kind, destination, vid, pcp, outer_vid, outer_pcp, 0x0800)
            flags = [flag] + tag_flags(kind, vid, pcp, outer_vid, outer_pcp)
            size = rng.choice(SIZES)
            rows.append(line(f"{name}_{kind}_{size}", flags, padded(frame, size, rng)))
    for pcp in range(8):
        frame = header("single", UNICAST_DA, 100, pcp, 0, 0, TEST_ETHERTYPE)
        rows.append(line(f"pcp{pcp}", [f"vlan=100:{pcp}"], padded(frame, 64, rng)))
    for vid in (0, 1, 4094):
        frame = header("single", UNICAST_DA, vid, 3, 0, 0, TEST_ETHERTYPE)
        rows.append(line(f"vid{vid}", [f"vlan={vid}:3"], padded(frame, 128, rng)))
    return rows


def ptp_set(rng):
    rows = []
    for sequence_base, kind in ((0x0100, "untagged"), (0x0200, "single")):
        for offset, (name, message_type, length, destination) in enumerate(PTP_MESSAGES):
            sequence = sequence_base + offset * 7
            vid, pcp = rng.randrange(1, 4095), 7
            frame = header(kind, destination, vid, pcp, 0, 0, PTP_ETHERTYPE) / Raw(
                ptp_message(message_type, length, sequence))
            flags = [f"ptp={message_type}:{sequence}"] + tag_flags(kind, vid, pcp, 0, 0)
            rows.append(line(f"ptp_{name}_{kind}", flags, padded(frame, max(64, len(frame) + FCS_BYTES), rng)))
    return rows


def errors_set(rng):
    rows = []
    for size in (63, 60, 32, 18):
        frame = header("untagged", UNICAST_DA, 0, 0, 0, 0, TEST_ETHERTYPE)
        rows.append(line(f"runt_{size}", ["runt"], padded(frame, size, rng)))
    for size in (1523, 1526, 1600, 2000):
        frame = header("untagged", UNICAST_DA, 0, 0, 0, 0, TEST_ETHERTYPE)
        rows.append(line(f"oversize_{size}", ["oversize"], padded(frame, size, rng)))
    frame = header("double", UNICAST_DA, 10, 1, 20, 2, TEST_ETHERTYPE)
    rows.append(line("oversize_double_1527", ["oversize", "svlan=20:2", "vlan=10:1"], padded(frame, 1527, rng)))
    for size in (64, 65, 128, 1518):
        frame = header("untagged", UNICAST_DA, 0, 0, 0, 0, TEST_ETHERTYPE)
        rows.append(line(f"badfcs_{size}", ["badfcs"], padded(frame, size, rng)))
    frame = header("single", UNICAST_DA, 5, 6, 0, 0, TEST_ETHERTYPE)
    rows.append(line("badfcs_single_1522", ["badfcs", "vlan=5:6"], padded(frame, 1522, rng)))
    for position in (0, 13, 59):
        frame = header("untagged", UNICAST_DA, 0, 0, 0, 0, TEST_ETHERTYPE)
        rows.append(line(f"rxer_{position}", [f"rxer={position}"], padded(frame, 128, rng)))
    for position in (10, 40, 100):
        frame = header("untagged", UNICAST_DA, 0, 0, 0, 0, TEST_ETHERTYPE)
        rows.append(line(f"cut_{position}", [f"cut={position}"], padded(frame, 128, rng)))
    frame = header("untagged", UNICAST_DA, 0, 0, 0, 0, TEST_ETHERTYPE)
    rows.append(line("badpre_64", ["badpre"], padded(frame, 64, rng)))
    frame = header("untagged", UNICAST_DA, 0, 0, 0, 0, TEST_ETHERTYPE)
    rows.append(line("nosfd_64", ["nosfd"], padded(frame, 64, rng)))
    for length in (1, 0):
        frame = header("untagged", UNICAST_DA, 0, 0, 0, 0, TEST_ETHERTYPE)
        rows.append(line(f"pre{length}_64", [f"pre={length}"], padded(frame, 64, rng)))
    return rows


SETS = {
    "frames_sizes.txt": (sizes_set, "untagged, single- and double-tagged frames at the boundary sizes"),
    "frames_kinds.txt": (kinds_set, "broadcast, multicast, every PCP and boundary VIDs"),
    "frames_ptp.txt": (ptp_set, "layer-2 PTP messages, untagged and tagged"),
    "frames_errors.txt": (errors_set, "runts, oversize frames and receive faults"),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=str(pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"))
    parser.add_argument("--seed", type=int, default=1)
    arguments = parser.parse_args()
    folder = pathlib.Path(arguments.out)
    folder.mkdir(parents=True, exist_ok=True)
    for index, (file_name, (build, title)) in enumerate(sorted(SETS.items())):
        rng = random.Random(arguments.seed * 1000 + index)
        rows = build(rng)
        text = [
            "# lq-frames 1",
            f"# {title}",
            f"# generated by dv/scripts/gen_frames.py --seed {arguments.seed}, do not edit",
            "# name flags bytes-without-fcs",
        ] + rows
        (folder / file_name).write_text("\n".join(text) + "\n")
        print(f"{file_name}: {len(rows)} frames")


if __name__ == "__main__":
    main()
