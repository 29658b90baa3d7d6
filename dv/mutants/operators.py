#!/usr/bin/env python3
"""Candidate lines and fault operators for the mutant draw of dv/mutants/draw.sh."""

import argparse
import hashlib
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.environ.get("MUT_TABLE", os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))

# Drawn files with their group and unit test. A draw's new rows are numbered
# control first, then in this order, so entries are only ever appended.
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
]
UNIT_OF = {f"rtl/erm_{name}.v": (group, test)
           for group, test, names in DRAWN for name in names.split()}

COLUMNS = ["id", "file", "line", "test", "operator", "old", "new", "status", "reason"]

HEADER = """\
# Deliberate test bugs for the mutation campaign. Never apply them to rtl/.
# Each row is one planted one-line fault. It is applied to a copy of rtl/ and
# dv/ in the build folder and run against the unit test in the test column,
# with the sampled sweeps of make test (UNIT_ARGS in dv/unit/unit.mk).
# Lines were drawn by dv/mutants/draw.sh with shuf and a fixed seed, 15 from
# the control files and 15 from the datapath files. Not drawn: erm_stage.v and
# erm_dpas.v (reached only by the top-level tests) and the erm_ram_1r1w.v and
# erm_rst_sync.v wrappers. Rows are only added by later draws, and a row is
# removed only when its mutant does not build or its line is gone.
# Status: killed, survived (waived when the reason column says why), no-build.
"""

# Tokens, longest operators first
TOKEN_RE = re.compile(
    r"""
    (?P<ws>\s+)
  | (?P<lit>\d+\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d[\d_]*)
  | (?P<id>[A-Za-z_`$][\w$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*|.)
    """,
    re.VERBOSE,
)
RESET_IF = r"^\s*if\s*\(\s*!\s*rst_n\s*\)"

# Lines that start with these hold no logic to mutate
SKIP_FIRST = set("""module endmodule input output inout parameter localparam function
    endfunction task endtask integer genvar generate endgenerate begin endcase always
    initial for `include `define `ifdef `ifndef `else `endif assert assume cover property
    bind""".split())


class Tok:
    def __init__(self, kind, text, pos, square):
        self.kind, self.text, self.pos, self.square = kind, text, pos, square


def strip_comment(line):
    return line.split("//", 1)[0]


def tokenize(code):
    """Tokens without white space, each with its depth in square brackets."""
    toks, square = [], 0
    for match in TOKEN_RE.finditer(code):
        kind, text = match.lastgroup, match.group()
        if kind == "ws":
            continue
        square -= text == "]"
        toks.append(Tok(kind, text, match.start(), square))
        square += text == "["
    return toks


def depth_zero(toks):
    depth, flags = 0, []
    for tok in toks:
        depth -= tok.text in (")", "]", "}")
        flags.append(depth == 0)
        depth += tok.text in ("(", "[", "{")
    return flags


def matching(toks, index, step):
    """Index of the bracket that closes (step 1) or opens (step -1) toks[index]."""
    pairs = {"(": ")", "[": "]", "{": "}", ")": "(", "]": "[", "}": "{"}
    here, there = toks[index].text, pairs[toks[index].text]
    level, k = 0, index
    while 0 <= k < len(toks):
        level += (toks[k].text == here) - (toks[k].text == there)
        if level == 0:
            return k
        k += step
    return None


def region_start(line):
    """Tokens of a line and the first one a fault may change, None for no logic."""
    code = strip_comment(line)
    toks = tokenize(code)
    texts = [t.text for t in toks]
    if not toks or "assert" in texts or "cover" in texts or any(t[0] == "$" for t in texts):
        return toks, None
    first = texts[0]
    if first in (".", ")", "#") or texts[1:2] == ["#"]:
        return toks, None
    if (first in ("end", "else") and "if" not in texts) or (first in SKIP_FIRST and first != "end"):
        return toks, None
    if re.match(RESET_IF, code):
        return toks, None
    if first in ("end", "else", "if"):
        return toks, texts.index("if") + 1
    if first in ("case", "casez", "casex"):
        return toks, 1
    zero = depth_zero(toks)
    equals = [k for k, t in enumerate(toks) if t.text == "=" and zero[k]]
    if first in ("wire", "reg", "assign"):
        return toks, equals[0] + 1 if equals else None
    # Instance header: type name (
    if len(toks) > 2 and toks[0].kind == toks[1].kind == "id" and toks[2].text == "(":
        return toks, None
    if equals:
        return toks, equals[0] + 1
    # Nonblocking assignment to an lvalue
    for k, tok in enumerate(toks):
        if tok.text == "<=" and zero[k]:
            lhs = [t for j, t in enumerate(toks[:k]) if zero[j]]
            if lhs and all(t.kind == "id" or t.text in "[]{}." for t in lhs):
                return toks, k + 1
            break
    # Case item with a statement, or a continuation line
    return toks, 0


