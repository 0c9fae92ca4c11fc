#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table and run them against their tests."""

import argparse
import concurrent.futures
import csv
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/bdc_mutants.csv"
SEED_FILE = ROOT / "dv/mutants/bdc_mutants.seed"
WAIVERS = ROOT / "dv/mutants/bdc_mutant_waivers.txt"
REMOVED = ROOT / "dv/mutants/bdc_mutants_removed.csv"
WORK = ROOT / "build/mutants"
HEADER_NOTE = ("# Deliberate test bugs: each row is a one-line fault that is applied to a copy "
               "of the RTL, never to the product, and must be caught by the named test.")
FIELDS = ["id", "unit", "file", "line", "old", "new", "kind", "test"]
COPIED = ["Makefile", "rtl", "dv", "tools", "syn"]

# unit name to the RTL files that belong to it
UNIT_FILES = {
    "common": ["rtl/common/*.sv"],
    "timebase": [
        "rtl/time/bdc_time*.sv",
        "rtl/time/bdc_gmii_counter.sv",
        "rtl/time/bdc_count_to_time.sv",
    ],
    "image_mem": ["rtl/ring/bdc_image_mem.sv", "rtl/ring/bdc_image_banks.sv"],
    "return_proc": ["rtl/ring/bdc_return_*.sv"],
    "tag_tracker": ["rtl/ring/bdc_tag_*.sv"],
    "sync_io": [
        "rtl/time/bdc_sync_io.sv",
        "rtl/time/bdc_sync_pulse.sv",
        "rtl/time/bdc_sync_latch.sv",
    ],
}


def unit_files(unit):
    patterns = UNIT_FILES.get(unit, [f"rtl/*/bdc_{unit}.sv", f"rtl/*/bdc_{unit}_*.sv"])
    files = set()
    for pattern in patterns:
        files.update(p.relative_to(ROOT).as_posix() for p in ROOT.glob(pattern))
    return sorted(files)


# operators, tried in a fixed order that rotates with the row id
def _replace_first(pattern, replacement):
    regex = re.compile(pattern)

    def apply(code):
        match = regex.search(code)
        if not match:
            return None
        new = replacement(match) if callable(replacement) else match.expand(replacement)
        return code[:match.start()] + new + code[match.end():]
    return apply


def _index_off_by_one(match):
    value = int(match.group(1))
    return f"[{value - 1 if value > 0 else value + 1}]"


OPERATORS = [
    ("eq-to-ne", _replace_first(r"==", "!=")),
    ("ne-to-eq", _replace_first(r"!=", "==")),
    ("lt-to-le", _replace_first(r"(?<![<\s])\s<\s(?![<=])", " <= ")),
    ("gt-to-ge", _replace_first(r"(?<![-=>])\s>\s(?![>=])", " >= ")),
    ("and-to-or", _replace_first(r"&&", "||")),
    ("or-to-and", _replace_first(r"\|\|", "&&")),
    ("plus-to-minus", _replace_first(r"(?<![+\[])\s\+\s(?![+:])", " - ")),
    ("minus-to-plus", _replace_first(r"(?<![-\[])\s-\s(?![-:>])", " + ")),
    ("one-to-zero", _replace_first(r"1'b1", "1'b0")),
    ("zero-to-one", _replace_first(r"1'b0", "1'b1")),
    ("index-off-by-one", _replace_first(r"\[(\d+)\]", _index_off_by_one)),
    ("drop-negation", _replace_first(r"!(?!=)(?=[\w(])", "")),
    ("drop-inversion", _replace_first(r"~(?=[\w(])", "")),
    ("swap-if-else", _replace_first(r"\bif \((.*)\)", lambda m: f"if (!({m.group(1)}))")),
]

DECLARATION = re.compile(
    r"^\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|parameter|"
    r"localparam|typedef|import|genvar|function|endfunction|task|endtask|begin|end\b|"
    r"end else begin|endcase|endgenerate|generate|always|initial|default:\s*;|\)|\);)")
