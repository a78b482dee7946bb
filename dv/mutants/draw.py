#!/usr/bin/env python3
"""Draw the mutant lines and write their faults into dv/mutants/mutants.tsv.

Every draw in DRAWS runs once. A draw whose number already appears in the
table is left alone, so running the script again only adds rows.
"""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "class", "test", "operator", "draw"]
HEADER = [
    "# Deliberate test bugs for mutation testing. Each row is one fault that",
    "# dv/mutants/run.sh plants in a copy of rtl/ under build/mutants, never in",
    "# the product, and the test named in the row must catch it. Rows come from",
    "# dv/mutants/draw.py. A row is removed only when it does not build or its",
    "# line is gone, and a later draw only adds rows.",
]

# A unit is a list of files whose own test, named like the unit, is the
# catching test, or a dict that names the test and the files. A dict with
# "since" draws only from the lines added or changed after that commit.
DRAWS = [
    {
        "draw": 1,
        "seed": "eyebright-ppr mutants draw 1",
        "control": 15,
        "datapath": 15,
        "units": {
            "crc16_step": ["rtl/eb_crc16_step.v"],
            "ram_1p": ["rtl/eb_ram_1p.v"],
            "ram_1r1w": ["rtl/eb_ram_1r1w.v"],
            "ped": ["rtl/eb_ped.v"],
            "fir": ["rtl/eb_fir_multiply.v", "rtl/eb_fir.v"],
            "regs": ["rtl/eb_axil_slave.v", "rtl/eb_rate_meter.v", "rtl/eb_regs.v"],
            "timing": [
                "rtl/eb_pattern.v",
                "rtl/eb_timing_tp.v",
                "rtl/eb_timing_accept.v",
                "rtl/eb_timing.v",
            ],
            "align": ["rtl/eb_tag_chain.v", "rtl/eb_align_lock.v", "rtl/eb_align.v"],
            "frame_large": ["rtl/eb_sum.v", "rtl/eb_frame_lane.v", "rtl/eb_frame.v"],
        },
    },
    {
        "draw": 2,
        "seed": "eyebright-ppr mutants draw 2",
        "control": 15,
        "datapath": 15,
        "units": {
            "readout": {
                "test": "readout",
                "files": [
                    "rtl/eb_pipe_mem.v",
                    "rtl/eb_accept_queue.v",
                    "rtl/eb_copy_engine.v",
                    "rtl/eb_derand.v",
                    "rtl/eb_event_pack.v",
                    "rtl/eb_event_out.v",
                    "rtl/eb_readout.v",
                ],
            },
            "identification": {
                "test": "satdecide",
                "files": ["rtl/eb_chan_cfg.v", "rtl/eb_peak.v", "rtl/eb_sat.v", "rtl/eb_decide.v"],
            },
            "calibration": {"test": "satdecide", "files": ["rtl/eb_cal.v"]},
            "spy": {"test": "spy", "files": ["rtl/eb_spy.v"]},
            "playback": {"test": "spy", "files": ["rtl/eb_playback.v"]},
            "slice": {"test": "top_smoke_small", "files": ["rtl/eb_slice.v"]},
            "top": {"test": "top_smoke_small", "files": ["rtl/eb_slice_array.v", "rtl/eb_top.v"]},
        },
    },
    {
        "draw": 3,
        "seed": "eyebright-ppr mutants draw 3",
        "control": 4,
        "datapath": 4,
        "units": {
            "chan_cfg": {"test": "satdecide", "files": ["rtl/eb_chan_cfg.v"]},
            "event_pack": {"test": "readout", "files": ["rtl/eb_event_pack.v"]},
            "pipe_mem": {"test": "readout", "files": ["rtl/eb_pipe_mem.v"]},
            "fir_multiply": {"test": "fir", "files": ["rtl/eb_fir_multiply.v"]},
            "frame_lane": {"test": "frame_large", "files": ["rtl/eb_frame_lane.v"]},
            "tag_chain": {"test": "top_smoke_small", "files": ["rtl/eb_tag_chain.v"]},
            "timing_tp": {"test": "timing", "files": ["rtl/eb_timing_tp.v"]},
        },
    },
    {
        "draw": 4,
        "seed": "eyebright-ppr mutants draw 4",
        "control": 9,
        "datapath": 9,
        "units": {
            "bunch_ped": {"test": "bunch_ped", "files": ["rtl/eb_bunch_ped.v"]},
            "learn_engine": {"test": "learn_engine", "files": ["rtl/eb_bunch_learn.v"]},
            "fir": {"test": "fir", "files": ["rtl/eb_fir.v"], "since": "09ec33c"},
            "align": {"test": "align", "files": ["rtl/eb_align.v"], "since": "09ec33c"},
            "ped": {"test": "ped", "files": ["rtl/eb_ped.v"], "since": "09ec33c"},
            "playback": {"test": "spy", "files": ["rtl/eb_playback.v"], "since": "09ec33c"},
            "regs": {"test": "regs", "files": ["rtl/eb_regs.v"], "since": "09ec33c"},
            "timing": {"test": "timing", "files": ["rtl/eb_timing.v"], "since": "09ec33c"},
            "slice": {"test": "bunch_length_small", "files": ["rtl/eb_slice.v"], "since": "09ec33c"},
            "top": {"test": "bunch_length_small", "files": ["rtl/eb_slice_array.v", "rtl/eb_top.v"], "since": "09ec33c"},
        },
    },
    {
        "draw": 5,
        "seed": "eyebright-ppr mutants draw 5",
        "control": 15,
        "datapath": 15,
        "units": {
            "timing": {"test": "timing", "files": ["rtl/eb_timing.v"], "since": "adedcbf"},
            "fir": {"test": "fir", "files": ["rtl/eb_fir.v"], "since": "adedcbf"},
            "readout": {
                "test": "readout",
                "files": ["rtl/eb_pipe_mem.v", "rtl/eb_copy_engine.v", "rtl/eb_event_out.v", "rtl/eb_readout.v"],
                "since": "adedcbf",
            },
            "bunch_ped": {"test": "bunch_ped", "files": ["rtl/eb_bunch_ped.v"], "since": "adedcbf"},
            "learn_engine": {"test": "learn_engine", "files": ["rtl/eb_bunch_learn.v"], "since": "adedcbf"},
            "regs": {
                "test": "regs",
                "files": [
                    "rtl/eb_regs.v",
                    "rtl/eb_regs_map.v",
                    "rtl/eb_regs_shadow.v",
                    "rtl/eb_regs_status.v",
                    "rtl/eb_regs_table.v",
                    "rtl/eb_regs_read.v",
                ],
                "since": "adedcbf",
            },
            "slice": {"test": "sets_random_small", "files": ["rtl/eb_slice.v"], "since": "adedcbf"},
            "top": {"test": "sets_random_small", "files": ["rtl/eb_slice_array.v", "rtl/eb_top.v"], "since": "adedcbf"},
            "reset_tree": {"test": "reset_pulse_small", "files": ["rtl/eb_reset_tree.v"]},
        },
    },
    {
        "draw": 6,
        "seed": "eyebright-ppr mutants draw 6",
        "control": 15,
        "datapath": 15,
        "units": {
            "subtime": {"test": "subtime", "files": ["rtl/eb_subtime.v"]},
            "calibration": {"test": "subtime", "files": ["rtl/eb_cal.v"], "since": "915e385"},
            "decide": {"test": "pair_decide", "files": ["rtl/eb_decide.v"], "since": "915e385"},
            "bunch_ped": {"test": "bunch_ped_odd", "files": ["rtl/eb_bunch_ped.v"], "since": "915e385"},
            "fir": {"test": "fir", "files": ["rtl/eb_fir.v"], "since": "915e385"},
            "timing": {"test": "timing", "files": ["rtl/eb_timing.v"], "since": "915e385"},
            "regs": {
                "test": "regs",
                "files": ["rtl/eb_regs.v", "rtl/eb_regs_map.v", "rtl/eb_regs_shadow.v", "rtl/eb_rate_meter.v"],
                "since": "915e385",
            },
            "frame_large": {"test": "frame_large", "files": ["rtl/eb_sum.v", "rtl/eb_frame.v"], "since": "915e385"},
            "readout": {
                "test": "readout",
                "files": ["rtl/eb_pipe_mem.v", "rtl/eb_copy_engine.v", "rtl/eb_event_out.v", "rtl/eb_readout.v"],
                "since": "915e385",
            },
            "slice": {
                "test": "os_corr_one_small",
                "files": ["rtl/eb_slice.v", "rtl/eb_slice_array.v"],
                "since": "915e385",
            },
            "top": {"test": "os_corr_one_small", "files": ["rtl/eb_top.v"], "since": "915e385"},
        },
    },
    {
        "draw": 7,
        "seed": "eyebright-ppr mutants draw 7",
        "control": 15,
        "datapath": 15,
        "units": {
            "cluster": {"test": "cluster", "files": ["rtl/eb_cluster.v", "rtl/eb_cluster_column.v"]},
            "frame_large": {"test": "frame_large", "files": ["rtl/eb_frame.v"], "since": "fce3b62"},
            "regs": {
                "test": "regs",
                "files": ["rtl/eb_regs.v", "rtl/eb_regs_map.v", "rtl/eb_regs_shadow.v"],
                "since": "fce3b62",
            },
            "top": {"test": "top_smoke_small", "files": ["rtl/eb_top.v"], "since": "fce3b62"},
        },
    },
    {
        "draw": 8,
        "seed": "eyebright-ppr mutants draw 8",
        "control": 15,
        "datapath": 15,
        "units": {
            "comp": {"test": "comp", "files": ["rtl/eb_comp_encoder.v", "rtl/eb_comp_pack.v"]},
            "readout": {
                "test": "readout",
                "files": [
                    "rtl/eb_accept_queue.v",
                    "rtl/eb_copy_engine.v",
                    "rtl/eb_event_pack.v",
                    "rtl/eb_event_out.v",
                    "rtl/eb_readout.v",
                ],
                "since": "e36d38e",
            },
            "regs": {"test": "regs", "files": ["rtl/eb_regs.v", "rtl/eb_regs_shadow.v"], "since": "e36d38e"},
            "setting": {
                "test": "comp_commit_burst_small",
                "files": ["rtl/eb_timing.v", "rtl/eb_timing_accept.v", "rtl/eb_top.v"],
                "since": "e36d38e",
            },
        },
    },
]


