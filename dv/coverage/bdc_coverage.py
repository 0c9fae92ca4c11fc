#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged Verilator coverage file."""

import argparse
import collections
import fnmatch
import re
import sys
from pathlib import Path

# file name to unit, first match wins
UNITS = [
    (r"rtl/common/", "common"),
    (r"rtl/mac/", "mac"),
    (r"rtl/bdc_pkg\.sv$", "pkg"),
    (r"rtl/top/", "top"),
    (r"rtl/ring/bdc_ring\.sv$", "ring"),
    (r"rtl/ring/bdc_sched", "sched"),
    (r"rtl/ring/bdc_frame_builder", "frame_builder"),
    (r"rtl/ring/bdc_tx_mux", "tx_mux"),
    (r"rtl/ring/bdc_tag_", "tag_tracker"),
    (r"rtl/ring/bdc_return_", "return_proc"),
    (r"rtl/ring/bdc_rx_buffer", "rx_buffer"),
    (r"rtl/ring/bdc_image_", "image_mem"),
    (r"rtl/ring/bdc_redundancy", "redundancy"),
    (r"rtl/ring/bdc_dc_engine", "dc_engine"),
    (r"rtl/host/bdc_image_port", "image_port"),
    (r"rtl/host/bdc_dma", "dma"),
    (r"rtl/host/bdc_regs", "regs"),
    (r"rtl/time/bdc_servo", "servo"),
    (r"rtl/time/bdc_sync_", "sync_io"),
    (r"rtl/time/", "timebase"),
]

TYPES = ("line", "branch")


def unit_of(path):
    for pattern, unit in UNITS:
        if re.match(pattern, path):
            return unit
    return "other"


def read_design(path):
    names = set()
    with open(path, encoding="utf-8") as text:
        for line in text:
            line = line.split("//")[0].strip()
            if line and not line.startswith(("-", "+")):
                names.add(line)
    if not names:
        raise ValueError(f"{path}: no file named")
    return names


def read_points(data_path):
    """Count of every point of rtl/.

    The instances and parameter sets of one module share a point, which is covered
    when any of them reaches it.
    """
    points = collections.defaultdict(int)
    with open(data_path, encoding="utf-8", errors="replace") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{data_path}: not a coverage data file")
        for number, line in enumerate(data, 2):
            line = line.rstrip("\n")
            if not line:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise ValueError(f"{data_path}:{number}: cannot parse {line[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            if not all(name in fields for name in "fltn"):
                raise ValueError(f"{data_path}:{number}: point without file, line or type")
            if fields["t"] not in TYPES or not fields["f"].startswith("rtl/"):
                continue
            key = (fields["f"], int(fields["l"]), fields["t"], fields.get("o", ""), fields["n"])
            points[key] += int(match.group(2))
    return points


# one waiver a line: file pattern | regular expression on the point's source line | reason
def read_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split(" | ")]
            if len(parts) != 3 or not all(parts):
                raise ValueError(f"{path}:{number}: want 'file | pattern | reason'")
            waivers.append({"line": number, "file": parts[0], "pattern": re.compile(parts[1]),
                            "reason": parts[2], "points": 0})
    return waivers