def binary_position(toks, k):
    return k > 0 and (toks[k - 1].kind in ("id", "lit") or toks[k - 1].text in ")]}")


def parse_literal(text):
    """(size, base letter, value, digit count) of a literal, or None."""
    compact = text.replace(" ", "").replace("_", "")
    match = re.match(r"^(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)$", compact)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        size = int(match.group(1)) if match.group(1) else None
        return size, match.group(3), int(match.group(4), base), len(match.group(4))
    if re.match(r"^\d+$", compact):
        return None, None, int(compact), None
    return None


def format_literal(size, base_char, value, digits, signed=""):
    if base_char is None:
        return str(value)
    body = format(value, {"b": "b", "o": "o", "d": "d", "h": "x"}[base_char.lower()])
    if base_char.lower() != "d" and digits:
        body = body.rjust(digits, "0")
    return f"{size if size else ''}'{signed}{base_char}{body}"


def replace_span(line, tok, text):
    return line[:tok.pos] + text + line[tok.pos + len(tok.text):]


def swap_first(line, toks, start, table, applies=lambda k: True):
    """The first token in table from start, replaced by its entry."""
    for k in range(start, len(toks)):
        if toks[k].text in table and applies(k):
            return replace_span(line, toks[k], table[toks[k].text])
    return None


def op_eq_ne(line, toks, start):
    return swap_first(line, toks, start, {"==": "!=", "!=": "=="})


def op_and_or(line, toks, start):
    table = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    return swap_first(line, toks, start, table,
                      lambda k: len(toks[k].text) == 2 or binary_position(toks, k))


