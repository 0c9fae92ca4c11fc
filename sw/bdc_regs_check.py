#!/usr/bin/env python3
"""Check sw/bdc_regs.h against the register tables of doc/interface.rst.

Every register of the group tables of "Register map" (identification to DMA,
ring settings, redundancy and DC engine) must have a define with the same
address for each index of a register array, and so must every field named in
those tables, with its shift and mask. The interrupt cause bits and the error
codes are compared too. A field with no define of the expected name fails,
unless the header gives it under another name (RENAMED). The statistics, slot,
descriptor and DC node windows, the DMA descriptor and the frame status word
are not checked.
"""

import re
import sys

INTERFACE = "doc/interface.rst"
HEADER = "sw/bdc_regs.h"

# group tables of the register map and the base of their offsets
GROUP_BASES = {
    "Identification and global control": ("0x0000", False),
    "Time base": ("0x0100", False),
    "Servo": ("0x0200", False),
    "Sync and latch": ("0x0000", False),
    "Interrupts": ("0x0400", False),
    "Error log": ("0x0500", False),
    "DMA": ("0x0600", False),
    "Ring settings and status": ("0x0000", True),
    "Redundancy": ("0x0000", True),
    "DC engine": ("0x0000", True),
}

# the sync and latch table gives offsets within its group
GROUP_OFFSET = {"Sync and latch": 0x0300}

# fields whose define shares one name between registers
RENAMED = {
    "SERVO_KP_MANTISSA": "SERVO_GAIN_MANTISSA",
    "SERVO_KP_SHIFT": "SERVO_GAIN_SHIFT",
    "SERVO_KI_MANTISSA": "SERVO_GAIN_MANTISSA",
    "SERVO_KI_SHIFT": "SERVO_GAIN_SHIFT",
}


def list_tables(text):
    """Yield (section title, header cells, rows) of every list-table."""
    lines = text.splitlines()
    title = ""
    i = 0
    while i < len(lines):
        if i + 1 < len(lines) and re.fullmatch(r"[~\-=^]{3,}", lines[i + 1]) and lines[i].strip():
            title = lines[i].strip()
        if lines[i].startswith(".. list-table::"):
            rows = []
            i += 1
            while i < len(lines) and (lines[i].startswith("   ") or not lines[i].strip()):
                line = lines[i]
                if line.startswith("   * - "):
                    rows.append([line[7:].strip()])
                elif line.startswith("     - "):
                    rows[-1].append(line[7:].strip())
                elif line.startswith("       ") and rows:
                    rows[-1][-1] += " " + line.strip()
                i += 1
            if rows:
                yield title, rows[0], rows[1:]
            continue
        i += 1


def c_value(expression, **index):
    """Evaluate a define of the header for the given indices."""
    expression = re.sub(r"\(uint32_t\)", "", expression)
    expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", expression)
    expression = expression.replace("BDC_RING_BASE", "ring_base")
    return eval(expression, {"ring_base": lambda r: 0x4000 * (r + 1)}, index)


def read_header(path):
    defines = {}
    for line in open(path):
        match = re.match(r"#define\s+(\w+)(\(([\w, ]*)\))?\s+(.+?)\s*(/\*.*)?$", line)
        if match:
            parameters = [p.strip() for p in match.group(3).split(",")] if match.group(3) else []
            defines[match.group(1)] = (parameters, match.group(4))
    return defines


def define_value(defines, name, **index):
    parameters, body = defines[name]
    if not parameters:
        return c_value(body)
    return c_value(body, **{p: index[p] for p in parameters})


def offset_values(expression):
    """Offsets of a register for each index it takes, as (index, offset)."""
    expression = expression.replace("×", "*")
    match = re.fullmatch(r"(0x[0-9A-Fa-f]+)(\s*\+\s*(0x[0-9A-Fa-f]+|\d+)([kpr]))?", expression)
    if not match:
        raise ValueError("offset not understood: " + expression)
    base = int(match.group(1), 16)
    if not match.group(2):
        return None, [((), base)]
    step = int(match.group(3), 0)
    letter = match.group(4)
    count = {"k": 4, "p": 4, "r": 2}[letter]
    return letter, [((i,), base + step * i) for i in range(count)]


def main():
    interface = sys.argv[1] if len(sys.argv) > 1 else INTERFACE
    header = sys.argv[2] if len(sys.argv) > 2 else HEADER
    text = open(interface, encoding="utf-8").read()
    defines = read_header(header)
    failures = []
    checked = 0

    def expect(name, want, **index):
        nonlocal checked
        if name not in defines:
            failures.append("%s: no define" % name)
            return
        got = define_value(defines, name, **index)
        checked += 1
        if got != want:
            failures.append("%s%s: header 0x%X, Interface 0x%X" % (
                name, index if index else "", got, want))

    for title, header, rows in list_tables(text):
        if title in GROUP_BASES and header[:2] == ["Offset", "Name"]:
            base, in_ring = GROUP_BASES[title]
            base = int(base, 16) + GROUP_OFFSET.get(title, 0)
            for row in rows:
                name = row[1].strip("`").split("[")[0]
                macro = name if name.startswith("BDC_") else "BDC_" + name
                letter, offsets = offset_values(row[0])
                for ring in (range(2) if in_ring else [None]):
                    for indices, offset in offsets:
                        index = {}
                        if letter:
                            index[letter] = indices[0]
                        address = base + offset
                        if in_ring:
                            index["r"] = ring
                            address += 0x4000 * (ring + 1)
                        expect(macro, address, **index)
                # fields named in the table, [hi:lo] or [bit] before the name
                for field in re.finditer(r"\[(\d+)(?::(\d+))?\]\s*``(\w+)``", row[-1]):
                    high = int(field.group(1))
                    low = int(field.group(2)) if field.group(2) else high
                    mask = ((1 << (high - low + 1)) - 1) << low
                    stem = name + "_" + field.group(3)
                    stem = RENAMED.get(stem, stem)
                    stem = stem if stem.startswith("BDC_") else "BDC_" + stem
                    if stem + "_SHIFT" not in defines:
                        failures.append("%s: field has no define" % stem)
                        continue
                    expect(stem + "_SHIFT", low)
                    expect(stem + "_MASK", mask)
        elif header[:2] == ["Bit", "Cause"]:
            for row in rows:
                bit = int(row[0])
                name = row[1].strip("`")
                ring = re.fullmatch(r"RING(\d)_(\w+)", name)
                if ring:
                    expect("BDC_IRQ_RING_" + ring.group(2), 1 << bit, r=int(ring.group(1)))
                else:
                    expect("BDC_IRQ_" + name, 1 << bit)
        elif header[:2] == ["Code", "Name"]:
            for row in rows:
                expect("BDC_" + row[1].strip("`"), int(row[0], 16))

    if checked == 0:
        failures.append("no register table found in " + interface)
    for failure in failures:
        print("FAIL " + failure)
    print("%d values compared, %d failures" % (checked, len(failures)))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