def source_line(cache, path, line):
    if path not in cache:
        try:
            cache[path] = Path(path).read_text(encoding="utf-8").splitlines()
        except OSError:
            cache[path] = None
    lines = cache[path]
    if lines is None or not 0 < line <= len(lines):
        return None
    return lines[line - 1]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--tests", default="")
    parser.add_argument("--skipped", default="")
    parser.add_argument("--summary", required=True)
    parser.add_argument("--result", required=True)
    args = parser.parse_args()

    problems = []
    try:
        design = read_design(args.design)
        points = read_points(args.data)
        waivers = read_waivers(args.waivers)
    except (OSError, ValueError) as error:
        Path(args.result).write_text(f"fail coverage ({error})\n")
        print(error, file=sys.stderr)
        return 1
    if not points:
        problems.append("no point of rtl/ in the data")

    # waivers
    cache = {}
    counted = {}
    waived = []
    outside = collections.defaultdict(lambda: [0, 0])
    for key, count in sorted(points.items()):
        path, line, kind = key[0], key[1], key[2]
        if path not in design:
            outside[path][0] += count > 0
            outside[path][1] += 1
            continue
        text = source_line(cache, path, line)
        if text is None:
            problems.append(f"{path}:{line}: source line not found")
            continue
        waiver = next((w for w in waivers if fnmatch.fnmatch(path, w["file"])
                       and w["pattern"].search(text)), None)
        if waiver:
            waiver["points"] += 1
            waived.append((key, count, waiver))
        else:
            counted[key] = count
    for waiver in waivers:
        if not waiver["points"]:
            problems.append(f"waiver on line {waiver['line']} matches no point")
    for key, count, waiver in waived:
        if count:
            problems.append(f"{key[0]}:{key[1]} is waived on line {waiver['line']} "
                            f"but reached {count} times")

    # figures
    totals = {kind: [0, 0] for kind in TYPES}
    units = collections.defaultdict(lambda: {kind: [0, 0] for kind in TYPES})
    missed = collections.defaultdict(list)
    for key, count in counted.items():
        path, line, kind, comment, _ = key
        unit = unit_of(path)
        for figure in (totals[kind], units[unit][kind]):
            figure[0] += count > 0
            figure[1] += 1
        if not count:
            missed[unit].append(f"{path}:{line} {kind} {comment}")

    result = "pass"
    for kind in TYPES:
        hit, total = totals[kind]
        if not total:
            problems.append(f"no {kind} point counted")
        elif percent(hit, total) < args.target:
            problems.append(f"{kind} coverage {percent(hit, total):.1f} % under {args.target:g} %")
    if problems:
        result = "fail"

    out = []
    out.append(f"coverage of rtl/, target {args.target:g} % of lines and of branches")
    for kind in TYPES:
        hit, total = totals[kind]
        out.append(f"{kind:<8} {percent(hit, total):6.2f} %  {hit} of {total} points")
    out.append(f"waived   {len(waived)} points by {len(waivers)} waivers")
    out.append(f"design   the {len(design)} files of {args.design}")
    for path in sorted(outside):
        hit, total = outside[path]
        out.append(f"left out {path}, not in the design's file list "
                   f"({hit} of {total} points reached)")
    out.append(f"tests    {args.tests}")
    out.append(f"skipped  {args.skipped or 'none'}")
    out.append("")
    out.append(f"{'unit':<14} {'line %':>7} {'lines':>11} {'branch %':>9} {'branches':>11}")
    for unit in sorted(units):
        line_hit, line_total = units[unit]["line"]
        branch_hit, branch_total = units[unit]["branch"]
        out.append(f"{unit:<14} {percent(line_hit, line_total):7.2f} "
                   f"{line_hit:>5}/{line_total:<5} {percent(branch_hit, branch_total):9.2f} "
                   f"{branch_hit:>5}/{branch_total:<5}")
    out.append("")
    for problem in problems:
        out.append(f"problem: {problem}")
    out.append(f"result: {result}")
    out.append("")
    out.append("points never reached, by unit")
    for unit in sorted(missed):
        out.append(f"== {unit}")
        out.extend(sorted(missed[unit], key=lambda text: (text.split(":")[0],
                                                           int(text.split(":")[1].split()[0]))))
    out.append("")
    out.append("waived points")
    for key, count, waiver in waived:
        out.append(f"{key[0]}:{key[1]} {key[2]} {key[3]} count {count}: {waiver['reason']}")
    Path(args.summary).write_text("\n".join(out) + "\n")

    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    Path(args.result).write_text(
        f"{result} coverage line {line_figure:.1f} % branch {branch_figure:.1f} % "
        f"against {args.target:g} %\n")
    return 0 if result == "pass" else 1


if __name__ == "__main__":
    sys.exit(main())
