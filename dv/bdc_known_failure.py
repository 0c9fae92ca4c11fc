#!/usr/bin/env python3
"""Tells whether a failing run is the recorded failure of a row of the known-failure list.

A row is "TEST SIMULATOR SEED /REGEX/ REASON". The run counts as known only when its log
has at least one failure line and every failure line matches REGEX, so that a listed test
that fails in another way still fails. A row "cover_NAME REASON" lists a cover point
that no passing run hits, which the coverage report reads."""

import re
import sys
from pathlib import Path

SUMMARY = re.compile(r"^FAIL \S+ test \S+ seed \d+:")


def split_row(line):
    fields = line.split(None, 3)
    if len(fields) < 4 or not fields[3].startswith("/"):
        return None
    rest = fields[3]
    end = 1
    while end < len(rest):
        if rest[end] == "\\":
            end += 2
            continue
        if rest[end] == "/":
            break
        end += 1
    if end >= len(rest):
        return None
    pattern = rest[1:end].replace("\\/", "/")
    return fields[0], fields[1], fields[2], pattern, rest[end + 1:].strip()


def read_rows(path):
    rows = []
    for number, line in enumerate(Path(path).read_text(encoding="utf-8").splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.startswith("cover_"):
            continue
        row = split_row(line)
        if row is None:
            raise ValueError(f"{path}:{number}: not TEST SIMULATOR SEED /REGEX/ REASON")
        rows.append(row)
    return rows


def failure_lines(log, error_pattern):
    error = re.compile(error_pattern)
    lines = []
    for line in Path(log).read_text(encoding="utf-8", errors="replace").splitlines():
        if SUMMARY.match(line):
            continue
        if line.startswith("FAIL") or error.search(line):
            lines.append(line)
    return lines


def main():
    if len(sys.argv) != 7:
        print("usage: bdc_known_failure.py LIST TEST SIMULATOR SEED LOG ERROR_PATTERN",
              file=sys.stderr)
        return 2
    listing, test, sim, seed, log, error_pattern = sys.argv[1:]
    try:
        rows = read_rows(listing)
        lines = failure_lines(log, error_pattern)
    except (OSError, ValueError, re.error) as problem:
        print(problem, file=sys.stderr)
        return 2
    for name, row_sim, row_seed, pattern, _ in rows:
        if (name, row_sim, row_seed) != (test, sim, seed):
            continue
        recorded = re.compile(pattern)
        other = [line for line in lines if not recorded.search(line)]
        if lines and not other:
            return 0
        for line in other[:5]:
            print(f"not the recorded failure: {line}")
        return 1
    return 1


if __name__ == "__main__":
    sys.exit(main())