def op_rel(line, toks, start):
    return swap_first(line, toks, start, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"})


def op_drop_not(line, toks, start):
    table = {"~": "", "!": "", "~&": "&", "~|": "|", "~^": "^", "^~": "^"}
    return swap_first(line, toks, start, table)


def op_const01(line, toks, start):
    table = {"1'b0": "1'b1", "1'b1": "1'b0", "1'B0": "1'B1", "1'B1": "1'B0"}
    return swap_first(line, toks, start, table, lambda k: toks[k].square == 0)


def op_invert(line, toks, start):
    """An if condition, or the operand in front of the first ?, becomes !( )."""
    if 0 < start < len(toks) and toks[start - 1].text == "if" and toks[start].text == "(":
        close = matching(toks, start, 1)
        if close is None:
            return None
        a, b = toks[start].pos + 1, toks[close].pos
        return line[:a] + "!(" + line[a:b].strip() + ")" + line[b:]
    ask = next((k for k in range(start, len(toks)) if toks[k].text == "?"), None)
    if ask is None or ask == start:
        return None
    last = first = ask - 1
    if toks[last].text in (")", "]"):
        first = matching(toks, last, -1)
        # Back over every select to the name in front of them
        while first and toks[last].text == "]" and toks[first - 1].text == "]":
            first = matching(toks, first - 1, -1)
        if first is None:
            return None
        if toks[last].text == "]":
            first -= 1
            if first < start or toks[first].kind != "id":
                return None
    elif toks[last].kind not in ("id", "lit"):
        return None
    if first < start:
        return None
    a, b = toks[first].pos, toks[last].pos + len(toks[last].text)
    return line[:a] + "!(" + line[a:b] + ")" + line[b:]


def op_off_by_one(line, toks, start):
    """An increment or decrement by one becomes two, or else the first wider
    constant outside a select or replication moves by one."""
    for k in range(start, len(toks) - 1):
        nxt = toks[k + 1]
        if toks[k].text in ("+", "-") and binary_position(toks, k) and nxt.kind == "lit":
            parsed = parse_literal(nxt.text)
            if parsed and parsed[2] == 1 and nxt.square == 0:
                two = "2'd2" if parsed[0] == 1 else format_literal(parsed[0], parsed[1], 2, None)
                return replace_span(line, nxt, two)
    for k, tok in enumerate(toks[start:], start):
        if tok.kind != "lit" or tok.square or (k + 1 < len(toks) and toks[k + 1].text == "{"):
            continue
        parsed = parse_literal(tok.text)
        if not parsed or parsed[0] == 1:
            continue
        size, base_char, value, digits = parsed
        signed = "s" if re.search(r"'[sS]", tok.text) else ""
        new_value = value + 1
        if size is not None and new_value >= (1 << size):
            new_value = value - 1
        return replace_span(line, tok, format_literal(size, base_char, new_value, digits, signed))
    return None


def op_bitsel(line, toks, start):
    """The index of the first single-bit select moves to its neighbour."""
    for k in range(max(start, 1), len(toks)):
        if toks[k].text != "[" or not (toks[k - 1].kind == "id" or toks[k - 1].text == "]"):
            continue
        close = matching(toks, k, 1)
        if close is None or close == k + 1:
            continue
        inner = toks[k + 1:close]
        if any(t.text in (":", "+:", "-:") for t in inner):
            continue
        if len(inner) == 1 and inner[0].kind == "lit":
            parsed = parse_literal(inner[0].text)
            if not parsed or parsed[0] is not None:
                continue
            new_index = str(parsed[2] - 1 if parsed[2] > 0 else parsed[2] + 1)
        else:
            index = line[inner[0].pos:inner[-1].pos + len(inner[-1].text)]
            new_index = (f"({index})" if len(inner) > 1 else index) + " + 1"
        return line[:toks[k].pos + 1] + new_index + line[toks[close].pos:]
    return None


# The pick rotates through this order, so it is fixed
OPERATORS = {
    "eq_ne": op_eq_ne,
    "and_or": op_and_or,
    "invert": op_invert,
    "const01": op_const01,
    "off_by_one": op_off_by_one,
    "rel": op_rel,
    "drop_not": op_drop_not,
    "bitsel": op_bitsel,
}


def mutations(line):
    toks, start = region_start(line)
    if start is None or start >= len(toks):
        return {}
    found = {name: op(line, toks, start) for name, op in OPERATORS.items()}
    return {name: new for name, new in found.items() if new is not None and new != line}


def pick_operator(seed, path, lineno, line):
    found = mutations(line)
    names = list(OPERATORS)
    turn = hashlib.sha256(f"{seed}:{path}:{lineno}".encode()).digest()[0] % len(names)
    for name in names[turn:] + names[:turn]:
        if name in found:
            return name, found[name]
    return None, None


def read_lines(path):
    with open(os.path.join(ROOT, path)) as handle:
        return handle.read().split("\n")


def candidate_lines(path):
    """Logic lines with at least one operator. Reset branches are skipped,
    because their faults mostly hit registers that are written before they are
    read, and so are equivalent, and so are generate block headers."""
    found, reset_depth, depth = [], None, 0
    for lineno, line in enumerate(read_lines(path), 1):
        code = strip_comment(line)
        words = [t.text for t in tokenize(code) if t.kind == "id"]
        closes = words.count("end")
        if reset_depth is None and re.match(RESET_IF, code):
            reset_depth = depth
        elif reset_depth is not None and depth - closes <= reset_depth:
            reset_depth = None
        depth += words.count("begin") - closes
        if reset_depth is not None or "\t" in line or re.search(r"\bbegin\s*:", code):
            continue
        if mutations(line):
            found.append(lineno)
    return found


def read_table():
    header, rows = [], []
    with open(TABLE) as handle:
        for raw in handle.read().split("\n"):
            if raw.startswith("#"):
                header.append(raw)
            elif raw and raw.split("\t")[0] != "id":
                fields = raw.split("\t")
                rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return header, rows


def cmd_candidates(args):
    for path in args.files:
        if path not in UNIT_OF:
            sys.exit(f"mutate: {path} is not a drawn file")
        for lineno in candidate_lines(path):
            print(f"{path}:{lineno}")


def cmd_pick(args):
    header, rows = read_table() if os.path.exists(TABLE) else (HEADER.rstrip("\n").split("\n"), [])
    taken = {(r["file"], r["old"]) for r in rows}
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    order = list(UNIT_OF)
    drawn = [(path, int(lineno)) for path, lineno in
             (entry.rsplit(":", 1) for entry in sys.stdin.read().split())]
    drawn.sort(key=lambda d: (UNIT_OF[d[0]][0] != "control", order.index(d[0]), d[1]))
    added = []
    for path, lineno in drawn:
        line = read_lines(path)[lineno - 1]
        if (path, line) in taken:
            continue
        name, new = pick_operator(args.seed, path, lineno, line)
        if name is None:
            sys.exit(f"mutate: no operator applies to {path}:{lineno}")
        added.append(f"m{next_id + len(added):02d}")
        rows.append(dict(zip(COLUMNS, [added[-1], path, str(lineno), UNIT_OF[path][1], name,
                                       line, new, "pending", ""])))
    if added:
        header.append(f"# Draw with seed {args.seed}: {added[0]} to {added[-1]}")
    with open(TABLE, "w") as handle:
        handle.write("\n".join(header + ["\t".join(COLUMNS)]) + "\n")
        handle.writelines("\t".join(row[c] for c in COLUMNS) + "\n" for row in rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="cmd", required=True)
    candidates = sub.add_parser("candidates", help="list candidate lines as file:line")
    candidates.add_argument("files", nargs="+")
    candidates.set_defaults(func=cmd_candidates)
    pick = sub.add_parser("pick", help="add drawn file:line entries from stdin to the table")
    pick.add_argument("--seed", required=True)
    pick.set_defaults(func=cmd_pick)
    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()
