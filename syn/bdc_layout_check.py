#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SECTIONS = {"clocks", "constraints", "unrouted", "wiring"} | {
    f"{check} {corner}" for corner in CORNERS for check in CHECKS}

# longest period allowed for each clock of the block: 480 MHz core, 125 MHz GMII
STATED_PERIODS = (
    (re.compile(r"clk"), 1e6 / 480),
    (re.compile(r"gmii_tx_clk"), 8000.0),
    (re.compile(r"gmii_rx_clk[0-3]"), 8000.0),
)
# a virtual clock is the copy of a real clock at the ports that meet a neighbouring unit
VIRTUAL_SUFFIX = "_ports"

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"


class Verdict:
    def __init__(self, unit):
        self.unit = unit
        self.faults = []
        self.lines = []

    def fail(self, text):
        self.faults.append(text)

    def note(self, text):
        self.lines.append(text)


def read_sections(path, verdict):
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        heading = re.fullmatch(r"== (.+)", line)
        if heading:
            current = heading.group(1)
            if current in sections:
                verdict.fail(f"{path.name}:{number}: section '{current}' repeated")
            elif current not in SECTIONS:
                verdict.fail(f"{path.name}:{number}: unknown section '{current}'")
            sections.setdefault(current, [])
        elif current is None:
            verdict.fail(f"{path.name}:{number}: line before the first section: {line!r}")
        else:
            sections[current].append((number, line))
    return sections


def check_clocks(sections, verdict):
    clocks = {}
    for number, line in sections.get("clocks", []):
        match = re.fullmatch(rf"(\S+) ({NUMBER}) (real|virtual)", line)
        if not match:
            verdict.fail(f"clocks:{number}: unparsed line {line!r}")
            continue
        clocks[match.group(1)] = (match.group(3), float(match.group(2)))
    if "real" not in [kind for kind, _ in clocks.values()]:
        verdict.fail("no clock in the sign-off report")
    for name, (kind, period) in clocks.items():
        if kind == "real":
            stated = [limit for pattern, limit in STATED_PERIODS if pattern.fullmatch(name)]
            if not stated:
                verdict.fail(f"clock {name} is not a clock of the block")
            elif period > stated[0] + 0.5:
                verdict.fail(f"clock {name} period {period:.1f} ps, longer than {stated[0]:.1f} ps")
        else:
            base = name[:-len(VIRTUAL_SUFFIX)] if name.endswith(VIRTUAL_SUFFIX) else None
            if base not in clocks or clocks[base][0] != "real":
                verdict.fail(f"virtual clock {name} copies no real clock")
            elif period != clocks[base][1]:
                verdict.fail(f"virtual clock {name} period {period:.1f} ps, not that of {base}")
    return {name: kind for name, (kind, _) in clocks.items()}


def check_slack(sections, clocks, verdict):
    for corner in CORNERS:
        for check in CHECKS:
            name = f"{check} {corner}"
            if name not in sections:
                verdict.fail(f"section '{name}' missing")
                continue
            seen = {}
            for number, line in sections[name]:
                match = re.fullmatch(rf"(\S+) ({NUMBER}|untimed|unread)", line)
                if not match:
                    verdict.fail(f"{name}:{number}: unparsed line {line!r}")
                    continue
                if match.group(1) in seen:
                    verdict.fail(f"{name}:{number}: clock {match.group(1)} repeated")
                seen[match.group(1)] = match.group(2)
            for clock in seen:
                if clock not in clocks:
                    verdict.fail(f"{name}: clock {clock} is not in the clocks section")
            for clock in clocks:
                value = seen.get(clock)
                if value is None:
                    verdict.fail(f"{name}: clock {clock} missing")
                elif value == "untimed" and clocks[clock] == "virtual":
                    verdict.note(f"{name} {clock} (virtual) captures nothing")
                elif value in ("untimed", "unread"):
                    verdict.fail(f"{name}: clock {clock} {value}")
                else:
                    slack = float(value)
                    verdict.note(f"{name} {clock} slack {slack:+.1f} ps")
                    if slack < 0:
                        verdict.fail(f"{name}: clock {clock} slack {slack:+.1f} ps")


# The first flop of a synchronizer wrapper samples another clock's signal or an
# asynchronous input, so it is the one endpoint that may stay untimed. Every instance
# of the wrapper has a name that ends in "sync".
SYNCHRONIZER_INPUT = re.compile(r"(?:\S*[./])?\w*sync\.stage\[0\]\S*/D")


def check_constraints(sections, verdict):
    if "constraints" not in sections:
        verdict.fail("section 'constraints' missing")
        return
    untimed = 0
    listed = 0
    for number, line in sections["constraints"]:
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"Warning: There (?:is|are) ([0-9]+) unconstrained endpoints?\.", text)
        if match:
            untimed += int(match.group(1))
        elif SYNCHRONIZER_INPUT.fullmatch(text):
            listed += 1
        else:
            verdict.fail(f"constraints:{number}: {text}")
    verdict.note(f"untimed endpoints {untimed}, all synchronizer inputs" if untimed == listed
                 else f"untimed endpoints {untimed}")
    if untimed != listed:
        verdict.fail(f"{untimed - listed} untimed endpoints beside synchronizer inputs")


def check_count(sections, name, word, verdict, total=False):
    lines = sections.get(name)
    if lines is None:
        verdict.fail(f"section '{name}' missing")
        return
    counts = []
    for number, line in lines:
        match = re.fullmatch(rf"{word} ([0-9]+)" + (r" of ([0-9]+)" if total else ""), line)
        if not match:
            verdict.fail(f"{name}:{number}: unparsed line {line!r}")
            continue
        if total and int(match.group(2)) == 0:
            verdict.fail(f"{name}: no net was looked at")
        counts.append(int(match.group(1)))
    if len(counts) != 1:
        verdict.fail(f"section '{name}' holds {len(counts)} counts")
        return
    verdict.note(f"{name} {counts[0]}")
    if counts[0] != 0:
        verdict.fail(f"{name}: {counts[0]}")


def check_drc(path, verdict):
    if not path.exists():
        verdict.fail(f"{path.name} missing")
        return
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            violations += 1
        elif not re.match(r"(srcs:|bbox|comment:|congestion information)", text):
            verdict.fail(f"{path.name}:{number}: unparsed line {line!r}")
    verdict.note(f"router drc violations {violations}")
    if violations:
        verdict.fail(f"router drc: {violations} violations")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: bdc_layout_check.py UNIT REPORTS_DIR")
    unit, reports = sys.argv[1], Path(sys.argv[2])
    verdict = Verdict(unit)
    signoff = reports / "6_signoff.rpt"
    if signoff.exists():
        sections = read_sections(signoff, verdict)
        clocks = check_clocks(sections, verdict)
        check_slack(sections, clocks, verdict)
        check_constraints(sections, verdict)
        check_count(sections, "unrouted", "unrouted", verdict, total=True)
        check_count(sections, "wiring", "faults", verdict)
    else:
        verdict.fail(f"{signoff.name} missing")
    check_drc(reports / "5_route_drc.rpt", verdict)

    for line in verdict.lines:
        print(f"{unit}: {line}")
    for fault in verdict.faults:
        print(f"{unit}: FAIL {fault}")
    print(f"{unit}: {'fail' if verdict.faults else 'pass'}")
    sys.exit(1 if verdict.faults else 0)


if __name__ == "__main__":
    main()
