#!/usr/bin/env python3
# ============================================================================
# gen_reg_map.py : register walk table from the C register header
# ============================================================================
"""Writes dv/tests/cases/reg_map.txt from sw/lq_regs.h.

Usage: gen_reg_map.py [HEADER] [OUTPUT]
"""
import re
import sys

HEADER = "sw/lq_regs.h"
OUTPUT = "dv/tests/cases/reg_map.txt"

# header section title to unit window
SECTIONS = [
    ("Global", "CSR"),
    ("MAC", "MAC"),
    ("Parser", "PARSE"),
    ("Forwarding", "FWD"),
    ("Per-stream", "PSFP"),
    ("Shared buffer", "BUF"),
    ("Output queues", "OQ"),
    ("Time base", "TIME"),
    ("Gate control", "GATE"),
    ("Transmission selection", "TSEL"),
    ("Egress", "EGR"),
]

# Instances of the windowed registers, from the ranges the header states in
# its comments (ports 0 to 9 or 0 to 10, q = port x 8 + class, events 0 to 3).
# Each entry gives the address prefix for every instance.
PORTS_11 = range(11)
PORTS_10 = range(10)
QUEUES = range(88)

# State after power-up for registers whose comment gives no reset value.
# Each is taken from the specification, named by section.
SPEC_VALUES = {
    "LQ_STATUS":         (0x1, "init done after the sweep (interface specification section 3)"),
    "LQ_IRQ_STATUS":     (0x1, "INIT_DONE raised by the sweep, no other cause (sections 3, 15.3)"),
    "LQ_MAC_STATUS":     (0x3, "both port domains released by power-up (field meanings of the header)"),
    "LQ_MAC_RMON":       (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_FWD_LEARNED":    (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_FWD_LEARN_FAIL": (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_FWD_ENTRIES":    (0x0, "MAC table swept clear after core reset (section 3)"),
    "LQ_FWD_AGED":       (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_BUF_FREE":       (16362, "idle free count (section 8.1)"),
    "LQ_BUF_SHARED_USED": (0x0, "no frame held after power-up (section 8.1)"),
    "LQ_BUF_RES_CHUNK":  (0x0, "reserves reset to 0 (section 8.1)"),
    "LQ_BUF_RES_DESC":   (0x0, "reserves reset to 0 (section 8.1)"),
    "LQ_BUF_Q_CHUNKS":   (0x0, "no frame held after power-up (section 8.1)"),
    "LQ_BUF_DROP":       (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_BUF_COPY_DROP":  (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_BUF_DT_SHIFT":   (0x0, "k reset 0 (section 8.2)"),
    "LQ_OQ_RES_DROPS":   (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_OQ_DEPTH":       (0x0, "no frame queued after power-up"),
    "LQ_TIME_STATUS":    (0x0, "no step or slew started"),
    "LQ_EGR_STEP_DROPS": (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_EGR_ABORTS":     (0x0, "counters swept clear after core reset (section 3)"),
    "LQ_FLT_STATUS":     (0x0, "no command started"),
    "LQ_MTR_STATUS":     (0x0, "no command started"),
    "LQ_SGP_STATUS":     (0x0, "no command started"),
    "LQ_VLAN_STATUS":    (0x0, "no command started"),
    "LQ_GRP_STATUS":     (0x0, "no command started"),
    "LQ_GATE_LIST_STATUS": (0x0, "no command started"),
}

# Field widths that the comment leaves out but the specification gives.
SPEC_FIELDS = {
    "LQ_IRQ_MASK":   (0x1FFF, "one bit for each of the 13 causes (section 15.3)"),
    "LQ_IRQ_STATUS": (0x1FFF, "one bit for each of the 13 causes (section 15.3)"),
    "LQ_IRQ_RAW":    (0x1FFF, "one bit for each of the 13 causes (section 15.3)"),
    "LQ_PARSE_PCP_MAP": (0xFFFFFF, "eight 3-bit fields [3i+2:3i] (header)"),
    "LQ_EGR_PCP_MAP":   (0xFFFFFF, "eight 3-bit fields [3c+2:3c] (header)"),
}

# RMON counters that the specification says read as 0 (section 4.1)
RMON_ZERO = (29, 30, 31)


def field_mask(text):
    """Bits named by [h:l] and [n] in a comment, or None when there are none."""
    mask = 0
    slices = []
    for high, low in re.findall(r"\[(\d+)(?::(\d+))?\]", text):
        high = int(high)
        low = int(low) if low else high
        if high < low:
            high, low = low, high
        # a range above bit 31 names the slice of a wider value that the
        # register holds from bit 0
        if high > 31:
            slices.append(high - low + 1)
            continue
        for bit in range(low, high + 1):
            mask |= 1 << bit
    if mask:
        return mask
    if slices:
        return (1 << min(slices[0], 32)) - 1
    return None


def read_only_bits(text):
    """Bits marked '(RO)' inside a read-write register."""
    mask = 0
    for high, low, _ in re.findall(r"\[(\d+)(?::(\d+))?\]\s*[^\[]*?(\(RO\))", text):
        high = int(high)
        low = int(low) if low else high
        for bit in range(min(low, high), max(low, high) + 1):
            mask |= 1 << bit
    return mask


def reset_value(text):
    match = re.search(r"reset (0x[0-9A-Fa-f]+|\d[\d,]*)\b", text)
    if match:
        return int(match.group(1).replace(",", ""), 0)
    match = re.search(r"reset identity (0x[0-9A-Fa-f]+)", text)
    if match:
        return int(match.group(1), 16)
    match = re.match(r"\s*(0x[0-9A-Fa-f]+)\s*$", text)
    if match:
        return int(match.group(1), 16)
    match = re.search(r"reset PVID (\d+) PCP (\d+)", text)
    if match:
        return int(match.group(1)) | (int(match.group(2)) << 12)
    return None


def instances(name, unit):
    """Address expressions of every instance of a register define."""
    prefix = "LQ_UNIT_" + unit
    if unit == "MAC":
        if name == "LQ_MAC_RMON":
            return [(f"{prefix}+LQ_MAC_PORT({p})+LQ_MAC_RMON+{4 * k}", f"p{p}.c{k}")
                    for p in PORTS_10 for k in range(32)]
        return [(f"{prefix}+LQ_MAC_PORT({p})+{name}", f"p{p}") for p in PORTS_10]
    if unit == "PARSE" and name in ("LQ_PARSE_CFG", "LQ_PARSE_PCP_MAP"):
        return [(f"{prefix}+LQ_PARSE_PORT({p})+{name}", f"p{p}") for p in PORTS_11]
    if name == "LQ_FWD_PORT":
        return [(f"{prefix}+LQ_FWD_PORT({p})", f"p{p}") for p in PORTS_11]
    if name in ("LQ_BUF_RES_CHUNK", "LQ_BUF_RES_DESC", "LQ_BUF_Q_CHUNKS", "LQ_BUF_MAX_SDU",
                "LQ_OQ_BOUND", "LQ_OQ_RES_DROPS", "LQ_OQ_DEPTH"):
        return [(f"{prefix}+{name}({q})", f"q{q}") for q in QUEUES]
    if name == "LQ_BUF_DROP":
        return [(f"{prefix}+LQ_BUF_DROP({p},{r})", f"p{p}.r{r}") for p in PORTS_11 for r in range(1, 20)]
    if name == "LQ_BUF_COPY_DROP":
        return [(f"{prefix}+LQ_BUF_COPY_DROP({p},{k})", f"p{p}.k{k}") for p in PORTS_11 for k in range(4)]
    if unit == "TIME" and name.startswith("LQ_TIME_EVT_"):
        return [(f"{prefix}+LQ_TIME_EVT({k})+{name}", f"e{k}") for k in range(4)]
    if unit == "TIME" and name.startswith("LQ_TIME_TSF_"):
        return [(f"{prefix}+LQ_TIME_TSF({p},{tx})+{name}", f"p{p}.{'tx' if tx else 'rx'}")
                for p in PORTS_10 for tx in range(2)]
    if unit == "GATE":
        return [(f"{prefix}+LQ_GATE_PORT({p})+{name}", f"p{p}") for p in PORTS_11]
    if unit == "TSEL":
        if name.startswith("LQ_TSEL_SH_"):
            return [(f"{prefix}+LQ_TSEL_PORT({p})+LQ_TSEL_SHAPER({c})+{name}", f"p{p}.c{c}")
                    for p in PORTS_11 for c in range(8)]
        return [(f"{prefix}+LQ_TSEL_PORT({p})+{name}", f"p{p}") for p in PORTS_11]
    if unit == "EGR":
        return [(f"{prefix}+LQ_EGR_PORT({p})+{name}", f"p{p}") for p in PORTS_11]
    return [(f"{prefix}+{name}", "-")]


def feature(name, unit):
    if unit == "PSFP" or name.startswith("LQ_STR_"):
        return "psfp"
    if name == "LQ_TSEL_CTRL" or name.startswith("LQ_TSEL_SH_"):
        return "cbs"
    return "all"


def parse(lines):
    registers = []
    unit = None
    pending = None
    for line in lines:
        title = re.match(r"\s*\*\s+(\S.*)$", line)
        if title and not line.lstrip().startswith("* ---"):
            for start, window in SECTIONS:
                if title.group(1).startswith(start):
                    unit = window
        define = re.match(r"#define\s+(LQ_\w+)(\([^)]*\))?\s+(.*?)\s*(?:/\*\s*(.*?)\s*\*/)?\s*$", line)
        continuation = re.match(r"\s+/\*\s*(.*?)\s*\*/\s*$", line)
        # a register whose access stands on the next line
        if continuation and pending and re.match(r"(RO|RW|WO|W1C)\b", continuation.group(1)):
            registers.append((pending[0], pending[1], continuation.group(1)))
            pending = None
            continue
        pending = None
        if not define or unit is None:
            continue
        name, params, _, comment = define.groups()
        if name.startswith("LQ_UNIT_"):
            continue
        if comment is None or not re.match(r"(RO|RW|WO|W1C)\b", comment):
            pending = (name, unit)
            continue
        registers.append((name, unit, comment))
    return registers


def main():
    header = sys.argv[1] if len(sys.argv) > 1 else HEADER
    output = sys.argv[2] if len(sys.argv) > 2 else OUTPUT
    with open(header) as handle:
        registers = parse(handle.readlines())

    rows = []
    for name, unit, comment in registers:
        access = comment.split()[0]
        text = comment[len(access):]
        fields = field_mask(text)
        note = ""
        if name in SPEC_FIELDS:
            fields, reason = SPEC_FIELDS[name]
            note = "fields: " + reason
        if fields is None:
            fields = 0xFFFFFFFF
        writable = fields & ~read_only_bits(text) if access == "RW" else 0
        reset = reset_value(text)
        reason = "header"
        if reset is None and name in SPEC_VALUES:
            reset, reason = SPEC_VALUES[name]
        if reset is None:
            reason = "neither the header nor the specification gives a reset value"
        if name == "LQ_IRQ_RAW":
            reset, reason = None, "shows the causes of the present cycle, not a reset value"
        if name == "LQ_CAPABILITY":
            reset, reason = None, "build dependent, checked by the power-up sequence"
        if access == "WO":
            reset, reason = None, "write only: the specification gives no read value"
        probe = 0
        if access == "WO" and re.search(r"\[2:0\] op", text):
            probe = 3
        for address, instance in instances(name, unit):
            value = reset
            why = reason
            if name == "LQ_MAC_RMON":
                count = int(instance.split(".c")[1])
                if count in RMON_ZERO:
                    why = "counters 29 to 31 read as 0 (section 4.1)"
            rows.append((name, instance, address, access, feature(name, unit), fields, writable,
                         "-" if value is None else f"0x{value:08X}", probe, why + ("; " + note if note else "")))

    with open(output, "w") as handle:
        handle.write("# lq-regs 1\n")
        handle.write("# Generated by dv/scripts/gen_reg_map.py from sw/lq_regs.h. Do not edit.\n")
        handle.write("# name instance address access build fields writable reset probe reason\n")
        for row in rows:
            name, instance, address, access, build, fields, writable, value, probe, why = row
            handle.write(f"{name} {instance} {address} {access} {build} 0x{fields:08X} 0x{writable:08X} "
                         f"{value} {probe} {why}\n")
    print(f"{len(registers)} registers, {len(rows)} rows written to {output}")


if __name__ == "__main__":
    main()
