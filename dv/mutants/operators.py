#!/usr/bin/env python3
"""Candidate lines and fault operators for the mutant draw of dv/mutants/draw.sh."""

import hashlib
import os
import re
import sys
from collections import namedtuple

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.environ.get("MUT_TABLE", os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
COLUMNS = ["id", "file", "line", "test", "operator", "old", "new", "status", "reason"]

# Drawn files with their group and unit test. New rows are numbered control
# first, then in this order, so entries are only ever appended.
DRAWN = [
    ("control", "seq", "seq chk seq_slots"),
    ("control", "drain", "drain"),
    ("control", "stage_buf", "stage_buf stage_buf_frame stage_buf_port skid"),
    ("control", "apb_regs", "apb_regs"),
    ("control", "stage", "stage"),
    ("datapath", "mul_lp", "booth_enc booth_pp csa_32 csa_tree mul_slice mul_lp"),
    ("datapath", "cell_lp", "unpack_lp align_lp add_lp round_lp lzc cell_lp"),
    ("datapath", "stage_buf", "bhold"),
    ("datapath", "mul_lp", "mod3"),
    ("datapath", "mul_dp", "booth8_enc booth8_pp mul_dp"),
    ("datapath", "cell_dp", "fma_dp_unpack fma_dp_triple fma_dp_align fma_dp_add fma_dp_norm"),
    ("datapath", "cell_dp", "fma_dp_round cell_dp mod3_prefix_dp"),
    ("datapath", "cell_lp", "sr_lp"),
    ("datapath", "mul_lp", "dot4_lp"),
]
UNIT_OF = {f"rtl/erm_{name}.v": (group, test) for group, test, names in DRAWN for name in names.split()}

# A draw can send a file's rows to another unit test, for example the LP lines
# of erm_stage.v to stage_lp
TEST_OF = dict(item.split("=", 1) for item in os.environ.get("DRAW_TESTS", "").split())

# Longest operators first
TOKEN = re.compile(r"""
    (?P<ws>\s+)
  | (?P<lit>\d+\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d[\d_]*)
  | (?P<id>[A-Za-z_`$][\w$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*|.)
    """, re.VERBOSE)
RESET_IF = r"^\s*if\s*\(\s*!\s*rst_n\s*\)"
SKIP_FIRST = set("""module endmodule input output inout parameter localparam function endfunction
    task endtask integer genvar generate endgenerate begin endcase always initial for `include
    `define `ifdef `ifndef `else `endif assert assume cover property bind""".split())
PAIRS = {"(": ")", "[": "]", "{": "}", ")": "(", "]": "[", "}": "{"}


Token = namedtuple("Token", "kind text pos square")


def tokenize(code):
    tokens, square = [], 0
    for match in TOKEN.finditer(code):
        if match.lastgroup != "ws":
            square -= match.group() == "]"
            tokens.append(Token(match.lastgroup, match.group(), match.start(), square))
            square += match.group() == "["
    return tokens


def matching(tokens, index, step):
    # Index of the bracket that closes (step 1) or opens (step -1) tokens[index]
    here, level = tokens[index].text, 0
    while 0 <= index < len(tokens):
        level += (tokens[index].text == here) - (tokens[index].text == PAIRS[here])
        if level == 0:
            return index
        index += step


def region_start(line):
    # Tokens of a line and the first one a fault may change, None for no logic
    code = line.split("//", 1)[0]
    tokens = tokenize(code)
    texts = [token.text for token in tokens]
    if not tokens or "assert" in texts or "cover" in texts or any(t[0] == "$" for t in texts):
        return tokens, None
    first = texts[0]
    if first in (".", ")", "#") or texts[1:2] == ["#"] or re.match(RESET_IF, code) or \
            (first in ("end", "else") and "if" not in texts) or (first in SKIP_FIRST and first != "end"):
        return tokens, None
    if first in ("end", "else", "if"):
        return tokens, texts.index("if") + 1
    if first in ("case", "casez", "casex"):
        return tokens, 1
    zero, depth = [], 0
    for token in tokens:
        depth -= token.text in (")", "]", "}")
        zero.append(depth == 0)
        depth += token.text in ("(", "[", "{")
    equals = [k for k, token in enumerate(tokens) if token.text == "=" and zero[k]]
    if first in ("wire", "reg", "assign"):
        return tokens, equals[0] + 1 if equals else None

    # Instance header: type name (
    if len(tokens) > 2 and tokens[0].kind == tokens[1].kind == "id" and tokens[2].text == "(":
        return tokens, None
    if equals:
        return tokens, equals[0] + 1
    for k, token in enumerate(tokens):
        if token.text == "<=" and zero[k]:
            lhs = [t for j, t in enumerate(tokens[:k]) if zero[j]]
            if lhs and all(t.kind == "id" or t.text in "[]{}." for t in lhs):
                return tokens, k + 1
            break
    # Case item with a statement, or a continuation line
    return tokens, 0


def binary(tokens, k):
    return k > 0 and (tokens[k - 1].kind in ("id", "lit") or tokens[k - 1].text in ")]}")


def parse_literal(text):
    compact = text.replace(" ", "").replace("_", "")
    match = re.match(r"^(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)$", compact)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        return (int(match.group(1)) if match.group(1) else None, match.group(3),
                int(match.group(4), base), len(match.group(4)))
    return (None, None, int(compact), None) if re.match(r"^\d+$", compact) else None


def format_literal(size, base, value, digits, signed=""):
    if base is None:
        return str(value)
    body = format(value, {"b": "b", "o": "o", "d": "d", "h": "x"}[base.lower()])
    body = body.rjust(digits, "0") if base.lower() != "d" and digits else body
    return f"{size if size else ''}'{signed}{base}{body}"


def replace(line, token, text):
    return line[:token.pos] + text + line[token.pos + len(token.text):]


def swap_first(table, applies=lambda tokens, k: True):
    def operator(line, tokens, start):
        for k in range(start, len(tokens)):
            if tokens[k].text in table and applies(tokens, k):
                return replace(line, tokens[k], table[tokens[k].text])
    return operator


def invert(line, tokens, start):
    # An if condition, or the operand in front of the first ?, becomes !( )
    if 0 < start < len(tokens) and tokens[start - 1].text == "if" and tokens[start].text == "(":
        close = matching(tokens, start, 1)
        if close is None:
            return None
        a, b = tokens[start].pos + 1, tokens[close].pos
        return line[:a] + "!(" + line[a:b].strip() + ")" + line[b:]
    ask = next((k for k in range(start, len(tokens)) if tokens[k].text == "?"), None)
    if ask is None or ask == start:
        return None
    last = first = ask - 1
    if tokens[last].text in (")", "]"):
        first = matching(tokens, last, -1)
        # Back over every select to the name in front of them
        while first and tokens[last].text == "]" and tokens[first - 1].text == "]":
            first = matching(tokens, first - 1, -1)
        if first is None:
            return None
        if tokens[last].text == "]":
            first -= 1
            if first < start or tokens[first].kind != "id":
                return None
    elif tokens[last].kind not in ("id", "lit"):
        return None
    if first < start:
        return None
    a, b = tokens[first].pos, tokens[last].pos + len(tokens[last].text)
    return line[:a] + "!(" + line[a:b] + ")" + line[b:]


def off_by_one(line, tokens, start):
    # A step of one becomes two, or else the first wider constant outside a
    # select or replication moves by one
    for k in range(start, len(tokens) - 1):
        step = tokens[k + 1]
        if tokens[k].text in ("+", "-") and binary(tokens, k) and step.kind == "lit":
            parsed = parse_literal(step.text)
            if parsed and parsed[2] == 1 and step.square == 0:
                two = "2'd2" if parsed[0] == 1 else format_literal(parsed[0], parsed[1], 2, None)
                return replace(line, step, two)
    for k, token in enumerate(tokens[start:], start):
        if token.kind != "lit" or token.square or (k + 1 < len(tokens) and tokens[k + 1].text == "{"):
            continue
        parsed = parse_literal(token.text)
        if not parsed or parsed[0] == 1:
            continue
        size, base, value, digits = parsed
        value = value - 1 if size is not None and value + 1 >= (1 << size) else value + 1
        signed = "s" if re.search(r"'[sS]", token.text) else ""
        return replace(line, token, format_literal(size, base, value, digits, signed))


def bit_select(line, tokens, start):
    # The index of the first single-bit select moves to its neighbour
    for k in range(max(start, 1), len(tokens)):
        if tokens[k].text != "[" or not (tokens[k - 1].kind == "id" or tokens[k - 1].text == "]"):
            continue
        close = matching(tokens, k, 1)
        if close is None or close == k + 1:
            continue
        inner = tokens[k + 1:close]
        if any(t.text in (":", "+:", "-:") for t in inner):
            continue
        if len(inner) == 1 and inner[0].kind == "lit":
            parsed = parse_literal(inner[0].text)
            if not parsed or parsed[0] is not None:
                continue
            index = str(parsed[2] - 1 if parsed[2] > 0 else parsed[2] + 1)
        else:
            index = line[inner[0].pos:inner[-1].pos + len(inner[-1].text)]
            index = (f"({index})" if len(inner) > 1 else index) + " + 1"
        return line[:tokens[k].pos + 1] + index + line[tokens[close].pos:]


# The pick rotates through this order, so it is fixed
OPERATORS = {
    "eq_ne": swap_first({"==": "!=", "!=": "=="}),
    "and_or": swap_first({"&&": "||", "||": "&&", "&": "|", "|": "&"},
                         lambda tokens, k: len(tokens[k].text) == 2 or binary(tokens, k)),
    "invert": invert,
    "const01": swap_first({"1'b0": "1'b1", "1'b1": "1'b0", "1'B0": "1'B1", "1'B1": "1'B0"},
                          lambda tokens, k: tokens[k].square == 0),
    "off_by_one": off_by_one,
    "rel": swap_first({"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    "drop_not": swap_first({"~": "", "!": "", "~&": "&", "~|": "|", "~^": "^", "^~": "^"}),
    "bitsel": bit_select,
}


def mutations(line):
    tokens, start = region_start(line)
    if start is None or start >= len(tokens):
        return {}
    found = {name: operator(line, tokens, start) for name, operator in OPERATORS.items()}
    return {name: new for name, new in found.items() if new not in (None, line)}


def candidates(path):
    # Reset branches are left out, because their faults mostly hit registers
    # written before they are read and so are equivalent, and so are generate
    # block headers
    found, reset_depth, depth = [], None, 0
    for number, line in enumerate(open(os.path.join(ROOT, path)).read().split("\n"), 1):
        code = line.split("//", 1)[0]
        words = [token.text for token in tokenize(code) if token.kind == "id"]
        closes = words.count("end")
        if reset_depth is None and re.match(RESET_IF, code):
            reset_depth = depth
        elif reset_depth is not None and depth - closes <= reset_depth:
            reset_depth = None
        depth += words.count("begin") - closes
        if reset_depth is None and "\t" not in line and not re.search(r"\bbegin\s*:", code) \
                and mutations(line):
            found.append(number)
    return found


def pick(seed):
    if not os.path.exists(TABLE):
        sys.exit(f"mutate: {TABLE} not found")
    lines = [raw for raw in open(TABLE).read().split("\n") if raw and raw.split("\t")[0] != "id"]
    header = [raw for raw in lines if raw.startswith("#")]
    rows = [dict(zip(COLUMNS, raw.split("\t") + [""] * len(COLUMNS)))
            for raw in lines if not raw.startswith("#")]
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    order = list(UNIT_OF)
    entries = sys.stdin.read().split()
    for entry in entries:
        if not re.fullmatch(r"(.+):\d+", entry) or entry.rsplit(":", 1)[0] not in UNIT_OF:
            sys.exit(f"mutate: {entry} is not a line of a drawn file")
    drawn = sorted(((path, int(number)) for path, number in (entry.rsplit(":", 1) for entry in entries)),
                   key=lambda d: (UNIT_OF[d[0]][0] != "control", order.index(d[0]), d[1]))
    added = []
    for path, number in drawn:
        line = open(os.path.join(ROOT, path)).read().split("\n")[number - 1]
        if (path, line) in taken:
            continue

        # Each line starts its turn through the operators at a place set by the seed
        found = mutations(line)
        turn = hashlib.sha256(f"{seed}:{path}:{number}".encode()).digest()[0] % len(OPERATORS)
        name = next((name for name in list(OPERATORS)[turn:] + list(OPERATORS)[:turn] if name in found), None)
        if name is None:
            sys.exit(f"mutate: no operator applies to {path}:{number}")
        added.append(f"m{next_id + len(added):02d}")
        test = TEST_OF.get(path, UNIT_OF[path][1])
        rows.append(dict(zip(COLUMNS, [added[-1], path, str(number), test, name, line,
                                       found[name], "pending", ""])))
    if added:
        header.append(f"# Draw with seed {seed}: {added[0]} to {added[-1]}")
    with open(TABLE, "w") as handle:
        handle.write("\n".join(header + ["\t".join(COLUMNS)]) + "\n")
        handle.writelines("\t".join(row[c] for c in COLUMNS) + "\n" for row in rows)


if sys.argv[1:3] == ["pick", "--seed"] and len(sys.argv) == 4:
    pick(sys.argv[3])
elif sys.argv[1:2] == ["candidates"] and len(sys.argv) > 2:
    for path in sys.argv[2:]:
        if path not in UNIT_OF:
            sys.exit(f"mutate: {path} is not a drawn file")
        for number in candidates(path):
            print(f"{path}:{number}")
else:
    sys.exit("usage: operators.py candidates FILE... | pick --seed SEED")
