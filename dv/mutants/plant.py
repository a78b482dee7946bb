#!/usr/bin/env python3
"""Plant mutant rows in a copy of rtl/, each behind the select +EB_MUTANT_ROW=N of its id."""

import argparse
import csv
import os
import re
import sys

SELECT = "eb_mutant_row"

DECLARATION = (
    "  integer " + SELECT + ";\n"
    '  initial if (!$value$plusargs("EB_MUTANT_ROW=%d", ' + SELECT + ")) " + SELECT + " = 0;\n"
)

# A continuous assignment becomes a ternary, which evaluates both arms at the
# width of the wider one. These operators let the upper bits reach the result,
# and the signed casts change the extension, so such a row gets its own copy.
WIDTH_HAZARD = re.compile(r">>|/|%|\*\*|\$signed|\$unsigned|\bsigned\b")

CASE_LABEL = re.compile(r"^((?:[A-Za-z_][\w$]*|\d[\w']*|`[A-Za-z_]\w*)\s*(?:,\s*(?:[A-Za-z_][\w$]*|\d[\w']*))*\s*:(?!:)\s*)")
NOT_A_STATEMENT = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|reg|integer|genvar|"
    r"for|case|casez|casex|while|repeat|function|task|generate|always|initial)\b"
)


def read_rows(table, ids):
    wanted = set(ids)
    rows = []
    with open(table) as handle:
        for record in csv.reader(handle, delimiter="\t", quoting=csv.QUOTE_NONE):
            if record and re.match(r"^m\d", record[0]) and record[0] in wanted:
                rows.append(
                    {"id": record[0], "file": record[1], "line": int(record[2]), "old": record[3], "new": record[4]}
                )
    return rows


