#!/usr/bin/env python3
"""Print the layout results of the units in build/pnr as an RST list-table."""

import argparse
import json
import re
import sys
from pathlib import Path


def read_pairs(path):
    pairs = {}
    if path.is_file():
        for line in path.read_text(encoding="utf-8").splitlines():
            words = line.split(None, 1)
            if len(words) == 2 and words[0] not in pairs:
                pairs[words[0]] = words[1]
    return pairs


def verdict(path):
    if not path.is_file():
        return "not run"
    word = path.read_text(encoding="utf-8").split(None, 1)
    return word[0].lower() if word else "not run"


def unit_row(build, run):
    synth = build / "synth" / run / "summary.txt"
    cells = "?"
    if synth.is_file():
        match = re.search(r"^cells\s+(\d+) \((\d+) registers\)", synth.read_text(encoding="utf-8"), re.M)
        if match:
            cells = f"{int(match.group(1)):,} ({int(match.group(2)):,})"

    flow = build / "pnr" / run / "layout" / "flow"
    area = "?"
    drc = "?"
    # The design area counts the macros, and the table gives the cells alone.
    for log in sorted(flow.glob("logs/asap7/*/*/6_report.log")):
        text = log.read_text(encoding="utf-8")
        match = re.findall(r"Design area (\d+) um\^2", text)
        macros = re.findall(r"^\s+Macro\s+\d+\s+([\d.]+)", text, re.M)
        if match:
            area = f"{int(match[-1]) - (float(macros[-1]) if macros else 0):,.0f}"
    for metrics in sorted(flow.glob("logs/asap7/*/*/5_2_route.json")):
        value = json.loads(metrics.read_text(encoding="utf-8")).get("detailedroute__route__drc_errors")
        if value is not None:
            drc = f"{value:,}"

    figures = read_pairs(flow / "signoff" / "signoff.txt")

    def slack(key):
        return figures.get(key, "?")

    return [
        f"``{run}``",
        cells,
        area,
        f"{slack('setup_slack_WC')} / {slack('hold_slack_WC')}",
        f"{slack('setup_slack_BC')} / {slack('hold_slack_BC')}",
        drc,
        figures.get("unrouted_nets", "?"),
        verdict(build / "pnr" / run / "equivalence" / "result"),
        verdict(build / "pnr" / run / "gate" / "result"),
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("runs", nargs="+")
    arguments = parser.parse_args()

    header = ["Unit", "Cells (registers)", "Cell area um²", "WC setup / hold ps",
              "BC setup / hold ps", "DRC", "Unrouted", "Equivalence", "Reset"]
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + [unit_row(Path(arguments.build), run) for run in arguments.runs]:
        lines.append(f"   * - {row[0]}")
        lines.extend(f"     - {cell}" for cell in row[1:])
    sys.stdout.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
