#!/usr/bin/env python3
"""Judge a finished layout: routing, router DRC and timing at both corners."""

import argparse
import json
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def read_figures(path):
    figures = {}
    extra = {}
    for line in path.read_text(encoding="utf-8").splitlines():
        words = line.split(None, 1)
        if len(words) == 2:
            if words[0] in figures:
                extra.setdefault(words[0], []).append(words[1])
            else:
                figures[words[0]] = words[1]
    return figures, extra


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow", required=True, help="WORK_HOME of the flow")
    parser.add_argument("--top", required=True)
    parser.add_argument("--variant", required=True)
    parser.add_argument("--out", required=True)
    arguments = parser.parse_args()

    flow = Path(arguments.flow)
    stem = Path("asap7") / arguments.top / arguments.variant
    reports = flow / "reports" / stem
    logs = flow / "logs" / stem
    results = flow / "results" / stem
    problems = []
    lines = [f"layout {arguments.variant}: {arguments.top}"]

    # sign-off figures
    signoff = flow / "signoff" / "signoff.txt"
    figures, extra = read_figures(signoff) if signoff.is_file() else ({}, {})
    if not figures:
        problems.append(f"no sign-off figures in {signoff}")

    def number(key):
        try:
            return float(figures[key])
        except (KeyError, ValueError):
            problems.append(f"the sign-off figures lack {key}")
            return None

    instances = number("instances")
    utilization = number("core_utilization")
    if instances is not None:
        lines.append(f"instances      {instances:.0f} (fill and tap cells included), "
                     f"core utilization {utilization}%")

    # routing
    nets = number("signal_nets")
    unrouted = number("unrouted_nets")
    if unrouted is not None:
        lines.append(f"routing        {unrouted:.0f} of {nets:.0f} signal nets unrouted")
        if unrouted > 0:
            names = ", ".join([figures.get("unrouted_net", "")] + extra.get("unrouted_net", []))
            problems.append(f"{unrouted:.0f} nets are not routed, such as {names}")

    # router DRC
    route_metrics = logs / "5_2_route.json"
    drc_report = reports / "5_route_drc.rpt"
    if not route_metrics.is_file() or not drc_report.is_file():
        problems.append("the router left no DRC report or metrics")
    else:
        metrics = json.loads(route_metrics.read_text(encoding="utf-8"))
        errors = metrics.get("detailedroute__route__drc_errors")
        marked = sum(1 for line in drc_report.read_text(encoding="utf-8").splitlines()
                     if line.startswith("violation type"))
        if errors is None:
            problems.append("the route metrics give no DRC count")
        else:
            lines.append(f"router DRC     {errors} violations, {marked} in the report")
            if errors != 0 or marked != 0:
                problems.append(f"{max(errors, marked)} router DRC violations")

    # timing
    for corner in CORNERS:
        setup = number(f"setup_slack_{corner}")
        hold = number(f"hold_slack_{corner}")
        if setup is None or hold is None:
            continue
        lines.append(f"{corner} corner      setup slack {setup:.1f} ps, hold slack {hold:.1f} ps")
        if setup < 0:
            problems.append(f"negative setup slack at {corner}: {setup:.1f} ps")
        if hold < 0:
            problems.append(f"negative hold slack at {corner}: {hold:.1f} ps")

    if not (results / "6_final.v").is_file():
        problems.append("no routed netlist 6_final.v")

    for problem in problems:
        lines.append(f"FAIL {problem}")
    text = "\n".join(lines) + "\n"
    Path(arguments.out).write_text(text, encoding="utf-8")
    sys.stdout.write(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
