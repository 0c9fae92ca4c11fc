#!/usr/bin/env python3
"""Apply each deliberate test bug of the checker table to a copy of the tree and run its test."""

import argparse
import concurrent.futures
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/bdc_checker_bugs.csv"
KNOWN = ROOT / "dv/known_failures.txt"
COPIED = ["Makefile", "rtl", "dv", "tools", "syn"]


def read_table():
    with TABLE.open(newline="") as text:
        lines = [line for line in text if not line.startswith("#")]
    return list(csv.DictReader(lines))


def known_tests():
    names = set()
    for line in KNOWN.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            names.add(line.split()[0])
    return names


def make(folder, log, *goals):
    with log.open("a") as handle:
        return subprocess.run(["make", "--no-print-directory", *goals, "BUILD=build",
                               "TEST_COVERAGE="], cwd=folder, stdout=handle,
                              stderr=subprocess.STDOUT, check=False).returncode


def run_one(row, sim, work):
    folder = work / row["id"]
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
    matches = [i for i, line in enumerate(lines) if line.strip() == row["old"].strip()]
    if len(matches) != 1:
        return "no-line", f"{len(matches)} lines match the old text"
    number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    log = folder / "run.log"
    test = row["test"]
    if sim == "sim4" and make(folder, log, "sim4-check", f"TEST={test}") != 0:
        return "no-build", "the copy does not compile"
    make(folder, log, "test", f"TEST={test}", f"SIMS={sim}", "JOBS=1")
    results = sorted((folder / "build/test").glob(f"{test}.{sim}.*.result"))
    if not results:
        return "no-build", "no result"
    failing = []
    for result in results:
        status = result.read_text().split()[0]
        if status != "pass":
            run_log = result.with_suffix(".log")
            first = next((line.strip() for line in run_log.read_text(errors="replace")
                          .splitlines() if line.startswith(("FAIL", "ERROR", "%Error"))
                          or "failed" in line.lower()), "no failure line")
            failing.append(f"{result.stem}: {first[:200]}")
    if failing:
        return "caught", "; ".join(failing)
    return "missed", f"{test} passed under {sim}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="rows to run, all when none is given")
    parser.add_argument("--sim", default="sim4", choices=["sim4", "verilator"])
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--work", default=str(ROOT / "build/checker_bugs"))
    arguments = parser.parse_args()

    rows = [row for row in read_table() if not arguments.ids or row["id"] in arguments.ids]
    known = known_tests()
    work = Path(arguments.work)
    work.mkdir(parents=True, exist_ok=True)
    outcomes = {}
    runnable = []
    for row in rows:
        if row["test"] in known:
            outcomes[row["id"]] = ("no-verdict", f"{row['test']} is a known failure")
        else:
            runnable.append(row)
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_one, row, arguments.sim, work): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            outcomes[futures[future]["id"]] = future.result()
    missed = 0
    for row in rows:
        status, note = outcomes[row["id"]]
        missed += status != "caught"
        print(f"{status:<10} {row['id']} {row['checker']:<7} {row['test']}: {note}")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
