#!/usr/bin/env python3
"""Mutation table draw."""

import argparse
import csv
import hashlib
import io
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
TABLE = Path(__file__).resolve().parent / "mutants.csv"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
SEED = "murdo-coe-mutants-1"

# unit benches
BENCHES = {
    "resolver": "dv/tests/unit/resolver_smoke/test_resolver_smoke.py",
    "csr": "dv/tests/unit/csr/test_csr.py",
    "hostq": "dv/tests/unit/hostq/test_hostq.py",
    "dispatch": "dv/tests/unit/dispatch/test_dispatch.py",
    "abort": "dv/tests/unit/abort/test_abort.py",
    "mover": "dv/tests/unit/mover/test_mover.py",
    "reduce": "dv/tests/unit/reduce/test_reduce.py",
    "hash_index": "dv/tests/unit/hash_index/test_hash_index.py",
    "loader": "dv/tests/unit/loader/test_loader.py",
    "matcher": "dv/tests/unit/matcher/test_matcher.py",
    "xport": "dv/tests/unit/xport/test_xport.py",
    "send": "dv/tests/unit/send/test_send.py",
    "recv": "dv/tests/unit/recv/test_recv.py",
}

# RTL file to unit, first match wins. A shared block is counted with the
# bench that exercises it hardest, because only unit benches run mutants.
UNIT_OF_FILE = [
    (r"mdo_resolver", "resolver"),
    (r"mdo_csr", "csr"),
    (r"mdo_hostq", "hostq"),
    (r"mdo_dispatch", "dispatch"),
    (r"mdo_abort", "abort"),
    (r"mdo_mover", "mover"),
    (r"mdo_reduce|mdo_fp_add", "reduce"),
    (r"mdo_hash_index", "hash_index"),
    (r"mdo_loader", "loader"),
    (r"mdo_matcher", "matcher"),
    (r"mdo_xport", "xport"),
    (r"mdo_send", "send"),
    (r"mdo_recv", "recv"),
    (r"mdo_fifo$", "hostq"),
    (r"mdo_ram_sp$", "resolver"),
]

OPERATORS = [
    "invert_condition",
    "eq_ne",
    "and_or",
    "plus_minus",
    "relation_boundary",
    "constant_plus_one",
    "swap_ternary",
    "drop_or_term",
    "stick_bit",
    "drop_negation",
]

# Name parts of control signals. Every one-bit signal also counts as control.
CONTROL_WORDS = {
    "state", "fsm", "valid", "vld", "ready", "rdy", "en", "enable", "we", "re",
    "count", "cnt", "counter", "ptr", "pointer", "head", "tail", "credit", "credits",
    "busy", "full", "empty", "done", "last", "first", "start", "req", "gnt", "grant",
    "ack", "abort", "aborting", "err", "error", "timeout", "timer", "pending", "stall",
    "sel", "select", "active", "idle", "fire", "push", "pop", "hit", "match", "free",
    "level", "fill", "run", "go", "kill", "drop", "flush", "inflight", "outstanding",
    "phase", "epoch", "used", "left", "remaining", "beats", "index", "idx", "take",
    "mask", "wait", "hold", "lock", "owner", "status", "stage", "step", "mode",
}

TOKEN = re.compile(
    r"(?P<lit>\d*\s*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+(?:\.\d+)?)"
    r"|(?P<id>[`$]?[A-Za-z_][A-Za-z0-9_$]*)"
    r"|(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|[-+*/%<>!~&|^?:=(){}\[\],;.#@])"
    r"|(?P<space>\s+)"
    r"|(?P<other>.)"
)
PRIMARY_END = {")", "]", "}"}
TERM_FOLLOW = {"|", "||", ")", ";", ",", "?", ":", "}", None}


def log(text):
    print(f"draw: {text}", flush=True)


# ---------------------------------------------------------------------------
# Random source and shuf
# ---------------------------------------------------------------------------


