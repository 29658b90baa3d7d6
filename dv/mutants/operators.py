#!/usr/bin/env python3
"""Candidate lines and fault operators for the mutant draw of dv/mutants/draw.sh."""

import argparse
import hashlib
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.environ.get("MUT_TABLE", os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))

# Drawn files, their group and the unit test that owns them
UNIT_OF = {
    "rtl/erm_seq.v": ("control", "seq"),
    "rtl/erm_chk.v": ("control", "seq"),
    "rtl/erm_seq_slots.v": ("control", "seq"),
    "rtl/erm_drain.v": ("control", "drain"),
    "rtl/erm_stage_buf.v": ("control", "stage_buf"),
    "rtl/erm_stage_buf_frame.v": ("control", "stage_buf"),
    "rtl/erm_stage_buf_port.v": ("control", "stage_buf"),
    "rtl/erm_skid.v": ("control", "stage_buf"),
    "rtl/erm_apb_regs.v": ("control", "apb_regs"),
    "rtl/erm_stage.v": ("control", "stage"),
    "rtl/erm_booth_enc.v": ("datapath", "mul_lp"),
    "rtl/erm_booth_pp.v": ("datapath", "mul_lp"),
    "rtl/erm_csa_32.v": ("datapath", "mul_lp"),
    "rtl/erm_csa_tree.v": ("datapath", "mul_lp"),
    "rtl/erm_mul_slice.v": ("datapath", "mul_lp"),
    "rtl/erm_mul_lp.v": ("datapath", "mul_lp"),
    "rtl/erm_unpack_lp.v": ("datapath", "cell_lp"),
    "rtl/erm_align_lp.v": ("datapath", "cell_lp"),
    "rtl/erm_add_lp.v": ("datapath", "cell_lp"),
    "rtl/erm_round_lp.v": ("datapath", "cell_lp"),
    "rtl/erm_lzc.v": ("datapath", "cell_lp"),
    "rtl/erm_cell_lp.v": ("datapath", "cell_lp"),
    "rtl/erm_bhold.v": ("datapath", "stage_buf"),
    "rtl/erm_mod3.v": ("datapath", "mul_lp"),
    "rtl/erm_booth8_enc.v": ("datapath", "mul_dp"),
    "rtl/erm_booth8_pp.v": ("datapath", "mul_dp"),
    "rtl/erm_mul_dp.v": ("datapath", "mul_dp"),
    "rtl/erm_fma_dp_unpack.v": ("datapath", "cell_dp"),
    "rtl/erm_fma_dp_triple.v": ("datapath", "cell_dp"),
    "rtl/erm_fma_dp_align.v": ("datapath", "cell_dp"),
    "rtl/erm_fma_dp_add.v": ("datapath", "cell_dp"),
    "rtl/erm_fma_dp_norm.v": ("datapath", "cell_dp"),
    "rtl/erm_fma_dp_round.v": ("datapath", "cell_dp"),
    "rtl/erm_cell_dp.v": ("datapath", "cell_dp"),
    "rtl/erm_mod3_prefix_dp.v": ("datapath", "cell_dp"),
}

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

OPERATORS = [
    "eq_ne",
    "and_or",
    "invert",
    "const01",
    "off_by_one",
    "rel",
    "drop_not",
    "bitsel",
]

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

SKIP_FIRST = {
    "module", "endmodule", "input", "output", "inout", "parameter",
    "localparam", "function", "endfunction", "task", "endtask", "integer",
    "genvar", "generate", "endgenerate", "begin", "end", "endcase", "always",
    "initial", "for", "`include", "`define", "`ifdef", "`ifndef", "`else",
    "`endif", "assert", "assume", "cover", "property", "bind",
}


class Tok:
    def __init__(self, kind, text, pos):
        self.kind = kind
        self.text = text
        self.pos = pos
        self.square = 0


def strip_comment(line):
    cut = line.find("//")
    return line if cut < 0 else line[:cut]


def tokenize(code):
    toks = []
    square = 0
    for match in TOKEN_RE.finditer(code):
        kind = match.lastgroup
        if kind == "ws":
            continue
        tok = Tok(kind, match.group(), match.start())
        if tok.text == "]":
            square -= 1
        tok.square = square
        if tok.text == "[":
            square += 1
        toks.append(tok)
    return toks


