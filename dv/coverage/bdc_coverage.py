#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the cover points of the top-level testbench,
from the data files and logs of the runs of make test."""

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
    (r"rtl/ring/bdc_ring(_status)?\.sv$", "ring"),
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


def read_labels(path):
    """Names of the cover properties of the cover module, in file order."""
    text = Path(path).read_text(encoding="utf-8")
    names = list(dict.fromkeys(re.findall(r"(\w+)\s*:\s*cover\s+property", text)))
    if not names:
        raise ValueError(f"{path}: no cover property")
    return names


def read_status(result):
    try:
        words = Path(result).read_text(encoding="utf-8").split()
    except OSError:
        return "fail"
    return words[0] if words else "fail"


def user_hits(data_path):
    """Labels of the cover properties that one run reached."""
    hits = set()
    with open(data_path, "rb") as data:
        for line in data:
            if b"v_user" not in line:
                continue
            match = re.fullmatch(rb"C '(.*)' (\d+)\n?", line)
            if not match:
                raise ValueError(f"{data_path}: cannot parse {line[:80]!r}")
            fields = dict(item.partition(b"\x02")[::2] for item in match.group(1).split(b"\x01")[1:])
            if int(match.group(2)) > 0 and b"o" in fields and b".u_cover." in fields.get(b"h", b""):
                hits.add(fields[b"o"].decode())
    return hits


def log_hits(log_path):
    hits = set()
    with open(log_path, encoding="utf-8", errors="replace") as log:
        for line in log:
            if line.startswith("COVER "):
                hits.add(line.split()[1])
    return hits


def read_known(path):
    known = {}
    if path and Path(path).exists():
        for line in Path(path).read_text(encoding="utf-8").splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--runs", default="")
    parser.add_argument("--log-runs", default="")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--summary", required=True)
    parser.add_argument("--result", required=True)
    args = parser.parse_args()

    problems = []
    try:
        design = read_design(args.design)
        points = read_points(args.data)
        waivers = read_waivers(args.waivers)
        labels = read_labels(args.points)
        known = read_known(args.known)
    except (OSError, ValueError) as error:
        Path(args.result).write_text(f"fail coverage ({error})\n")
        print(error, file=sys.stderr)
        return 1
    if not points:
        problems.append("no point of rtl/ in the data")

    # runs: a passing Verilator run must have written its data; cover points count only
    # from passing runs, from the data of Verilator runs and the logs of the others
    hits = collections.defaultdict(list)
    run_lines = []
    data_runs = args.runs.split()
    log_runs = args.log_runs.split()
    for result in data_runs + log_runs:
        base = result[:-len(".result")]
        name = Path(base).name
        status = read_status(result)
        if result in data_runs:
            data = Path(base + ".dat")
            if not data.is_file() or not data.stat().st_size:
                if status == "pass":
                    problems.append(f"{name} passed without coverage data")
                run_lines.append(f"{status:<6} {name} (no data)")
                continue
            try:
                found = user_hits(data) if status == "pass" else set()
            except (OSError, ValueError) as error:
                problems.append(str(error))
                continue
        else:
            try:
                found = log_hits(base + ".log") if status == "pass" else set()
            except OSError as error:
                problems.append(f"{name}: {error}")
                continue
        run_lines.append(f"{status:<6} {name}" + ("" if status == "pass" else
                                                  " (its cover points are not counted)"))
        for label in found:
            hits[label].append(name)
    cover_lines = []
    cover_hit = 0
    cover_known = 0
    for label in labels:
        if hits[label]:
            cover_hit += 1
            cover_lines.append(f"hit    {label}: {len(hits[label])} runs, first {hits[label][0]}")
        elif f"cover_{label}" in known:
            cover_known += 1
            cover_lines.append(f"known  {label}: never hit, listed in {args.known}")
        else:
            problems.append(f"cover point {label} never hit")
            cover_lines.append(f"missed {label}: never hit")
    for label in sorted(set(hits) - set(labels)):
        problems.append(f"cover point {label} is not in {args.points}")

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
    out.append(f"runs     {len(data_runs)} with data, {len(log_runs)} by their logs only")
    out.append(f"cover    {cover_hit} of {len(labels)} points hit by a passing run, "
               f"{cover_known} listed as known misses")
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
    out.append("cover points")
    out.extend(cover_lines)
    out.append("")
    out.append("runs")
    out.extend(run_lines)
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
        f"against {args.target:g} %, cover points {cover_hit} of {len(labels)}\n")
    return 0 if result == "pass" else 1


if __name__ == "__main__":
    sys.exit(main())