TYPED_DECLARATION = re.compile(r"^\s*[\w:]+\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*;\s*$")
NONBLOCKING = re.compile(r"^(\s*[\w\.\[\]:+\-\s']+?\s*<=)(.*)$")
ASSIGN = re.compile(r"^(\s*assign\s+[\w\.\[\]:+\-\s']+?\s*=)(.*)$")
BLOCKING = re.compile(r"^(\s*[\w\.\[\]:+\-']+\s*=)(?!=)(.*)$")
CONTROL_WORDS = re.compile(r"\b(if|case|unique|priority)\b|\?|^\s*[\w']+\s*:|"
                           r"\b\w*(valid|ready|enable|state|push|pop|full|empty|flush|issue|"
                           r"direct|store|unload|bypass|write|read)\w*\s*(<=|=)")


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def candidate_lines(path):
    """Yield (number, text, kind) for lines that simulation runs and that are not assertions."""
    lines = (ROOT / path).read_text().splitlines()
    stack = []
    in_assertion = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append(name == "SYNTHESIS")
            elif word == "elsif":
                stack[-1] = name == "SYNTHESIS"
            elif word == "else":
                pass
            elif stack:
                stack.pop()
            continue
        if any(stack):
            continue
        code, _ = split_comment(text)
        if not code.strip():
            continue
        if re.search(r"\b(assert|assume|cover|property|sequence)\b|\$(error|fatal|warning)", code):
            in_assertion = not code.rstrip().endswith(";")
            continue
        if in_assertion:
            in_assertion = not code.rstrip().endswith(";")
            continue
        if DECLARATION.match(code) and not re.search(r"\bif\b", code):
            continue
        if TYPED_DECLARATION.match(code):
            continue
        kind = "control" if CONTROL_WORDS.search(code) else "data"
        yield number, text, kind


def mutable_part(code):
    """Split a line into the part left alone (a target) and the expression to mutate."""
    for regex in (NONBLOCKING, ASSIGN, BLOCKING):
        match = regex.match(code)
        if match and not re.match(r"^\s*(if|else|case)\b", code):
            return match.group(1), match.group(2)
    return "", code


def mutate(text, rotation):
    code, comment = split_comment(text)
    head, body = mutable_part(code)
    count = len(OPERATORS)
    for step in range(count):
        name, operator = OPERATORS[(rotation + step) % count]
        result = operator(body)
        if result is not None and result != body:
            return name, head + result + comment
    return None, None


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(HEADER_NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuf(items, count):
    if count <= 0 or not items:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as handle:
        handle.write("\n".join(items) + "\n")
        name = handle.name
    try:
        output = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={SEED_FILE}", name],
            check=True, capture_output=True, text=True).stdout
    finally:
        os.unlink(name)
    return [line for line in output.splitlines() if line]


def test_for(path, choices):
    base = Path(path).name
    for choice in choices:
        if "=" in choice:
            pattern, test = choice.split("=", 1)
            if fnmatch.fnmatch(base, pattern):
                return test
    plain = [choice for choice in choices if "=" not in choice]
    if plain:
        return plain[0]
    sys.exit(f"no test given for {path}")


def draw(arguments):
    rows = read_table()
    removed = list(csv.DictReader(
        line for line in REMOVED.open() if not line.startswith("#"))) if REMOVED.exists() else []
    # a line drawn before, kept or removed, is never drawn again
    used = {(row["file"], row["old"]) for row in rows + removed}
    pools = {"control": [], "data": []}
    for path in unit_files(arguments.unit):
        for number, text, kind in candidate_lines(path):
            if (path, text.strip()) not in used and mutate(text, 0)[0] is not None:
                pools[kind].append(f"{path}:{number}")
    if not pools["control"] and not pools["data"]:
        sys.exit(f"unit {arguments.unit} has no candidate lines")

    control_count = min((arguments.count + 1) // 2, len(pools["control"]))
    data_count = min(arguments.count - control_count, len(pools["data"]))
    control_count = min(arguments.count - data_count, len(pools["control"]))
    drawn = [(entry, "control") for entry in shuf(pools["control"], control_count)]
    drawn += [(entry, "data") for entry in shuf(pools["data"], data_count)]

    next_id = 1 + max((int(row["id"]) for row in rows + removed), default=0)
    for entry, kind in drawn:
        path, number = entry.rsplit(":", 1)
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        _, new = mutate(text, next_id)
        rows.append({"id": next_id, "unit": arguments.unit, "file": path, "line": number,
                     "old": text.strip(), "new": new.strip(), "kind": kind,
                     "test": test_for(path, arguments.test)})
        print(f"{next_id}: {path}:{number} {kind}")
        next_id += 1
    write_table(rows)


def run_one(row, jobs, work):
    identifier = row["id"]
    folder = work / str(identifier)
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, folder / name)
        else:
            shutil.copy2(source, folder / name)

    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = locate(lines, row)
    if number is None:
        return "line-gone", "the line no longer matches the table"
    moved = "" if number == int(row["line"]) - 1 else f" (line moved to {number + 1})"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    # The four-state simulator compiles in seconds, so each row runs there first and goes
    # to Verilator only if it survives. A row is killed when its test fails under either.
    log = folder / "run.log"
    test = row["test"]
    if make(folder, log, "sim4-check", f"TEST={test}") != 0:
        return "no-build", "the mutant does not compile" + moved
    if make(folder, log, "test", f"TEST={test}", "SIMS=sim4") != 0:
        return "killed", f"{test} failed under the four-state simulator" + moved
    make(folder, log, "test", f"TEST={test}", "SIMS=verilator", f"JOBS={jobs}")
    if not list((folder / "build/test").glob("*/verilator/built")):
        return "no-build", "the mutant does not compile under Verilator" + moved
    if not verilator_passed(folder, test):
        return "killed", f"{test} failed under Verilator" + moved
    return "survived", f"{test} passed under both simulators" + moved


