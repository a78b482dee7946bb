#!/usr/bin/env python3
"""Line, branch and covergroup figures of the RTL from the merged coverage database."""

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
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, row in enumerate(table, start=1):
            row = row.rstrip("\n")
            if not row.strip() or row.startswith("#"):
                continue
            fields = [field.strip() for field in row.split("\t")]
            if fields == ["requirement", "cover point", "covergroup"]:
                continue
            if len(fields) != 3:
                raise CoverageError(f"{path}:{number}: three tab-separated fields expected")
            rows.append(fields)
    return rows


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
    for fields, count in read_database(merged):
        kind = fields["t"]
        if kind == "covergroup":
            bin_name = fields.get("bin", "")
            hierarchy = fields.get("h", "")
            owner = hierarchy[: -len(bin_name) - 1] if bin_name and hierarchy.endswith("." + bin_name) else hierarchy
            group, _, point = owner.rpartition(".")
            group = group.rpartition(".")[2].replace("__vlAnonCG_", "")
            name = f"{group}.{point}"
            bins = covergroups[name]
            bins[bin_name] = bins.get(bin_name, 0) + count
            if fields.get("cross"):
                bins.setdefault("__cross__", 0)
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

    # covergroups
    say()
    if covergroups:
        say(f"{'covergroup point':<32} {'bins':>18}")
        for name in sorted(covergroups):
            bins = {bin_name: count for bin_name, count in covergroups[name].items() if bin_name != "__cross__"}
            hit = sum(1 for count in bins.values() if count > 0)
            notes = []
            if "__cross__" in covergroups[name]:
                notes.append("cross")
            if bins and all(bin_name.startswith("auto_") or "_x_auto_" in bin_name for bin_name in bins):
                notes.append("automatic bins")
            empty = sorted(bin_name for bin_name, count in bins.items() if count == 0)
            if empty and len(bins) <= 16:
                notes.append("empty " + " ".join(empty))
            say(f"{name:<32} {figure(hit, len(bins))} {', '.join(notes)}")
    else:
        say("no covergroup in the database")

    # plan cover points
    say()
    say(f"{'requirement':<11} {'plan cover point':<66} {'covergroup point':<24} {'bins':>18}")
    unmapped = 0
    absent = 0
    for requirement, item, point in read_cover_points(args.cover_points):
        if point == "-":
            unmapped += 1
            say(f"{requirement:<11} {item:<66} {'none yet':<24}")
        elif point not in covergroups:
            absent += 1
            say(f"{requirement:<11} {item:<66} {point:<24} {'not in database':>18}")
        else:
            bins = [count for name, count in covergroups[point].items() if name != "__cross__"]
            hit = sum(1 for count in bins if count > 0)
            say(f"{requirement:<11} {item:<66} {point:<24} {figure(hit, len(bins))}")
    if unmapped:
        say(f"{unmapped} plan cover points have no covergroup yet")
    if absent:
        failures.append(f"{absent} covergroup points of the plan are not in the database")

    # verdict
    say()
    for kind, value in (("line", line_percent), ("branch", branch_percent)):
        if value < args.minimum:
            failures.append(f"{kind} coverage {value:.1f}% is below {args.minimum:g}%")
    for failure in failures:
        say(f"FAIL {failure}")
    say(f"coverage: line {line_percent:.1f}%, branch {branch_percent:.1f}% "
        f"(minimum {args.minimum:g}%), {'passed' if not failures else 'failed'}")
    with open(os.path.join(args.out, "summary.txt"), "w", encoding="utf-8") as out:
        out.write("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        sys.exit(1)