def depth_zero(toks):
    depth = 0
    flags = []
    for tok in toks:
        if tok.text in ")]}":
            depth -= 1
        flags.append(depth == 0)
        if tok.text in "([{":
            depth += 1
    return flags


def matching(toks, index, step):
    pairs = {"(": ")", "[": "]", "{": "}", ")": "(", "]": "[", "}": "{"}
    open_text = toks[index].text
    close_text = pairs[open_text]
    level = 0
    k = index
    while 0 <= k < len(toks):
        if toks[k].text == open_text:
            level += 1
        elif toks[k].text == close_text:
            level -= 1
            if level == 0:
                return k
        k += step
    return None


def region_start(line):
    """Index of the first token that may be mutated, or None for a non-logic line."""
    code = strip_comment(line)
    toks = tokenize(code)
    if not toks:
        return toks, None
    texts = [t.text for t in toks]
    first = texts[0]
    if "assert" in texts or "cover" in texts or any(t.startswith("$") for t in texts):
        return toks, None
    if first in (".", ")", "#") or (len(texts) > 1 and texts[1] == "#"):
        return toks, None
    if first == "end" and "if" not in texts:
        return toks, None
    if first == "else" and "if" not in texts:
        return toks, None
    if first in SKIP_FIRST and first not in ("end",):
        return toks, None
    if re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\s*\)", code):
        return toks, None
    if first in ("end", "else", "if"):
        return toks, texts.index("if") + 1
    if first in ("case", "casez", "casex"):
        return toks, 1
    zero = depth_zero(toks)
    if first in ("wire", "reg", "assign"):
        for k, tok in enumerate(toks):
            if tok.text == "=" and zero[k]:
                return toks, k + 1
        return toks, None
    # Instance header: type name (
    if (
        len(toks) > 2
        and toks[0].kind == "id"
        and toks[1].kind == "id"
        and toks[2].text == "("
    ):
        return toks, None
    for k, tok in enumerate(toks):
        if tok.text == "=" and zero[k]:
            return toks, k + 1
    # Nonblocking assignment, the left side is an lvalue
    for k, tok in enumerate(toks):
        if tok.text == "<=" and zero[k]:
            lhs = [t for j, t in enumerate(toks[:k]) if zero[j]]
            if lhs and all(t.kind == "id" or t.text in "[]{}." for t in lhs):
                return toks, k + 1
            break
    # Case item with a statement, or a continuation line
    return toks, 0


def is_binary_position(toks, k):
    prev = toks[k - 1] if k > 0 else None
    return prev is not None and (prev.kind in ("id", "lit") or prev.text in ")]}")


def parse_literal(text):
    compact = text.replace(" ", "").replace("_", "")
    match = re.match(r"^(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)$", compact)
    if match:
        size = int(match.group(1)) if match.group(1) else None
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        return size, match.group(3), int(match.group(4), base), len(match.group(4))
    if re.match(r"^\d+$", compact):
        return None, None, int(compact), None
    return None


def format_literal(size, base_char, value, digits, signed=""):
    if base_char is None:
        return str(value)
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[base_char.lower()]
    body = ""
    number = value
    while True:
        body = "0123456789abcdef"[number % base] + body
        number //= base
        if number == 0:
            break
    if base != 10 and digits:
        body = body.rjust(digits, "0")
    return f"{size if size else ''}'{signed}{base_char}{body}"


def replace_span(line, tok, text):
    return line[: tok.pos] + text + line[tok.pos + len(tok.text):]


def op_eq_ne(line, toks, start):
    for tok in toks[start:]:
        if tok.text in ("==", "!="):
            return replace_span(line, tok, "!=" if tok.text == "==" else "==")
    return None


def op_and_or(line, toks, start):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    for k in range(start, len(toks)):
        tok = toks[k]
        if tok.text in ("&&", "||"):
            return replace_span(line, tok, swap[tok.text])
        if tok.text in ("&", "|") and is_binary_position(toks, k):
            return replace_span(line, tok, swap[tok.text])
    return None