def matching_close(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return None


def assignment_split(text):
    """Return (lhs, operator, rhs) of a statement 'lhs op rhs;', or None."""
    body = text.strip()
    if not body.endswith(";"):
        return None
    body = body[:-1].rstrip()
    depth = 0
    index = 0
    while index < len(body):
        char = body[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and body[index + 1 : index + 2] != "=":
            before = body[index - 1] if index else ""
            if before in "=!>":
                index += 1
                continue
            if before == "<":
                return body[: index - 1].rstrip(), "<=", body[index + 1 :].strip()
            return body[:index].rstrip(), "=", body[index + 1 :].strip()
        index += 1
    return None


def code_of(text):
    if "/*" in text or '"' in text:
        return None
    return text.split("//")[0].rstrip()


def parse(text):
    """Split a line into a prefix that rows must share and the part a row changes."""
    code = code_of(text)
    if code is None:
        return None
    indent = code[: len(code) - len(code.lstrip())]
    body = code.strip()

    guard = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\(", body)
    if guard:
        close = matching_close(body, guard.end() - 1)
        if close is None:
            return None
        suffix = body[close + 1 :]
        head = {"indent": indent, "lead": guard.group(1), "condition": body[guard.end() : close]}
        if suffix.strip() == "begin" or suffix.strip() == "":
            return dict(head, kind="condition", suffix=suffix)
        statement = assignment_split(suffix)
        if statement is None:
            return None
        return dict(head, kind="guarded", suffix=suffix, statement=suffix.strip())

    if re.match(r"^(assign|wire)\b", body):
        statement = assignment_split(body)
        if statement is None or statement[1] != "=":
            return None
        return {"indent": indent, "kind": "continuous", "lead": statement[0], "rhs": statement[2]}

    lead = ""
    rest = body
    if rest.startswith("else ") or rest == "else":
        lead = "else "
        rest = rest[4:].lstrip()
    else:
        label = CASE_LABEL.match(rest)
        if label:
            lead = label.group(1)
            rest = rest[label.end() :]
    if NOT_A_STATEMENT.match(rest) or rest.startswith("begin") or rest.startswith("end"):
        return None
    statement = assignment_split(rest)
    if statement is None:
        return None
    return {"indent": indent, "kind": "procedural", "lead": lead, "statement": rest.strip()}


def select(number):
    return "(%s == %d)" % (SELECT, number)


def plant_line(text, alternatives):
    """Rewrite one line with every (number, new text) behind its select, or return a reason."""
    old = parse(text)
    if old is None:
        return None, "the line is no single statement or condition that a select can hold"
    changes = []
    for number, new_text in alternatives:
        new = parse(new_text)
        if new is None or new["kind"] != old["kind"] or new["indent"] != old["indent"]:
            return None, "the changed line does not take the form of the original"
        changes.append((number, new))

    kind = old["kind"]
    if kind == "condition":
        if any(new["lead"] != old["lead"] or new["suffix"] != old["suffix"] for _, new in changes):
            return None, "the change lies outside the condition"
        # Reduction OR keeps each condition self-determined, as it is in the if.
        chain = "".join("%s ? |(%s) : " % (select(number), new["condition"]) for number, new in changes)
        return "%s%s(%s|(%s))%s" % (old["indent"], old["lead"], chain, old["condition"], old["suffix"]), None

    if kind == "guarded":
        if any(new["lead"] != old["lead"] for _, new in changes):
            return None, "the change lies outside the guarded statement"
        if all(new["condition"] == old["condition"] for _, new in changes):
            chain = "".join("if %s %s else " % (select(number), new["statement"]) for number, new in changes)
            return "%s%s(%s) begin %s%s end" % (
                old["indent"], old["lead"], old["condition"], chain, old["statement"]
            ), None
        if all(new["statement"] == old["statement"] for _, new in changes):
            chain = "".join("%s ? |(%s) : " % (select(number), new["condition"]) for number, new in changes)
            return "%s%s(%s|(%s))%s" % (old["indent"], old["lead"], chain, old["condition"], old["suffix"]), None
        return None, "the change lies in both the condition and the statement"

    if kind == "procedural":
        if any(new["lead"] != old["lead"] for _, new in changes):
            return None, "the change lies in the label"
        # Two whole statements under an if keep the width of each assignment.
        chain = "".join("if %s %s else " % (select(number), new["statement"]) for number, new in changes)
        return "%s%sbegin %s%s end" % (old["indent"], old["lead"], chain, old["statement"]), None

    if any(new["lead"] != old["lead"] for _, new in changes):
        return None, "the change lies on the left-hand side"
    for _, new in changes:
        if WIDTH_HAZARD.search(new["rhs"]) or WIDTH_HAZARD.search(old["rhs"]) or "signed" in old["lead"]:
            return None, "a ternary would change the width or sign of the expression"
    chain = "".join("%s ? (%s) : " % (select(number), new["rhs"]) for number, new in changes)
    return "%s%s = %s(%s);" % (old["indent"], old["lead"], chain, old["rhs"]), None


def locate(lines, row):
    """Find the row's line as run.sh does: the recorded number, or a unique exact match."""
    number = row["line"]
    if 1 <= number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    if len(matches) == 1:
        return matches[0]
    return None


def header_end(lines, number):
    """Line index after which the select of the module around line NUMBER is declared."""
    start = None
    for index in range(number - 1, -1, -1):
        if re.match(r"^\s*module\b", lines[index]):
            start = index
            break
        if re.match(r"^\s*endmodule\b", lines[index]):
            return None
    if start is None:
        return None
    for index in range(start, number - 1):
        if re.match(r"^\s*\)\s*;\s*(//.*)?$", lines[index]):
            return index
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--rtl", required=True, help="folder that holds rtl/ files to rewrite in place")
    parser.add_argument("--report", required=True)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = read_rows(args.table, args.ids)
    report = []
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)

    for file, file_rows in sorted(by_file.items()):
        path = os.path.join(args.rtl, os.path.relpath(file, "rtl"))
        if not os.path.isfile(path):
            for row in file_rows:
                report.append((row["id"], "not-applicable", "", "%s is gone" % file))
            continue
        with open(path) as handle:
            lines = handle.read().split("\n")

        by_line = {}
        for row in file_rows:
            number = locate(lines, row)
            if number is None:
                report.append((row["id"], "not-applicable", "", "line %d of %s is gone" % (row["line"], file)))
                continue
            by_line.setdefault(number, []).append(row)

        declare = set()
        for number, line_rows in sorted(by_line.items()):
            end = header_end(lines, number)
            if end is None:
                for row in line_rows:
                    report.append((row["id"], "own", str(number), "no module header above the line"))
                continue
            alternatives = [(int(row["id"][1:]), row["new"]) for row in line_rows]
            planted, reason = plant_line(lines[number - 1], alternatives)
            if planted is None:
                for row in line_rows:
                    report.append((row["id"], "own", str(number), reason))
                continue
            lines[number - 1] = planted
            declare.add(end)
            for row in line_rows:
                report.append((row["id"], "shared", str(number), ""))

        if declare:
            for end in sorted(declare, reverse=True):
                lines[end] = lines[end] + "\n" + DECLARATION.rstrip("\n")
            with open(path, "w") as handle:
                handle.write("\n".join(lines))

    order = {row["id"]: index for index, row in enumerate(rows)}
    with open(args.report, "w") as handle:
        for entry in sorted(report, key=lambda entry: order[entry[0]]):
            handle.write("\t".join(entry) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
