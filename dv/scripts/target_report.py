#!/usr/bin/env python3
"""Collect the target lines of test logs into a reStructuredText table."""

import argparse
import pathlib
import re
import sys

HEADER = re.compile(r"^test (\S+), seed (\d+), (\d+) slices")
TARGET = re.compile(r"^target (\S+) (\S+): measured (.*), requirement (.*),\s+(met|MISSED)$")
BUILDS = {"4": "small", "16": "large"}


def read_log(path):
    build = "?"
    rows = []
    for line in path.read_text(errors="replace").splitlines():
        header = HEADER.match(line)
        if header:
            build = BUILDS.get(header.group(3), header.group(3) + " slices")
        target = TARGET.match(line)
        if target:
            rows.append((target.group(1), target.group(4), target.group(3), build,
                         path.parent.name, target.group(5)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="*", help="test logs (default: build/test/*/log)")
    args = parser.parse_args()
    paths = [pathlib.Path(p) for p in args.logs] or sorted(pathlib.Path("build/test").glob("*/log"))
    rows = sorted(row for path in paths for row in read_log(path))
    if not rows:
        print("no target lines found", file=sys.stderr)
        return 1
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for cells in [("Target", "Requirement", "Measured", "Build", "Test", "Verdict")] + rows:
        print(f"   * - {cells[0]}")
        for cell in cells[1:]:
            print(f"     - {cell}")
    return 0 if all(row[5] == "met" for row in rows) else 2


if __name__ == "__main__":
    sys.exit(main())