def op_invert(line, toks, start):
    texts = [t.text for t in toks]
    if start > 0 and texts[start - 1] == "if" and start < len(toks) and texts[start] == "(":
        close = matching(toks, start, 1)
        if close is None:
            return None
        inner_a = toks[start].pos + 1
        inner_b = toks[close].pos
        return line[:inner_a] + "!(" + line[inner_a:inner_b].strip() + ")" + line[inner_b:]
    for k in range(start, len(toks)):
        if toks[k].text != "?":
            continue
        if k == start:
            return None
        last = k - 1
        first = last
        if toks[last].text in (")", "]"):
            first = matching(toks, last, -1)
            if first is None:
                return None
            if toks[last].text == "]":
                while first > 0 and toks[first - 1].text == "]":
                    first = matching(toks, first - 1, -1)
                    if first is None:
                        return None
                first -= 1
                if first < start or toks[first].kind != "id":
                    return None
        elif toks[last].kind not in ("id", "lit"):
            return None
        if first < start:
            return None
        a = toks[first].pos
        b = toks[last].pos + len(toks[last].text)
        return line[:a] + "!(" + line[a:b] + ")" + line[b:]
    return None


def op_const01(line, toks, start):
    for tok in toks[start:]:
        if tok.square == 0 and re.fullmatch(r"1'[bB][01]", tok.text):
            return replace_span(line, tok, tok.text[:-1] + ("1" if tok.text[-1] == "0" else "0"))
    return None


def op_off_by_one(line, toks, start):
    # An increment or decrement by one becomes two
    for k in range(start, len(toks) - 1):
        tok = toks[k]
        nxt = toks[k + 1]
        if tok.text in ("+", "-") and is_binary_position(toks, k) and nxt.kind == "lit":
            parsed = parse_literal(nxt.text)
            if parsed and parsed[2] == 1 and nxt.square == 0:
                size, base_char, _, _ = parsed
                if size == 1:
                    return replace_span(line, nxt, "2'd2")
                return replace_span(line, nxt, format_literal(size, base_char, 2, None))
    # Otherwise the first wider constant moves by one
    for k in range(start, len(toks)):
        tok = toks[k]
        if tok.kind != "lit" or tok.square:
            continue
        if k + 1 < len(toks) and toks[k + 1].text == "{":
            continue
        parsed = parse_literal(tok.text)
        if not parsed:
            continue
        size, base_char, value, digits = parsed
        if size == 1:
            continue
        signed = "s" if re.search(r"'[sS]", tok.text) else ""
        new_value = value + 1
        if size is not None and new_value >= (1 << size):
            new_value = value - 1
        return replace_span(line, tok, format_literal(size, base_char, new_value, digits, signed))
    return None


def op_rel(line, toks, start):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for tok in toks[start:]:
        if tok.text in swap:
            return replace_span(line, tok, swap[tok.text])
    return None


def op_drop_not(line, toks, start):
    for tok in toks[start:]:
        if tok.text in ("~", "!"):
            return replace_span(line, tok, "")
        if tok.text in ("~&", "~|", "~^"):
            return replace_span(line, tok, tok.text[1:])
        if tok.text == "^~":
            return replace_span(line, tok, "^")
    return None


def op_bitsel(line, toks, start):
    for k in range(max(start, 1), len(toks)):
        if toks[k].text != "[":
            continue
        if not (toks[k - 1].kind == "id" or toks[k - 1].text == "]"):
            continue
        close = matching(toks, k, 1)
        if close is None or close == k + 1:
            continue
        inner = toks[k + 1 : close]
        if any(t.text in (":", "+:", "-:") for t in inner):
            continue
        if len(inner) == 1 and inner[0].kind == "lit":
            parsed = parse_literal(inner[0].text)
            if not parsed or parsed[0] is not None:
                continue
            value = parsed[2]
            new_index = str(value - 1 if value > 0 else value + 1)
        else:
            a = inner[0].pos
            b = inner[-1].pos + len(inner[-1].text)
            new_index = line[a:b] + " + 1"
            if len(inner) > 1:
                new_index = "(" + line[a:b] + ") + 1"
        a = toks[k].pos + 1
        b = toks[close].pos
        return line[:a] + new_index + line[b:]
    return None


