#!/usr/bin/env python3
"""Summarize one gatesyn run of tools/synth.tcl and judge it."""

import argparse
import re
import sys
from pathlib import Path

RESULT_NOTE = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)$")
MET = re.compile(r"is met with (-?[\d.]+) ps to spare")
MISSED = re.compile(r"(?:is missed|misses it|missed) by (-?[\d.]+) ps")
PATH_HEAD = re.compile(r"^Path from (\S+) to (\S+): starts at ([-\d.]+), arrives at ([-\d.]+), "
                       r"is needed at ([-\d.]+), slack ([-\d.]+)")


def read(path):
    try:
        return Path(path).read_text(encoding="utf-8")
    except OSError:
        return None


def field(text, name):
    match = re.search(r"^" + re.escape(name) + r" (\S+)", text or "", re.MULTILINE)
    return match.group(1) if match else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="output folder of the run")
    parser.add_argument("--name", required=True, help="name of the run, for the summary")
    parser.add_argument("--top", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--period", type=float, required=True, help="clock period in ps")
    arguments = parser.parse_args()

    folder = Path(arguments.dir)
    problems = []
    lines = [f"synthesis {arguments.name}: {arguments.top}"
             + (f" {arguments.params}" if arguments.params else "")]

    log = read(folder / "gatesyn.log")
    note = None
    for line in (log or "").splitlines():
        match = RESULT_NOTE.search(line)
        if match:
            note = match
    if log is None:
        problems.append("no gatesyn.log")
    elif note is None:
        problems.append("the log has no result note (FLOW-040)")
    if log is not None and "[FLOW-042]" in log:
        problems.append("the clock is out of reach (FLOW-042)")

    results = read(folder / "results.txt")
    if results is None or field(results, "cells") is None:
        problems.append("no results.txt")

    # cells and area
    if note:
        cells, registers, area, verdict = note.groups()
        lines.append(f"cells          {cells} ({registers} registers)")
        lines.append(f"area           {float(area):.1f} um2")
    else:
        verdict = ""
    macros = read(folder / "macros.txt")
    if macros is None:
        problems.append("no macros.txt")
    else:
        counts = {}
        for name in macros.split():
            counts[name] = counts.get(name, 0) + 1
        listed = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
        lines.append(f"macros         {listed or 'none'}")

    # setup slack at the slow corner
    estimate_slack = None
    if note:
        met = MET.search(verdict)
        missed = MISSED.search(verdict)
        if met:
            estimate_slack = float(met.group(1))
        elif missed:
            estimate_slack = -float(missed.group(1))
        elif "no timed path has logic" in verdict:
            estimate_slack = float(field(read(folder / "wns.txt"), "wns") or "nan")
        else:
            problems.append(f"the result note gives no slack: {verdict}")
    if estimate_slack is not None:
        lines.append(f"setup slack    {estimate_slack:.0f} ps at {arguments.period:.0f} ps, "
                     "slow corner, estimate of the layout")
        if not estimate_slack >= 0:
            problems.append(f"negative setup slack {estimate_slack:.0f} ps")
    match = re.search(r"^worst slack (\S+)", results or "", re.MULTILINE)
    ideal_slack = match.group(1) if match else None
    if ideal_slack is None:
        problems.append("results.txt has no worst slack")
    else:
        lines.append(f"netlist slack  {ideal_slack} ps, ideal clock and no repair, for reference")

    # latches
    latches = read(folder / "latches.txt")
    if latches is None:
        problems.append("no latches.txt")
    else:
        latch_names = latches.split()
        lines.append(f"latches        {len(latch_names)}")
        if latch_names:
            problems.append(f"{len(latch_names)} latches, such as {latch_names[0]}")

    # worst paths by the estimate
    estimate = read(folder / "estimate.txt")
    paths = []
    for line in (estimate or "").splitlines():
        match = PATH_HEAD.match(line)
        if match:
            start, end, _, arrival, needed, slack = match.groups()
            paths.append((float(slack), start, end, float(arrival), float(needed)))
    if estimate is None:
        problems.append("no estimate.txt")
    elif not paths and note and "no timed path has logic" not in verdict:
        problems.append("estimate.txt lists no path")
    lines.append("worst paths    slack ps, start -> end")
    for slack, start, end, _, _ in sorted(paths)[:8]:
        lines.append(f"  {slack:8.1f}  {start} -> {end}")

    if not (folder / "netlist.v").is_file():
        problems.append("no netlist.v")

    for problem in problems:
        lines.append(f"FAIL {problem}")
    text = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(text, encoding="utf-8")
    sys.stdout.write(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