def unit_files(spec):
    return spec["files"] if isinstance(spec, dict) else spec


def unit_test(unit, spec):
    return spec["test"] if isinstance(spec, dict) else unit


def unit_since(spec):
    return spec.get("since") if isinstance(spec, dict) else None


HUNK = re.compile(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@")


def changed_lines(path, since):
    """Line numbers (1-based) of HEAD's path that differ from commit since."""
    diff = subprocess.run(
        ["git", "diff", "-U0", "--no-color", since, "HEAD", "--", path], check=True, capture_output=True, text=True
    ).stdout
    numbers = set()
    for text in diff.split("\n"):
        hunk = HUNK.match(text)
        if hunk:
            start = int(hunk.group(1))
            count = int(hunk.group(2)) if hunk.group(2) is not None else 1
            numbers.update(range(start, start + count))
    return numbers


def unit_candidates(spec):
    since = unit_since(spec)
    found = []
    for path in unit_files(spec):
        rows = candidates(path)
        if since is not None:
            lines = changed_lines(path, since)
            rows = [row for row in rows if row["line"] in lines]
        found.extend(rows)
    return found

TOKEN = re.compile(
    r"(?P<ws>\s+)"
    r"|(?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|\d[\d_]*)"
    r"|(?P<id>`?[A-Za-z_$][\w$]*)"
    r"|(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|.)"
)

SKIP_START = re.compile(
    r"^(`|module\b|endmodule\b|parameter\b|localparam\b|input\b|output\b|inout\b|integer\b|"
    r"genvar\b|generate\b|endgenerate\b|always\b|initial\b|for\b|case\b|casez\b|endcase\b|"
    r"begin\b|end\b(?!\s+else)|function\b|endfunction\b|task\b|endtask\b|default\s*:\s*;|\.|\))"
)
DECLARATION = re.compile(r"^(wire|reg)\b")
CASE_LABEL = re.compile(r"^((?:default|[`\w']+(?:\s*,\s*[`\w']+)*)\s*:)\s*(?=\S)")
RESET_IF = re.compile(r"^(end\s+else\s+)?if\s*\(\s*(!\s*rst_n|~\s*rst_n|rst)\s*\)")

DATA_NAME = re.compile(
    r"(data|word|raw|sum|product|crc|payload|sample|value|average|pedestal|difference|"
    r"energy|coef|rdata|wdata|result|mux|entry|feedback|partial|accumulat|stage)",
    re.I,
)
CONTROL_NAME = re.compile(
    r"(valid|ready|state|count|enable|(^|_)en(_|$)|armed|lock|busy|full|empty|start|done|"
    r"hit|write|read|load|commit|track|strobe|error|flag|sel|pending|phase|index|ptr|"
    r"addr|req|ack|grant|stall|wrap|last|first|timer|tick|restart|level|pop|push|step|"
    r"expected|marker|sync|gate|window|mode|run|channel|bank|slot|sof|eof)",
    re.I,
)


def git_show(path):
    return subprocess.run(
        ["git", "show", "HEAD:" + path], check=True, capture_output=True, text=True
    ).stdout.split("\n")


def tokenize(text, offset=0):
    tokens = []
    for match in TOKEN.finditer(text):
        if match.lastgroup != "ws":
            tokens.append((match.lastgroup, match.group(), match.start() + offset, match.end() + offset))
    return tokens


def matching_close(tokens, start):
    depth = 0
    for index in range(start, len(tokens)):
        if tokens[index][1] in "([{":
            depth += 1
        elif tokens[index][1] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return None


def balanced(tokens):
    depth = 0
    for _, text, _, _ in tokens:
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def split_statement(tokens):
    """Return (lhs name, rhs token span) of an assignment, or None."""
    if not tokens or tokens[-1][1] != ";":
        return None
    depth = 0
    for index, (_, text, _, _) in enumerate(tokens):
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif depth == 0 and text in ("<=", "="):
            names = [t[1] for t in tokens[:index] if t[0] == "id" and t[1] not in ("assign", "wire", "reg", "signed")]
            return (names[0] if names else "", (index + 1, len(tokens) - 1))
    return None


def parse_line(text):
    """Find the condition and right-hand side of a one-line statement."""
    code = text.split("//")[0].rstrip()
    body = code.strip()
    if not body or "/*" in body or "*/" in body:
        return None
    if SKIP_START.match(body):
        return None
    if DECLARATION.match(body) and "=" not in body.replace("==", ""):
        return None
    if re.match(r"^(end\s+)?else\s+begin\b", body) or re.search(r"begin\s*:\s*\w+$", body):
        return None
    tokens = tokenize(code)
    if not balanced(tokens):
        return None

    spans = []
    condition = None
    position = 0
    while position < len(tokens) and tokens[position][1] in ("end", "else"):
        position += 1
    if position < len(tokens) and tokens[position][1] == "if":
        if position + 1 >= len(tokens) or tokens[position + 1][1] != "(":
            return None
        close = matching_close(tokens, position + 1)
        condition = (position + 2, close)
        spans.append(condition)
        position = close + 1
    elif position > 0 and tokens[position - 1][1] != "else":
        return None
    rest = tokens[position:]
    label = CASE_LABEL.match(code[rest[0][2]:]) if rest else None
    if label and condition is None and rest[0][1] != "assign":
        cut = rest[0][2] + label.end()
        while rest and rest[0][2] < cut:
            rest = rest[1:]
            position += 1
    lhs = ""
    rhs = None
    if rest and [t[1] for t in rest] != ["begin"]:
        statement = split_statement(rest)
        if statement is None:
            return None
        lhs, (first, last) = statement
        rhs = (position + first, position + last)
        spans.append(rhs)
    elif condition is None:
        return None
    return {"tokens": tokens, "condition": condition, "rhs": rhs, "spans": spans, "lhs": lhs}


def indent(text):
    return len(text) - len(text.lstrip(" "))


def in_reset(lines, number):
    """True when line `number` (0-based) sits in the reset branch of an if."""
    level = indent(lines[number])
    for index in range(number - 1, -1, -1):
        text = lines[index].split("//")[0].rstrip()
        if not text.strip():
            continue
        if indent(text) < level:
            body = text.strip()
            if RESET_IF.match(body):
                return True
            if re.match(r"^(always|module)\b", body) or body.startswith("end"):
                return False
            level = indent(text)
    return False


# tokens that may end an operand
def is_operand(token):
    return token is not None and (token[0] in ("id", "num") or token[1] in (")", "]", "}"))


def is_constant(token):
    if token is None:
        return False
    if token[0] == "num":
        return True
    return token[0] == "id" and (token[1].startswith("`") or re.fullmatch(r"[A-Z][A-Z0-9_]*", token[1]) is not None)


def visible(tokens, span):
    """Indices of a span outside bit selects and replication counts."""
    first, last = span
    hidden = set()
    index = first
    while index < last:
        if tokens[index][1] == "[":
            close = matching_close(tokens, index)
            hidden.update(range(index, close + 1))
            index = close + 1
            continue
        if tokens[index][1] == "{" and index + 1 < last and tokens[index + 1][1] != "{":
            # a replication count runs up to the next brace at its own level
            depth = 0
            for inner in range(index + 1, last):
                text = tokens[inner][1]
                if depth == 0 and text in (",", "}"):
                    break
                if depth == 0 and text == "{":
                    hidden.update(range(index + 1, inner))
                    break
                if text in "([":
                    depth += 1
                elif text in ")]":
                    depth -= 1
        index += 1
    return [i for i in range(first, last) if i not in hidden]


def replace(text, start, end, new):
    return text[:start] + new + text[end:]


def neighbours(tokens, index, span):
    before = tokens[index - 1] if index - 1 >= span[0] else None
    after = tokens[index + 1] if index + 1 < span[1] else None
    return before, after


def swap_token(pairs, binary_only=True, skip_constant=True):
    def operator(text, parsed, _context):
        tokens = parsed["tokens"]
        for span in parsed["spans"]:
            for index in visible(tokens, span):
                token = tokens[index]
                if token[1] not in pairs:
                    continue
                before, after = neighbours(tokens, index, span)
                if binary_only and not is_operand(before):
                    continue
                if skip_constant and is_constant(before) and is_constant(after):
                    continue
                return replace(text, token[2], token[3], pairs[token[1]])
        return None

    return operator


def invert_condition(text, parsed, _context):
    if parsed["condition"] is None:
        return None
    tokens = parsed["tokens"]
    first, last = parsed["condition"]
    start, end = tokens[first][2], tokens[last - 1][3]
    inner = text[start:end]
    if last - first == 2 and tokens[first][1] in ("!", "~") and tokens[first + 1][0] == "id":
        return replace(text, start, end, tokens[first + 1][1])
    return replace(text, start, end, "!(" + inner + ")")


def swap_ternary(text, parsed, _context):
    tokens = parsed["tokens"]
    for span in parsed["spans"]:
        depth_of = {}
        depth = 0
        for index in range(span[0], span[1]):
            if tokens[index][1] in ")]}":
                depth -= 1
            depth_of[index] = depth
            if tokens[index][1] in "([{":
                depth += 1
        for index in range(span[0], span[1]):
            if tokens[index][1] != "?":
                continue
            level = depth_of[index]
            pending = 1
            colon = None
            for inner in range(index + 1, span[1]):
                if depth_of[inner] != level:
                    continue
                if tokens[inner][1] == "?":
                    pending += 1
                elif tokens[inner][1] == ":":
                    pending -= 1
                    if pending == 0:
                        colon = inner
                        break
            if colon is None:
                return None
            end = span[1]
            for inner in range(colon + 1, span[1]):
                if depth_of[inner] < level or (depth_of[inner] == level and tokens[inner][1] == ","):
                    end = inner
                    break
            true_text = text[tokens[index + 1][2]:tokens[colon - 1][3]]
            false_text = text[tokens[colon + 1][2]:tokens[end - 1][3]]
            start, stop = tokens[index + 1][2], tokens[end - 1][3]
            return replace(text, start, stop, false_text + " : " + true_text)
    return None


def drop_unary(text, parsed, _context):
    tokens = parsed["tokens"]
    for span in parsed["spans"]:
        for index in visible(tokens, span):
            token = tokens[index]
            before, _ = neighbours(tokens, index, span)
            if token[1] in ("~", "!") and not is_operand(before):
                return replace(text, token[2], token[3], "")
    return None


def constant_text(tokens, span):
    if span is None:
        return None
    first, last = span
    return (tokens[first][2], tokens[last - 1][3]) if last > first else None


def flip_reset(text, parsed, context):
    if not context["reset"] or parsed["rhs"] is None or parsed["condition"] is not None:
        return None
    tokens = parsed["tokens"]
    first, last = parsed["rhs"]
    kinds = [t for t in tokens[first:last]]
    if any(t[0] == "id" and not is_constant(t) for t in kinds):
        return None
    start, end = constant_text(tokens, parsed["rhs"])
    value = text[start:end]
    bit = re.fullmatch(r"(\{.*\{)?1'b([01])(\}\})?", value)
    if bit:
        flipped = "1" if bit.group(2) == "0" else "0"
        return replace(text, start, end, value.replace("1'b" + bit.group(2), "1'b" + flipped))
    return replace(text, start, end, "~(" + value + ")")


def bump_constant(text, parsed, _context):
    tokens = parsed["tokens"]
    for span in parsed["spans"]:
        for index in visible(tokens, span):
            token = tokens[index]
            if token[0] != "num":
                continue
            sized = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", token[1])
            if sized:
                width, sign, base, digits = sized.groups()
                radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
                value = int(digits.replace("_", ""), radix) + 1
                if width and value >= 1 << int(width):
                    value = 0
                digits = {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:x}"}[radix].format(value)
                return replace(text, token[2], token[3], width + "'" + sign + base + digits)
            if re.fullmatch(r"\d[\d_]*", token[1]):
                return replace(text, token[2], token[3], str(int(token[1].replace("_", "")) + 1))
    return None


def stuck_at_zero(text, parsed, _context):
    if parsed["rhs"] is None:
        return None
    start, end = constant_text(parsed["tokens"], parsed["rhs"])
    if text[start:end] == "0":
        return None
    return replace(text, start, end, "0")


# tried in this order, and the first one that changes the line is used
OPERATORS = [
    ("invert-condition", invert_condition),
    ("equality", swap_token({"==": "!=", "!=": "==", "===": "!==", "!==": "==="})),
    ("relational", swap_token({"<": "<=", "<=": "<", ">": ">=", ">=": ">"})),
    ("logical", swap_token({"&&": "||", "||": "&&"})),
    ("add-subtract", swap_token({"+": "-", "-": "+"})),
    ("and-or", swap_token({"&": "|", "|": "&"})),
    ("xor-xnor", swap_token({"^": "~^", "~^": "^", "^~": "^"})),
    ("shift", swap_token({"<<": ">>", ">>": "<<", "<<<": ">>>", ">>>": "<<<"})),
    ("ternary-arms", swap_ternary),
    ("drop-not", drop_unary),
    ("reset-value", flip_reset),
    ("constant", bump_constant),
    ("stuck-at-zero", stuck_at_zero),
]


def classify(parsed):
    tokens = parsed["tokens"]
    if parsed["condition"] is not None:
        return "control"
    if parsed["rhs"] is not None:
        for index in visible(tokens, parsed["rhs"]):
            text = tokens[index][1]
            if text in ("==", "!=", "<", ">", "<=", ">=", "&&", "||", "!"):
                return "control"
            if tokens[index][0] == "id" and re.search(r"(rst|addr)", text):
                return "control"
    name = parsed["lhs"]
    if DATA_NAME.search(name):
        return "datapath"
    if CONTROL_NAME.search(name):
        return "control"
    return "datapath"


def candidates(path):
    lines = git_show(path)
    found = []
    for number, text in enumerate(lines):
        parsed = parse_line(text)
        if parsed is None:
            continue
        context = {"reset": in_reset(lines, number)}
        for name, operator in OPERATORS:
            new = operator(text, parsed, context)
            if new is not None and new != text:
                found.append(
                    {
                        "file": path,
                        "line": number + 1,
                        "old": text,
                        "new": new,
                        "class": classify(parsed),
                        "operator": name,
                    }
                )
                break
    return found


def random_source(seed, stratum, folder):
    path = os.path.join(folder, stratum + ".bytes")
    with open(path, "wb") as stream:
        for counter in range(4096):
            stream.write(hashlib.sha256(f"{seed}/{stratum}/{counter}".encode()).digest())
    return path


def shares(sizes, total):
    """Largest-remainder split of total in proportion to sizes."""
    weight = sum(sizes.values())
    if weight == 0:
        return {unit: 0 for unit in sizes}
    exact = {unit: total * size / weight for unit, size in sizes.items()}
    result = {unit: int(value) for unit, value in exact.items()}
    order = sorted(sizes, key=lambda unit: (-(exact[unit] - result[unit]), unit))
    for unit in order[: total - sum(result.values())]:
        result[unit] += 1
    return result


def allocate(pool, draw):
    classes = ("control", "datapath")
    counts = {
        cls: {unit: sum(1 for row in rows if row["class"] == cls) for unit, rows in pool.items()} for cls in classes
    }
    quota = {cls: shares(counts[cls], draw[cls]) for cls in classes}
    # every unit gets at least one row, taken from the largest share of that class
    for unit in pool:
        if sum(quota[cls][unit] for cls in classes) > 0:
            continue
        cls = max(classes, key=lambda c: counts[c][unit])
        if counts[cls][unit] == 0:
            continue
        donor = max(
            (u for u in pool if quota[cls][u] > 1 or (quota[cls][u] == 1 and quota[classes[cls == "control"]][u] > 0)),
            key=lambda u: (quota[cls][u], u),
        )
        quota[cls][donor] -= 1
        quota[cls][unit] += 1
    for cls in classes:
        for unit in pool:
            if quota[cls][unit] > counts[cls][unit]:
                sys.exit(f"draw.py: unit {unit} has too few {cls} lines")
    return quota


def shuffle(lines, count, source):
    if count == 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source],
        input="\n".join(lines) + "\n",
        check=True,
        capture_output=True,
        text=True,
    )
    return result.stdout.split()


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    with open(TABLE) as table:
        for text in table:
            if text.startswith("#") or text.startswith("id\t") or not text.strip():
                continue
            rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as table:
        for text in HEADER:
            table.write(text + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            fields = [str(row[column]) for column in COLUMNS]
            if any("\t" in field or "\n" in field for field in fields):
                sys.exit(f"draw.py: row {row['id']} holds a tab or a newline")
            table.write("\t".join(fields) + "\n")


def run_draw(draw, rows, folder):
    # an earlier row's line may have moved since, so its text counts as taken too
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken_text = {(row["file"], row["old"]) for row in rows}
    pool = {}
    for unit, spec in draw["units"].items():
        pool[unit] = [
            row
            for row in unit_candidates(spec)
            if (row["file"], row["line"]) not in taken and (row["file"], row["old"]) not in taken_text
        ]
    quota = allocate(pool, draw)
    added = []
    for unit in draw["units"]:
        for cls in ("control", "datapath"):
            stratum = [row for row in pool[unit] if row["class"] == cls]
            keys = [f"{row['file']}:{row['line']}" for row in stratum]
            source = random_source(draw["seed"], f"{unit}.{cls}", folder)
            for key in sorted(shuffle(keys, quota[cls][unit], source), key=keys.index):
                row = stratum[keys.index(key)]
                added.append(dict(row, test=unit_test(unit, draw["units"][unit]), draw=draw["draw"]))
    return added, pool, quota


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    args = parser.parse_args()

    rows = read_table()
    done = {int(row["draw"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    with tempfile.TemporaryDirectory() as folder:
        for draw in DRAWS:
            if args.list:
                for unit, spec in draw["units"].items():
                    for row in unit_candidates(spec):
                        print(f"{unit}\t{row['class']}\t{row['file']}:{row['line']}\t{row['operator']}\t{row['old'].strip()}")
                continue
            if draw["draw"] in done:
                continue
            added, pool, quota = run_draw(draw, rows, folder)
            for row in added:
                row["id"] = f"m{next_id:02d}"
                next_id += 1
            rows.extend(added)
            for unit in draw["units"]:
                sizes = "/".join(str(sum(1 for r in pool[unit] if r["class"] == c)) for c in ("control", "datapath"))
                print(f"draw {draw['draw']}: {unit}: {quota['control'][unit]} control, "
                      f"{quota['datapath'][unit]} datapath from {sizes} candidate lines")
    if not args.list:
        write_table(rows)


if __name__ == "__main__":
    main()