def random_source(key, size):
    """SHA-256 counter stream of the seed and key, `size` bytes long."""
    out = bytearray()
    block = 0
    while len(out) < size:
        out += hashlib.sha256(f"{key}:{block}".encode()).digest()
        block += 1
    return bytes(out[:size])


def shuf(items, key, count=None):
    """Permute `items` (or pick `count` of them) with shuf over a keyed random source."""
    with tempfile.TemporaryDirectory() as tmp:
        source = Path(tmp) / "random"
        source.write_bytes(random_source(key, max(1 << 16, 64 * len(items))))
        command = ["shuf", f"--random-source={source}"]
        if count is not None:
            command.append(f"--head-count={count}")
        text = "".join(f"{index}\n" for index in range(len(items)))
        result = subprocess.run(command, input=text, capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def shuf_version():
    result = subprocess.run(["shuf", "--version"], capture_output=True, text=True, check=True)
    return result.stdout.splitlines()[0]


# ---------------------------------------------------------------------------
# Candidate lines
# ---------------------------------------------------------------------------


def strip_comments(lines):
    """Return the code part of every line, block and line comments removed."""
    code = []
    in_block = False
    for line in lines:
        out = ""
        rest = line
        while rest:
            if in_block:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    rest = rest[end + 2:]
                    in_block = False
                continue
            start_block = rest.find("/*")
            start_line = rest.find("//")
            if start_line >= 0 and (start_block < 0 or start_line < start_block):
                out += rest[:start_line]
                rest = ""
            elif start_block >= 0:
                out += rest[:start_block]
                rest = rest[start_block + 2:]
                in_block = True
            else:
                out += rest
                rest = ""
        code.append(out.rstrip())
    return code


def balance(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
    return depth


ASSIGN = re.compile(r"^(?:assign\s+)?(?P<lhs>\{[^=]*\}|[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*)\s*(?P<op><=|=)(?!=)")
DECL_ASSIGN = re.compile(r"^(?:wire|reg)\b(?:\s+signed)?(?:\s*\[[^\]]*\])?\s+(?P<lhs>[A-Za-z_]\w*)\s*(?P<op>=)(?!=)")
DECL = re.compile(r"^(?:input|output|inout|wire|reg|localparam|parameter|integer|genvar|real|time)\b")
CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
CASE_ITEM = re.compile(r"^(?P<label>(?:[\w']+\s*,\s*)*[\w']+)\s*:(?!:)\s*(?P<rest>.*)$")
INSTANCE_PARAMS = re.compile(r"^[A-Za-z_]\w*\s+#\s*\($")
INSTANCE_PORTS = re.compile(r"^(?:\)\s*)?[A-Za-z_]\w*(?:\s*\[[^\]]*\])?\s*\($")
CONNECTION = re.compile(r"^\.(?P<port>\w+)\s*\((?P<expr>.*)\)\s*,?$")
SKIP = re.compile(
    r"^(?:always|initial|begin|end\b|else\b|endcase|endmodule|endfunction|endtask|generate|endgenerate"
    r"|for\s*\(|while\s*\(|repeat|function|task|`|\$|module|default\s*:\s*begin$)"
)


class Line:
    """One candidate line: where it is, its kind, its class name and its mutable span."""

    def __init__(self, path, number, text, kind, target, start, end, one_line, after_operand=False):
        self.path = path
        self.number = number
        self.text = text
        self.kind = kind
        self.target = target
        self.start = start
        self.end = end
        self.one_line = one_line
        self.after_operand = after_operand


def declarations(code):
    """Map each declared signal to (packed width known as one bit, has unpacked dimension)."""
    table = {}
    pattern = re.compile(
        r"\b(?:input|output|inout)?\s*(?:wire|reg)\b(?:\s+signed)?\s*(?P<range>\[[^\]]*\])?\s*(?P<names>[^;=]*)"
    )
    for text in code:
        match = pattern.search(text)
        if not match:
            continue
        for name in match.group("names").split(","):
            name = name.strip()
            found = re.match(r"([A-Za-z_]\w*)\s*(\[.*\])?", name)
            if found:
                table[found.group(1)] = (match.group("range") is None, found.group(2) is not None)
    return table


def scan(path):
    """Yield the logic lines of one RTL file."""
    lines = path.read_text().splitlines()
    code = strip_comments(lines)
    in_header = False
    in_instance = None
    statement = None
    case_depth = 0
    for index, raw in enumerate(code):
        text = raw.strip()
        number = index + 1
        if not text:
            continue
        offset = len(raw) - len(raw.lstrip())

        # module header and port list
        if in_header:
            if text.startswith(");"):
                in_header = False
            continue
        if re.match(r"^module\b", text):
            in_header = not text.endswith(");")
            continue

        # statement continued from an earlier line
        if statement is not None:
            kind, target, depth = statement
            depth += balance(text)
            ends = text.endswith(";") if kind in ("assign", "decl") else depth <= 0
            if kind != "decl":
                start = offset
                end = offset + len(text)
                if kind == "cond" and depth <= 0:
                    end = offset + text.rfind(")")
                previous = next((line for line in reversed(code[:index]) if line.strip()), "")
                after_operand = bool(re.search(r"[\w)\]}]$", previous.strip()))
                yield Line(path, number, lines[index], "continued", target, start, end, False, after_operand)
            statement = None if ends else (kind, target, depth)
            continue

        # instances
        if in_instance is not None:
            if text.startswith(");"):
                in_instance = None
                continue
            if in_instance == "params":
                if INSTANCE_PORTS.match(text):
                    in_instance = "ports"
                continue
            match = CONNECTION.match(text)
            if match:
                start = offset + text.index("(") + 1
                end = offset + text.rindex(")")
                yield Line(path, number, lines[index], "connection", match.group("port"), start, end, True)
            continue
        if INSTANCE_PARAMS.match(text) and not re.match(r"^module\b", text):
            in_instance = "params"
            continue
        keyword = re.match(r"^(?:for|while|case|casez|if)\b", text)
        if INSTANCE_PORTS.match(text) and not CONDITION.match(text) and not keyword:
            in_instance = "ports"
            continue

        # case blocks
        if re.match(r"^(?:unique\s+)?case[zx]?\s*\(", text):
            case_depth += 1
            continue
        if text.startswith("endcase"):
            case_depth -= 1
            continue

        # conditions
        if CONDITION.match(text):
            open_at = text.index("(")
            depth = balance(text[open_at:].replace("begin", ""))
            if depth > 0:
                statement = ("cond", None, depth)
                yield Line(path, number, lines[index], "condition", None, offset + open_at + 1, offset + len(text), False)
            else:
                close = closing_paren(text, open_at)
                yield Line(path, number, lines[index], "condition", None, offset + open_at + 1, offset + close, True)
            continue

        # declarations with and without an assignment
        match = DECL_ASSIGN.match(text)
        if match:
            start = offset + match.end()
            done = text.endswith(";")
            if not done:
                statement = ("assign", match.group("lhs"), 0)
            yield Line(path, number, lines[index], "assign", match.group("lhs"), start, offset + len(text), done)
            continue
        if DECL.match(text):
            if not text.endswith(";"):
                statement = ("decl", None, 0)
            continue
        if SKIP.match(text):
            continue

        # case items
        if case_depth > 0:
            match = CASE_ITEM.match(text)
            if match and "?" not in match.group("label"):
                rest = match.group("rest")
                label_end = offset + len(match.group("label"))
                inner = ASSIGN.match(rest) if rest and rest != "begin" else None
                if inner:
                    rest_at = offset + text.index(rest, len(match.group("label")))
                    done = text.endswith(";")
                    if not done:
                        statement = ("assign", inner.group("lhs"), 0)
                    yield Line(path, number, lines[index], "case_item", inner.group("lhs"), offset,
                               rest_at + inner.end(), done)
                    # the label and the right-hand side are both mutable
                    yield Line(path, number, lines[index], "case_assign", inner.group("lhs"),
                               rest_at + inner.end(), offset + len(text), done)
                else:
                    yield Line(path, number, lines[index], "case_item", None, offset, label_end, True)
                continue

        # assignments
        match = ASSIGN.match(text)
        if match:
            done = text.endswith(";")
            if not done:
                statement = ("assign", match.group("lhs"), 0)
            yield Line(path, number, lines[index], "assign", match.group("lhs"), offset + match.end(),
                       offset + len(text), done)
            continue


def closing_paren(text, open_at):
    depth = 0
    for position in range(open_at, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return len(text)


# ---------------------------------------------------------------------------
# Operators
# ---------------------------------------------------------------------------


def tokenize(text):
    tokens = []
    for match in TOKEN.finditer(text):
        kind = match.lastgroup
        if kind == "space":
            continue
        tokens.append((kind, match.group(), match.start(), match.end()))
    return tokens


def bracket_depths(tokens):
    """Depth inside [] and any bracket, and whether a token is a replication count."""
    square = 0
    total = 0
    out = []
    for position, (kind, value, _, _) in enumerate(tokens):
        if value in ("(", "[", "{"):
            out.append((square, total))
            total += 1
            square += value == "["
            continue
        if value in (")", "]", "}"):
            total -= 1
            square -= value == "]"
            out.append((square, total))
            continue
        out.append((square, total))
    return out


def replication_counts(tokens):
    """Flag the tokens of every replication count, such as the W - 1 in {(W - 1) {1'b0}}."""
    flags = [False] * len(tokens)
    for position, token in enumerate(tokens):
        if token[1] != "(" or position == 0 or tokens[position - 1][1] != "{":
            continue
        depth = 0
        for scan_at in range(position, len(tokens)):
            if tokens[scan_at][1] == "(":
                depth += 1
            elif tokens[scan_at][1] == ")":
                depth -= 1
                if depth == 0:
                    if scan_at + 1 < len(tokens) and tokens[scan_at + 1][1] == "{":
                        for flag_at in range(position, scan_at + 1):
                            flags[flag_at] = True
                    break
    return flags


def is_operand_end(token):
    if token is None:
        return False
    kind, value = token[0], token[1]
    return kind in ("id", "lit") or value in PRIMARY_END


def primary_end(tokens, position):
    """Index just past the primary starting at `position`, or None."""
    count = len(tokens)
    while position < count and tokens[position][1] in ("!", "~"):
        position += 1
    if position >= count:
        return None
    kind, value = tokens[position][0], tokens[position][1]
    if value in ("(", "{"):
        closing = {"(": ")", "{": "}"}[value]
        depth = 0
        for scan_at in range(position, count):
            if tokens[scan_at][1] in ("(", "{", "["):
                depth += 1
            elif tokens[scan_at][1] in (")", "}", "]"):
                depth -= 1
                if depth == 0:
                    if tokens[scan_at][1] != closing:
                        return None
                    return scan_at + 1
        return None
    if kind not in ("id", "lit"):
        return None
    position += 1
    # selects and function calls
    while position < count and tokens[position][1] in ("[", "("):
        depth = 0
        for scan_at in range(position, count):
            if tokens[scan_at][1] in ("(", "{", "["):
                depth += 1
            elif tokens[scan_at][1] in (")", "}", "]"):
                depth -= 1
                if depth == 0:
                    position = scan_at + 1
                    break
        else:
            return None
    return position


def literal_plus_one(value):
    match = re.fullmatch(r"(\d*)\s*'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", value)
    if match:
        width = int(match.group(1)) if match.group(1) else 32
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        number = int(match.group(4).replace("_", ""), base)
        number = (number + 1) % (1 << width)
        digits = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
        body = format(number, digits)
        if match.group(3).isupper() or (base == 16 and any(c.isupper() for c in match.group(4))):
            body = body.upper()
        return f"{match.group(1)}'{match.group(2)}{match.group(3)}{body}"
    if re.fullmatch(r"\d+", value):
        return str(int(value) + 1)
    return None


def sites(line, widths):
    """Every (operator, new line text) that applies to the line's mutable span."""
    text = line.text
    tokens = [token for token in tokenize(text) if token[2] >= line.start and token[3] <= line.end]
    depths = bracket_depths(tokens)
    replication = replication_counts(tokens)
    found = []

    def replace(start, end, new):
        return text[:start] + new + text[end:]

    for position, (kind, value, start, end) in enumerate(tokens):
        square, _ = depths[position]
        previous = tokens[position - 1] if position > 0 else None
        following = tokens[position + 1] if position + 1 < len(tokens) else None
        at_line_start = position == 0 and line.kind == "continued" and line.after_operand
        binary = is_operand_end(previous) or at_line_start
        if square > 0 or replication[position]:
            continue

        if value in ("==", "!="):
            found.append(("eq_ne", replace(start, end, "!=" if value == "==" else "==")))

        if binary and value in ("&", "|", "&&", "||"):
            swap = {"&": "|", "|": "&", "&&": "||", "||": "&&"}[value]
            found.append(("and_or", replace(start, end, swap)))

        if binary and value in ("+", "-"):
            found.append(("plus_minus", replace(start, end, "-" if value == "+" else "+")))

        if binary and value in ("<", "<=", ">", ">="):
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[value]
            found.append(("relation_boundary", replace(start, end, swap)))

        if kind == "lit" and not (following and following[1] == "{"):
            new = literal_plus_one(value)
            if new is not None:
                found.append(("constant_plus_one", replace(start, end, new)))

        if value in ("!", "~") and following is not None:
            stop = primary_end(tokens, position + 1)
            if stop is not None:
                found.append(("drop_negation", replace(start, end, "")))

        if binary and value in ("|", "||"):
            stop = primary_end(tokens, position + 1)
            after = tokens[stop][1] if stop is not None and stop < len(tokens) else None
            if stop is not None and after in TERM_FOLLOW:
                term_end = tokens[stop - 1][3]
                left, right = text[:start], text[term_end:]
                joined = left + right.lstrip() if not left.strip() else left.rstrip() + right
                found.append(("drop_or_term", joined))

        if value == "?":
            swapped = swap_ternary(text, tokens, position, line.one_line)
            if swapped is not None:
                found.append(("swap_ternary", swapped))

    # invert a whole condition
    if line.kind == "condition" and line.one_line:
        condition = text[line.start:line.end]
        found.append(("invert_condition", text[:line.start] + "!(" + condition + ")" + text[line.end:]))

    # stick a one-bit result
    if line.kind in ("assign", "case_assign") and line.one_line and line.target:
        name = re.match(r"[A-Za-z_]\w*", line.target)
        one_bit, unpacked = widths.get(name.group(0), (False, False)) if name else (False, False)
        selected = "[" in line.target
        if one_bit or (selected and not unpacked and ":" not in line.target):
            right = text[line.start:line.end].strip()
            if right.endswith(";"):
                right = right[:-1].strip()
            right_at = text.index(right, line.start)
            for stuck in ("1'b0", "1'b1"):
                if right != stuck:
                    found.append(("stick_bit", text[:right_at] + stuck + text[right_at + len(right):]))
    unique = {}
    for operator, new in sorted(found, key=lambda site: OPERATORS.index(site[0])):
        if new.strip() != text.strip():
            unique.setdefault(new, operator)
    return [(operator, new) for new, operator in unique.items()]


def swap_ternary(text, tokens, question, one_line):
    """Swap the branches of the ternary at token `question`, when it is all on the line."""
    depth = 0
    colon = None
    nested = 0
    for position in range(question + 1, len(tokens)):
        value = tokens[position][1]
        if value in ("(", "[", "{"):
            depth += 1
        elif value in (")", "]", "}"):
            depth -= 1
            if depth < 0:
                return None
        elif depth == 0 and value == "?":
            nested += 1
        elif depth == 0 and value == ":":
            if nested == 0:
                colon = position
                break
            nested -= 1
    if colon is None:
        return None
    depth = 0
    stop = None
    for position in range(colon + 1, len(tokens)):
        value = tokens[position][1]
        if value in ("(", "[", "{"):
            depth += 1
        elif value in (")", "]", "}"):
            depth -= 1
            if depth < 0:
                stop = position
                break
        elif depth == 0 and value in (",", ";"):
            stop = position
            break
    if stop is None:
        if not one_line:
            return None
        stop = len(tokens)
    if stop == colon + 1 or colon == question + 1:
        return None
    then_start, then_end = tokens[question + 1][2], tokens[colon - 1][3]
    else_start = tokens[colon + 1][2]
    else_end = tokens[stop - 1][3]
    then_text = text[then_start:then_end]
    else_text = text[else_start:else_end]
    return (text[:then_start] + "(" + else_text + ") : (" + then_text + ")" + text[else_end:])


# ---------------------------------------------------------------------------
# Classes
# ---------------------------------------------------------------------------


def classify(line, widths):
    """Control for conditions, one-bit signals and named control state, data otherwise."""
    if line.target is None:
        return "control"
    target = line.target.strip()
    if target.startswith("{"):
        names = re.findall(r"[A-Za-z_]\w*", target)
    else:
        names = [re.match(r"[A-Za-z_]\w*", target).group(0)]
    right = line.text[line.start:line.end]
    for name in names:
        if re.search(rf"\b{name}\b(?:\[[^\]]*\])?\s*[-+]\s*(?:\d*'[dhb])?0*1\b", right):
            return "control"
        one_bit, unpacked = widths.get(name, (False, False))
        selected = "[" in target and not unpacked and ":" not in target and "+:" not in target
        if one_bit or selected:
            return "control"
        if set(name.lower().split("_")) & CONTROL_WORDS:
            return "control"
    return "data"


# ---------------------------------------------------------------------------
# Table
# ---------------------------------------------------------------------------


def unit_of(path):
    for pattern, unit in UNIT_OF_FILE:
        if re.match(pattern, path.stem):
            return unit
    return None


def rtl_units():
    """RTL files of the real units, with the unit each one counts for."""
    files = []
    for path in sorted(RTL.glob("mdo_*.v")):
        if path.name == "mdo_coe_top.v":
            continue
        first = path.read_text().splitlines()[0] if path.stat().st_size else ""
        if "placeholder" in first.lower():
            log(f"skip {path.name}: placeholder")
            continue
        unit = unit_of(path)
        if unit is None:
            log(f"skip {path.name}: no unit bench compiles it")
            continue
        bench = ROOT / BENCHES[unit]
        if not bench.exists():
            log(f"skip {path.name}: bench {BENCHES[unit]} is missing")
            continue
        if f'"{path.stem}"' not in bench.read_text():
            log(f"skip {path.name}: {BENCHES[unit]} does not compile it")
            continue
        files.append((path, unit))
    return files


def candidates(units):
    """Every mutable logic line of the selected units, in file and line order."""
    out = []
    for path, unit in rtl_units():
        if units and unit not in units:
            continue
        widths = declarations(strip_comments(path.read_text().splitlines()))
        merged = {}
        for line in scan(path):
            if line.target and line.target.startswith("unused"):
                continue
            entry = merged.setdefault(line.number, {"line": line, "sites": []})
            entry["sites"] += sites(line, widths)
            if line.kind == "case_assign":
                entry["line"] = line
        for number, entry in sorted(merged.items()):
            if entry["sites"]:
                line = entry["line"]
                out.append({
                    "unit": unit,
                    "file": f"rtl/{path.name}",
                    "line": number,
                    "class": classify(line, widths),
                    "text": line.text,
                    "sites": entry["sites"],
                })
    return out


def read_table(path):
    """Rows and draw count of an existing table."""
    if not path.exists():
        return [], 0
    text = path.read_text()
    draws = sum(1 for line in text.splitlines() if line.startswith("# draw "))
    body = [line for line in text.splitlines() if line and not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("\n".join(body)))), draws


def pick(entry, seed):
    """Choose one operator, then one of its sites, each with shuf."""
    key = f"{seed}:{entry['file']}:{entry['line']}"
    operators = [name for name in OPERATORS if any(op == name for op, _ in entry["sites"])]
    operator = shuf(operators, key + ":operator", count=1)[0]
    choices = [new for op, new in entry["sites"] if op == operator]
    new = shuf(choices, key + ":site", count=1)[0]
    return operator, new


def draw(args):
    table_path = Path(args.table).resolve() if args.table else TABLE
    rows, draws = read_table(table_path)
    if rows and not args.append:
        log(f"{table_path} already holds {len(rows)} rows; use --append to add more")
        return 1
    if args.append and not rows:
        log("nothing to append to; run without --append first")
        return 1
    units = set(args.units.split(",")) if args.units else set()
    unknown = units - set(BENCHES)
    if unknown:
        log(f"unknown units: {', '.join(sorted(unknown))}")
        return 1

    # list and shuffle the candidate lines
    pool = candidates(units)
    taken = {(row["file"], row["old"]) for row in rows} | {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in pool
            if (entry["file"], entry["text"].strip()) not in taken and (entry["file"], str(entry["line"])) not in taken]
    listing = "".join(f"{entry['file']}:{entry['line']}:{entry['text'].strip()}\n" for entry in pool)
    digest = hashlib.sha256(listing.encode()).hexdigest()[:16]
    seed = args.seed or (SEED if draws == 0 else f"{SEED}-{draws + 1}")
    log(f"{len(pool)} candidate lines, {sum(e['class'] == 'control' for e in pool)} control, listing sha256 {digest}")
    order = shuf(pool, f"{seed}:lines")

    # take lines until each class is full
    wanted = {"control": args.control, "data": args.data}
    chosen = []
    for entry in order:
        if wanted[entry["class"]] == 0:
            continue
        wanted[entry["class"]] -= 1
        operator, new = pick(entry, seed)
        chosen.append((entry, operator, new))
        if not any(wanted.values()):
            break
    if any(wanted.values()):
        log(f"ran out of candidate lines, still short of {wanted}")
        return 1

    # write the rows
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    header = (f"# draw {draws + 1}: {shuf_version()} with --random-source set to the SHA-256 counter "
              f"stream of seed \"{seed}\"; units {','.join(sorted(units)) if units else 'all'}; "
              f"{len(pool)} candidate lines, listing sha256 {digest}; "
              f"{args.control} control and {args.data} data rows\n")
    buffer = io.StringIO()
    writer = csv.writer(buffer, lineterminator="\n")
    if not rows:
        writer.writerow(COLUMNS)
    for offset, (entry, operator, new) in enumerate(chosen):
        writer.writerow([next_id + offset, entry["unit"], entry["file"], entry["line"], entry["class"], operator,
                         entry["text"].strip(), new.strip(), BENCHES[entry["unit"]]])
        log(f"{next_id + offset}: {entry['file']}:{entry['line']} {entry['class']} {operator}")
    with table_path.open("a") as table:
        table.write(header + buffer.getvalue())
    log(f"wrote {len(chosen)} rows to {table_path}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--append", action="store_true", help="add rows after the existing ones")
    parser.add_argument("--units", help="comma-separated units to draw from (default: every unit)")
    parser.add_argument("--control", type=int, default=15, help="control rows to draw")
    parser.add_argument("--data", type=int, default=15, help="data rows to draw")
    parser.add_argument("--seed", help="seed of the random source (default: derived from the draw number)")
    parser.add_argument("--table", help="table to write (default: dv/mutants/mutants.csv)")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and their operators only")
    args = parser.parse_args()
    if args.list:
        units = set(args.units.split(",")) if args.units else set()
        for entry in candidates(units):
            operators = sorted({op for op, _ in entry["sites"]})
            print(f"{entry['file']}:{entry['line']} {entry['class']} {','.join(operators)} | {entry['text'].strip()}")
        return 0
    return draw(args)


if __name__ == "__main__":
    sys.exit(main())