OPERATOR_FUNCS = {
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
    found = {}
    for name in OPERATORS:
        new = OPERATOR_FUNCS[name](line, toks, start)
        if new is not None and new != line:
            found[name] = new
    return found


def pick_operator(seed, path, lineno, line):
    found = mutations(line)
    if not found:
        return None, None
    digest = hashlib.sha256(f"{seed}:{path}:{lineno}".encode()).digest()
    turn = digest[0] % len(OPERATORS)
    for k in range(len(OPERATORS)):
        name = OPERATORS[(turn + k) % len(OPERATORS)]
        if name in found:
            return name, found[name]
    return None, None


def read_lines(path):
    with open(os.path.join(ROOT, path)) as handle:
        return handle.read().split("\n")


# Table

def read_table():
    header = []
    rows = []
    with open(TABLE) as handle:
        for raw in handle.read().split("\n"):
            if raw.startswith("#") or not raw:
                if raw:
                    header.append(raw)
                continue
            fields = raw.split("\t")
            if fields[0] == "id":
                continue
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(header, rows):
    with open(TABLE, "w") as handle:
        handle.write("\n".join(header) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def candidate_lines(path):
    """Line numbers of logic lines with at least one applicable operator.

    Reset branches are skipped, because their faults mostly hit registers that
    are written before they are read, and so are equivalent. Generate block
    headers are skipped too, since they pick structure at elaboration.
    """
    found = []
    reset_depth = None
    depth = 0
    for lineno, line in enumerate(read_lines(path), 1):
        code = strip_comment(line)
        words = [t.text for t in tokenize(code) if t.kind == "id"]
        opens = words.count("begin")
        closes = words.count("end")
        if reset_depth is None and re.match(r"^\s*if\s*\(\s*!\s*rst_n\s*\)", code):
            reset_depth = depth
        elif reset_depth is not None and depth - closes <= reset_depth:
            reset_depth = None
        in_reset = reset_depth is not None
        depth += opens - closes
        if in_reset or "\t" in line or re.search(r"\bbegin\s*:", code):
            continue
        if mutations(line):
            found.append(lineno)
    return found


def cmd_candidates(args):
    for path in args.files:
        if path not in UNIT_OF:
            sys.exit(f"mutate: {path} is not a drawn file")
        for lineno in candidate_lines(path):
            print(f"{path}:{lineno}")


def cmd_pick(args):
    if os.path.exists(TABLE):
        header, rows = read_table()
    else:
        header, rows = HEADER.rstrip("\n").split("\n"), []
    taken = {(r["file"], r["old"]) for r in rows}
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    first_id = next_id
    drawn = []
    for entry in sys.stdin.read().split():
        path, lineno = entry.rsplit(":", 1)
        drawn.append((path, int(lineno)))
    order = list(UNIT_OF)
    drawn.sort(key=lambda d: (UNIT_OF[d[0]][0] != "control", order.index(d[0]), d[1]))
    for path, lineno in drawn:
        line = read_lines(path)[lineno - 1]
        if (path, line) in taken:
            continue
        name, new = pick_operator(args.seed, path, lineno, line)
        if name is None:
            sys.exit(f"mutate: no operator applies to {path}:{lineno}")
        rows.append(
            {
                "id": f"m{next_id:02d}",
                "file": path,
                "line": str(lineno),
                "test": UNIT_OF[path][1],
                "operator": name,
                "old": line,
                "new": new,
                "status": "pending",
                "reason": "",
            }
        )
        next_id += 1
    added = [r["id"] for r in rows[len(rows) - (next_id - first_id):]]
    if added:
        header.append(f"# Draw with seed {args.seed}: {added[0]} to {added[-1]}")
    write_table(header, rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="cmd", required=True)

    p = sub.add_parser("candidates", help="list candidate lines as file:line")
    p.add_argument("files", nargs="+")
    p.set_defaults(func=cmd_candidates)

    p = sub.add_parser("pick", help="add drawn file:line entries from stdin to the table")
    p.add_argument("--seed", required=True)
    p.set_defaults(func=cmd_pick)

    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()
