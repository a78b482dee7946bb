#!/usr/bin/env python3
"""Line and branch figures of the RTL and the plan's cover points, from the merged coverage data."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY_LINE = re.compile(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
KINDS = ("line", "branch")


class CoverageError(Exception):
    pass


def read_database(path):
    """Yield (fields, count) for every point of one database."""
    with open(path, encoding="utf-8", errors="strict") as database:
        first = database.readline().rstrip("\n")
        if first != HEADER:
            raise CoverageError(f"{path}: first line is not '{HEADER}'")
        for number, text in enumerate(database, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = POINT_LINE.match(text)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line: {text[:120]!r}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                name, separator, value = item.partition("\x02")
                if not separator:
                    raise CoverageError(f"{path}:{number}: unparsed field {item!r}")
                fields[name] = value
            for name in ("t", "f", "l"):
                if name not in fields:
                    raise CoverageError(f"{path}:{number}: point without '{name}'")
            yield fields, int(match.group(2))


def check_database(path):
    """Refuse a database with a line that verilator_coverage would skip."""
    with open(path, encoding="utf-8", errors="strict") as database:
        if database.readline().rstrip("\n") != HEADER:
            raise CoverageError(f"{path}: first line is not '{HEADER}'")
        for number, text in enumerate(database, start=2):
            if text.strip() and not POINT_LINE.match(text.rstrip("\n")):
                raise CoverageError(f"{path}:{number}: unparsed line: {text[:120]!r}")


def run_tool(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise CoverageError(
            f"{' '.join(command[:3])} ... exited with {result.returncode}:\n{result.stdout}{result.stderr}"
        )
    return result.stdout


def parse_summary(text):
    figures = {}
    for line in text.splitlines():
        match = SUMMARY_LINE.match(line)
        if match:
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in KINDS:
        if kind not in figures:
            raise CoverageError(f"no '{kind}' figure in the summary of verilator_coverage")
    return figures


def parse_line_range(text):
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", text)
    if not match:
        return None
    first = int(match.group(1))
    last = int(match.group(2) or first)
    return (first, last) if first <= last else None


def read_exclusions(path, rtl_files):
    exclusions = []
    errors = []
    with open(path, encoding="utf-8") as table:
        rows = [line.rstrip("\n") for line in table]
    header_seen = False
    for number, row in enumerate(rows, start=1):
        if not row.strip() or row.startswith("#"):
            continue
        fields = row.split("\t")
        if not header_seen:
            if fields != ["file", "lines", "kind", "reason"]:
                errors.append(f"{path}:{number}: header must be file, lines, kind, reason")
            header_seen = True
            continue
        if len(fields) != 4:
            errors.append(f"{path}:{number}: four tab-separated fields expected")
            continue
        file, lines, kind, reason = (field.strip() for field in fields)
        span = parse_line_range(lines)
        if file not in rtl_files:
            errors.append(f"{path}:{number}: {file} is not an RTL file")
        if span is None:
            errors.append(f"{path}:{number}: '{lines}' is not a line or a range")
        if kind not in ("line", "branch", "all"):
            errors.append(f"{path}:{number}: kind must be line, branch or all")
        if len(reason.split()) < 3:
            errors.append(f"{path}:{number}: every exclusion needs a written reason")
        exclusions.append({"row": number, "file": file, "span": span, "kind": kind,
                           "reason": reason, "points": 0})
    if not header_seen:
        errors.append(f"{path}: no header line")
    return exclusions, errors


def excluded_by(exclusions, file, line, kind):
    for exclusion in exclusions:
        span = exclusion["span"]
        if (exclusion["file"] == file and span and span[0] <= line <= span[1]
                and exclusion["kind"] in (kind, "all")):
            return exclusion
    return None


def read_cover_points(path):
    """Rows of (line number, requirement, cover point, measures)."""
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, row in enumerate(table, start=1):
            row = row.rstrip("\n")
            if not row.strip() or row.startswith("#"):
                continue
            fields = [field.strip() for field in row.split("\t")]
            if fields == ["requirement", "cover point", "measure"]:
                continue
            if len(fields) != 3:
                raise CoverageError(f"{path}:{number}: three tab-separated fields expected")
            measures = [name for name in fields[2].split() if name != "-"]
            rows.append((number, fields[0], fields[1], measures))
    if not rows:
        raise CoverageError(f"{path}: no cover points")
    return rows


def read_cover_exclusions(path, points):
    """Unhit cover points that are accepted, each with its reason."""
    exclusions = {}
    errors = []
    header_seen = False
    with open(path, encoding="utf-8") as table:
        for number, row in enumerate(table, start=1):
            row = row.rstrip("\n")
            if not row.strip() or row.startswith("#"):
                continue
            fields = [field.strip() for field in row.split("\t")]
            if not header_seen:
                if fields != ["cover point", "reason"]:
                    errors.append(f"{path}:{number}: header must be cover point, reason")
                header_seen = True
                continue
            if len(fields) != 2:
                errors.append(f"{path}:{number}: two tab-separated fields expected")
                continue
            point, reason = fields
            if point not in points:
                errors.append(f"{path}:{number}: '{point}' is not a cover point of the plan")
            if len(reason.split()) < 3:
                errors.append(f"{path}:{number}: every exclusion needs a written reason")
            exclusions[point] = {"row": number, "reason": reason}
    if not header_seen:
        errors.append(f"{path}: no header line")
    return exclusions, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    if not total:
        return f"{'-':>18}"
    return f"{hit:>6}/{total:<6} {percent(hit, total):5.1f}%"


def source_text(file, line, cache):
    if file not in cache:
        with open(file, encoding="utf-8", errors="replace") as source:
            cache[file] = source.read().splitlines()
    lines = cache[file]
    return lines[line - 1].strip() if 0 < line <= len(lines) else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--cover-exclusions", required=True)
    parser.add_argument("--rtl", nargs="+", required=True)
    parser.add_argument("--databases", nargs="*", default=[])
    parser.add_argument("--tool", default="verilator_coverage")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    report = []
    failures = []

    def say(text=""):
        text = text.rstrip()
        report.append(text)
        print(text)

    rtl_files = sorted(os.path.normpath(file) for file in args.rtl)

    # databases
    if not args.databases:
        raise CoverageError("no test databases to merge")
    missing = [path for path in args.databases if not os.path.isfile(path) or os.path.getsize(path) == 0]
    for path in missing:
        failures.append(f"database missing or empty: {path}")
    present = [path for path in args.databases if path not in missing]
    if not present:
        raise CoverageError("every test database is missing")
    for path in present:
        check_database(path)
    merged = os.path.join(args.out, "merged.dat")
    run_tool([args.tool, "--write", merged] + present)

    # points by source location
    points = {}
    covergroups = defaultdict(dict)
    crosses = set()
    properties = {}
    for fields, count in read_database(merged):
        kind = fields["t"]
        if kind == "covergroup":
            # default, ignore and illegal bins do not count towards coverage
            if fields.get("bin_type"):
                continue
            bin_name = fields.get("bin", "")
            hierarchy = fields.get("h", "")
            owner = hierarchy[: -len(bin_name) - 1] if bin_name and hierarchy.endswith("." + bin_name) else hierarchy
            group, _, point = owner.rpartition(".")
            group = group.rpartition(".")[2].replace("__vlAnonCG_", "")
            name = f"{group}.{point}"
            bins = covergroups[name]
            bins[bin_name] = bins.get(bin_name, 0) + count
            if fields.get("cross"):
                crosses.add(name)
            continue
        if kind == "user":
            # cover properties, named by their checker module and label
            module = fields.get("page", "").partition("/")[2].split("__")[0]
            name = f"{module}.{fields.get('o', '')}"
            properties[name] = properties.get(name, 0) + count
            continue
        if kind not in KINDS:
            continue
        file = os.path.normpath(os.path.relpath(fields["f"]) if os.path.isabs(fields["f"]) else fields["f"])
        if file not in rtl_files:
            continue
        key = (file, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        module = fields.get("page", "").partition("/")[2].split("__")[0]
        if key not in points:
            points[key] = {"count": 0, "span": fields.get("S"), "module": module}
        points[key]["count"] += count

    if not points:
        raise CoverageError("the merged database holds no line or branch point of an RTL file")

    # exclusions
    exclusions, errors = read_exclusions(args.exclusions, rtl_files)
    failures.extend(errors)
    kept = {}
    for key, point in points.items():
        exclusion = excluded_by(exclusions, key[0], key[1], key[3])
        if exclusion:
            exclusion["points"] += 1
        else:
            kept[key] = point
    for exclusion in exclusions:
        if exclusion["span"] and exclusion["points"] == 0:
            failures.append(f"{args.exclusions}:{exclusion['row']}: exclusion matches no point")

    # RTL-only database, summarized and annotated by verilator_coverage
    rtl_database = os.path.join(args.out, "rtl.dat")
    with open(rtl_database, "w", encoding="utf-8") as out:
        out.write(HEADER + "\n")
        for (file, line, column, kind, comment), point in sorted(kept.items()):
            fields = [("t", kind), ("page", f"v_{kind}/{point['module']}"), ("f", file),
                      ("l", str(line)), ("n", column), ("o", comment)]
            if point["span"]:
                fields.append(("S", point["span"]))
            key = "".join(f"\x01{name}\x02{value}" for name, value in fields)
            out.write(f"C '{key}' {point['count']}\n")
    annotated = os.path.join(args.out, "annotated")
    summary_text = run_tool([args.tool, "--annotate", annotated, "--annotate-all", "--annotate-points",
                             "--annotate-min", "1", rtl_database])
    tool_figures = parse_summary(summary_text)
    annotation = re.search(r"lines with all attached points covered\s*:\s*([\d.]+%\s*\(\s*\d+/\d+\))",
                           summary_text)

    # per file
    totals = {kind: [0, 0] for kind in KINDS}
    per_file = {file: {kind: [0, 0] for kind in KINDS} for file in rtl_files}
    holes = defaultdict(list)
    for (file, line, column, kind, comment), point in kept.items():
        per_file[file][kind][1] += 1
        totals[kind][1] += 1
        if point["count"] > 0:
            per_file[file][kind][0] += 1
            totals[kind][0] += 1
        else:
            holes[file].append((line, kind, comment))

    for kind in KINDS:
        if tuple(totals[kind]) != tool_figures[kind]:
            failures.append(f"{kind} total {totals[kind]} differs from verilator_coverage {tool_figures[kind]}")

    excluded_count = defaultdict(int)
    for key in points:
        if key not in kept:
            excluded_count[key[0]] += 1

    say(f"{'RTL file':<28} {'line':>18} {'branch':>18} {'excluded':>9}")
    for file in rtl_files:
        figures = per_file[file]
        if not figures["line"][1] and not figures["branch"][1] and not excluded_count[file]:
            say(f"{file:<28} {'no points':>18}")
            continue
        say(f"{file:<28} {figure(*figures['line'])} {figure(*figures['branch'])} {excluded_count[file]:>9}")
    line_percent = percent(*totals["line"])
    branch_percent = percent(*totals["branch"])
    say(f"{'total':<28} {figure(*totals['line'])} {figure(*totals['branch'])} {sum(excluded_count.values()):>9}")
    if annotation:
        say(f"source lines with every point covered: {annotation.group(1)}")
    say(f"annotated sources: {annotated}")

    # holes, largest first
    cache = {}
    with open(os.path.join(args.out, "holes.txt"), "w", encoding="utf-8") as out:
        for file in sorted(holes, key=lambda name: -len(holes[name])):
            out.write(f"{file}: {len(holes[file])} never reached\n")
            for line, kind, comment in sorted(holes[file]):
                out.write(f"  {line:>5} {kind:<6} {comment:<10} {source_text(file, line, cache)}\n")
    say()
    say("largest holes (points never reached, full list in holes.txt):")
    for file in sorted(holes, key=lambda name: -len(holes[name]))[:10]:
        lines = sorted({line for line, _, _ in holes[file]})
        shown = ", ".join(str(line) for line in lines[:12]) + (" ..." if len(lines) > 12 else "")
        say(f"  {file:<28} {len(holes[file]):>4}  lines {shown}")

    # exclusions
    say()
    say(f"exclusions ({len(exclusions)}):")
    for exclusion in exclusions:
        span = exclusion["span"]
        where = f"{span[0]}-{span[1]}" if span and span[0] != span[1] else (str(span[0]) if span else "?")
        count = exclusion["points"]
        say(f"  {exclusion['file']}:{where} {exclusion['kind']}, {count} point{'s' if count != 1 else ''}: "
            f"{exclusion['reason']}")

    # covergroups and cover properties
    say()
    if covergroups:
        say(f"{'covergroup point':<40} {'bins':>18}")
        for name in sorted(covergroups):
            bins = covergroups[name]
            hit = sum(1 for count in bins.values() if count > 0)
            notes = []
            if name in crosses:
                notes.append("cross")
            if bins and all(bin_name.startswith("auto_") or "_x_auto_" in bin_name for bin_name in bins):
                notes.append("automatic bins")
            empty = sorted(bin_name for bin_name, count in bins.items() if count == 0)
            if empty and len(bins) <= 16:
                notes.append("empty " + " ".join(empty))
            say(f"{name:<40} {figure(hit, len(bins))} {', '.join(notes)}")
    else:
        say("no covergroup in the database")
    say()
    if properties:
        say(f"{'cover property':<48} {'hits':>10}")
        for name in sorted(properties):
            say(f"{name:<48} {properties[name]:>10}")
    else:
        say("no cover property in the database")

    # plan cover points
    points = read_cover_points(args.cover_points)
    names = [item for _, _, item, _ in points]
    for item in sorted({item for item in names if names.count(item) > 1}):
        failures.append(f"{args.cover_points}: cover point '{item}' is listed twice")
    point_exclusions, errors = read_cover_exclusions(args.cover_exclusions, set(names))
    failures.extend(errors)

    say()
    say("cover points of the plan (fewest: hits of the emptiest bin of all its measures)")
    say(f"{'requirement':<11} {'cover point / measure':<62} {'bins':>11} {'fewest':>8}  result")
    tally = defaultdict(int)
    for number, requirement, item, measures in points:
        lines = []
        problems = []
        counts = []
        for measure in measures:
            if measure in covergroups and measure in properties:
                problems.append(f"{measure} names both a covergroup point and a cover property")
                continue
            if measure in covergroups:
                bins = list(covergroups[measure].values())
            elif measure in properties:
                bins = [properties[measure]]
            else:
                problems.append(f"{measure} is not in the coverage data")
                lines.append(f"{'':<11}   {measure:<60} {'missing':>11}")
                continue
            if not bins:
                problems.append(f"{measure} has no bin that counts")
            hit = sum(1 for count in bins if count > 0)
            counts.extend(bins)
            lines.append(f"{'':<11}   {measure:<60} {hit:>5}/{len(bins):<5} {min(bins) if bins else 0:>8}")
        excluded = point_exclusions.get(item)
        fewest = min(counts) if counts else 0
        if not measures:
            result = "no measure"
            failures.append(f"cover point '{item}' ({requirement}) has no measure")
        elif problems:
            result = "cannot be counted"
            for problem in problems:
                failures.append(f"cover point '{item}': {problem}")
        elif fewest > 0:
            result = "hit"
            if excluded:
                failures.append(f"{args.cover_exclusions}:{excluded['row']}: '{item}' is hit, "
                                "so its exclusion is stale")
        elif excluded:
            result = "unhit, excluded: " + excluded["reason"]
        else:
            result = "UNHIT"
            failures.append(f"cover point '{item}' ({requirement}) is not hit")
        tally["excluded" if result.startswith("unhit, excluded") else result] += 1
        say(f"{requirement:<11} {item:<62} {'':>11} {fewest:>8}  {result}")
        for line in lines:
            say(line)
    say("cover points: " + ", ".join(f"{count} {result}" for result, count in sorted(tally.items())) +
        f" of {len(points)}")

    # verdict
    say()
    for kind, value in (("line", line_percent), ("branch", branch_percent)):
        if value < args.minimum:
            failures.append(f"{kind} coverage {value:.1f}% is below {args.minimum:g}%")
    for failure in failures:
        say(f"FAIL {failure}")
    say(f"coverage: line {line_percent:.1f}%, branch {branch_percent:.1f}% "
        f"(minimum {args.minimum:g}%), cover points {tally.get('hit', 0)} of {len(points)} hit, "
        f"{'passed' if not failures else 'failed'}")
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        sys.exit(1)