def run_kept(row, jobs, work):
    """Runs one row, then removes its copy but for the run log, because a copy with its
    simulator builds takes hundreds of megabytes."""
    try:
        return run_one(row, jobs, work)
    finally:
        folder = work / str(row["id"])
        for path in folder.iterdir() if folder.is_dir() else []:
            if path.name == "run.log":
                continue
            if path.is_dir() and not path.is_symlink():
                shutil.rmtree(path, ignore_errors=True)
            else:
                path.unlink(missing_ok=True)


def make(folder, log, *goals):
    with log.open("a") as handle:
        return subprocess.run(["make", "--no-print-directory", *goals, "BUILD=build",
                               "TEST_COVERAGE="],
                              cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                              check=False).returncode


def verilator_passed(folder, test):
    results = list((folder / "build/test").glob(f"{test}.verilator.*.result"))
    return bool(results) and all(path.read_text().split()[0] == "pass" for path in results)


def locate(lines, row):
    """Index of the drawn line: its recorded number, or, where edits have moved it, the line
    of the same text that has the same rank among the lines of that text as the drawn line
    had in the file as it was committed with the row, or else the nearest such line."""
    number = int(row["line"]) - 1
    old = row["old"]
    if number < len(lines) and lines[number].strip() == old:
        return number
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return None
    drawn = drawn_lines(row)
    if drawn is not None and number < len(drawn) and drawn[number].strip() == old:
        ranks = [index for index, text in enumerate(drawn) if text.strip() == old]
        if len(ranks) == len(matches):
            return matches[ranks.index(number)]
    return min(matches, key=lambda index: abs(index - number))


def drawn_lines(row):
    """The row's file as it was in the commit that added the row, or None."""
    try:
        commits = subprocess.run(
            ["git", "log", "--format=%H", "-S", f"\n{row['id']},{row['unit']},{row['file']},",
             "--pickaxe-regex", "--", str(TABLE.relative_to(ROOT))],
            cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
        if not commits:
            return None
        text = subprocess.run(["git", "show", f"{commits[-1]}:{row['file']}"], cwd=ROOT,
                              capture_output=True, text=True, check=True).stdout
    except (subprocess.CalledProcessError, OSError):
        return None
    return text.splitlines()


def read_waivers():
    waivers = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                identifier, reason = (line.split(None, 1) + [""])[:2]
                waivers[identifier] = reason
    return waivers


def run(arguments):
    rows = read_table()
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    units = arguments.units.split() if arguments.units is not None else None
    if units is not None:
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        if units == []:
            print("no unit has passing tests yet, so no mutant runs")
            print("0 passed, 0 failed")
            return 0
        print("no mutant rows match")
        print("0 passed, 1 failed")
        return 1

    waivers = read_waivers()
    workers = max(1, arguments.jobs // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(lambda row: run_kept(row, 2, arguments.work.resolve()), rows))

    passed = failed = 0
    lines = []
    for row, (status, detail) in zip(rows, results):
        if status == "survived" and row["id"] in waivers:
            status = "waived"
            detail = waivers[row["id"]]
        print(f"{status:9} {row['id']:>3} {row['unit']:12} {row['file']}:{row['line']} {detail}")
        verdict = "pass" if status in ("killed", "waived") else "fail"
        lines.append(f"{verdict} mutant-{row['id']} {status}: {detail}\n")
        if status in ("killed", "waived"):
            passed += 1
        else:
            failed += 1
    if arguments.result:
        arguments.result.write_text("".join(lines))
    print(f"mutants: {passed} killed or waived, {failed} survived, did not build or lost their line")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="append rows for one unit")
    drawing.add_argument("unit")
    drawing.add_argument("count", type=int)
    drawing.add_argument("--test", action="append", required=True,
                         help="TEST, or FILE_PATTERN=TEST for the files it matches")
    running = commands.add_parser("run", help="apply rows to copies and run their tests")
    running.add_argument("ids", nargs="*")
    running.add_argument("--units", help="only rows of these units, separated by spaces")
    running.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    running.add_argument("--work", type=Path, default=WORK, help="folder for the copies")
    running.add_argument("--result", type=Path,
                         help="file for one line per row: pass or fail, the row and its outcome")
    listing = commands.add_parser("ids", help="print the row ids of some units")
    listing.add_argument("--units", required=True, help="unit names separated by spaces")
    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    if arguments.command == "ids":
        units = arguments.units.split()
        print(" ".join(row["id"] for row in read_table() if row["unit"] in units))
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
