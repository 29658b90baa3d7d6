#!/usr/bin/env python3
"""Mutation campaign: candidate lines, fault operators, and mutant runs on copies."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import subprocess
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

MAX_WAIVERS = 2

COLUMNS = ["id", "file", "line", "test", "operator", "old", "new", "status", "reason"]

HEADER = """\
# Deliberate test bugs for the mutation campaign. Never apply them to rtl/.
# Each row is one planted one-line fault. It is applied to a copy of rtl/ and
# dv/ in the build folder and run against the unit test in the test column.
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


# Mutant runs

def locate(row, lines):
    """Line index of the row's old text, at its line number or the nearest copy."""
    want = int(row["line"]) - 1
    if 0 <= want < len(lines) and lines[want] == row["old"]:
        return want
    hits = [k for k, text in enumerate(lines) if text == row["old"]]
    if not hits:
        return None
    return min(hits, key=lambda k: abs(k - want))


def copy_tree(dest, source=ROOT):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc")
    for sub in ("rtl", "dv"):
        shutil.copytree(os.path.join(source, sub), os.path.join(dest, sub), ignore=ignore)


def apply_row(row, dest, source=ROOT):
    copy_tree(dest, source)
    target = os.path.join(dest, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    where = locate(row, lines)
    if where is None:
        return None
    lines[where] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return where + 1


def verdict(text, status):
    lines = [l for l in text.split("\n") if l.strip()]
    if any(l.strip() == "TEST FAILED" for l in lines):
        return "killed", "TEST FAILED"
    for l in lines:
        if re.search(r"%(Error|Fatal)", l) and re.search(r"Assertion failed|\$fatal|\$error", l):
            return "killed", l.strip()[:120]
    verdicts = [l.strip() for l in lines if l.strip() in ("TEST PASSED", "TEST FAILED")]
    if verdicts and verdicts[-1] == "TEST PASSED" and status == 0:
        return "survived", "TEST PASSED"
    if any(re.search(r"%(Error|Fatal)", l) for l in lines):
        return "killed", [l for l in lines if re.search(r"%(Error|Fatal)", l)][0].strip()[:120]
    return "crash", f"exit {status} without a verdict"


def run_one(job, opts):
    work = os.path.join(opts.build, job["id"])
    root = os.path.join(work, "root")
    if job["base"]:
        copy_tree(root, opts.snapshot)
        where = "-"
    else:
        where = apply_row(job, root, opts.snapshot)
        if where is None:
            return "gone", "line not found"
    test = job["test"]
    obj = os.path.join(work, "obj")
    run_dir = os.path.join(work, "run")
    os.makedirs(run_dir, exist_ok=True)
    build_cmd = (
        [opts.verilator]
        + shlex.split(opts.vflags)
        + ["-f", f"dv/unit/{test}/files.f", "--top-module", f"tb_{test}",
           "-Mdir", obj, "-o", f"tb_{test}"]
    )
    with open(os.path.join(work, "build.log"), "w") as log:
        try:
            done = subprocess.run(build_cmd, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=opts.build_timeout)
        except subprocess.TimeoutExpired:
            return "timeout", f"build not done in {opts.build_timeout} s"
    if done.returncode != 0:
        return "no-build", f"build failed at line {where}"
    env = dict(os.environ, PY=opts.python, ROOT=root)
    run_cmd = (
        [os.path.join(obj, f"tb_{test}")]
        + shlex.split(opts.run_flags)
        + [f"+root={root}", f"+build={run_dir}"]
        + shlex.split(os.environ.get(f"UNIT_ARGS_{test}", ""))
    )
    try:
        done = subprocess.run(run_cmd, cwd=run_dir, env=env, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=opts.run_timeout)
        text = done.stdout.decode(errors="replace")
        status = done.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode(errors="replace")
        status = None
    with open(os.path.join(run_dir, "run.log"), "w") as log:
        log.write(text)
    if status is None:
        return "timeout", f"no verdict in {opts.run_timeout} s"
    result, detail = verdict(text, status)
    if not opts.keep:
        shutil.rmtree(obj, ignore_errors=True)
    return result, detail


def run_jobs(jobs, opts):
    results = {}
    width = max(len(j["id"]) for j in jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = {pool.submit(run_one, job, opts): job for job in jobs}
        for future in concurrent.futures.as_completed(futures):
            job = futures[future]
            try:
                result, detail = future.result()
            except Exception as error:  # noqa: BLE001
                result, detail = "crash", f"harness error: {error}"
            results[job["id"]] = (result, detail)
            if job["base"]:
                shown = "passes" if result == "survived" else f"FAILS ({detail})"
                print(f"{job['id']:<{width}} unchanged copy of unit-{job['test']} {shown}",
                      flush=True)
            else:
                print(f"{job['id']:<{width}} {job['test']:<10} {result:<9} "
                      f"{job['file']}:{job['line']} {job['operator']} ({detail})", flush=True)
    return results


def cmd_run(args):
    if not args.vflags:
        sys.exit("mutate: no Verilator flags, run through make mutants")
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    header, rows = read_table()
    selected = [r for r in rows if r["status"] != "no-build"]
    if args.ids:
        selected = [r for r in selected if r["id"] in args.ids]

    # One snapshot of the tree for every job, so that an edit during the run
    # cannot give the unchanged copy and a mutant different sources
    args.snapshot = os.path.join(args.build, "snapshot")
    copy_tree(args.snapshot)

    # Every test in use also runs on an unchanged copy, which must pass for a
    # kill to mean anything
    tests = sorted({r["test"] for r in selected})
    jobs = [{"id": f"base_{t}", "test": t, "base": True} for t in tests]
    if args.base_only:
        selected = []
    jobs += [dict(r, base=False) for r in selected]
    results = run_jobs(jobs, args)

    failures = []
    for test in tests:
        if results[f"base_{test}"][0] != "survived":
            failures.append(f"unit-{test} fails on the unchanged copy")
    killed = survived = 0
    waivers = sum(1 for r in rows if r["status"] == "survived" and r["reason"])
    for row in selected:
        result = results[row["id"]][0]
        if result == "killed":
            killed += 1
        elif result in ("survived", "timeout", "crash"):
            survived += 1
        if row["status"] == "killed" and result != "killed":
            failures.append(f"{row['id']} was killed and is now {result}")
        if result in ("no-build", "gone", "timeout", "crash"):
            failures.append(f"{row['id']} {result}")
        if args.record and result in ("killed", "survived", "no-build"):
            row["status"] = result
    if args.record:
        write_table(header, rows)

    # A waiver that rests on an equivalence proof is proved again
    for row in rows:
        script = os.path.join(ROOT, "dv", "mutants", f"{row['id']}.eqy")
        if row["status"] == "survived" and row["reason"] and os.path.exists(script) \
                and not args.base_only and (not args.ids or row["id"] in args.ids):
            passed, detail = prove(row, args)
            print(f"{row['id']} waived, {detail}", flush=True)
            if not passed:
                failures.append(f"{row['id']} waiver not proved")
    if waivers > MAX_WAIVERS:
        failures.append(f"{waivers} waivers, at most {MAX_WAIVERS} are allowed")
    if survived > waivers:
        failures.append(f"{survived} survived with {waivers} waived")
    for line in failures:
        print(f"mutants: {line}")
    print(f"mutants: {killed} killed, {survived} survived")
    sys.exit(1 if failures else 0)


def prove(row, opts):
    """Run the row's eqy proof on an unchanged and a mutated copy of rtl/."""
    script = os.path.join(ROOT, "dv", "mutants", f"{row['id']}.eqy")
    work = os.path.join(opts.build, f"eqy_{row['id']}")
    if apply_row(row, os.path.join(work, "copy"), opts.snapshot) is None:
        return False, "line not found"
    sides = (
        ("gold", os.path.join(opts.snapshot, "rtl")),
        ("gate", os.path.join(work, "copy", "rtl")),
    )
    for side, source in sides:
        shutil.rmtree(os.path.join(work, side), ignore_errors=True)
        shutil.copytree(source, os.path.join(work, side))
    try:
        done = subprocess.run(["eqy", "-f", "-d", "eqy", script], cwd=work,
                              stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=opts.run_timeout)
    except subprocess.TimeoutExpired:
        return False, f"eqy timed out after {opts.run_timeout} s"
    text = done.stdout.decode(errors="replace")
    with open(os.path.join(work, "eqy.log"), "w") as log:
        log.write(text)
    passed = done.returncode == 0 and "DONE (PASS" in text
    return passed, "eqy proves it equivalent" if passed else "eqy does not prove it equivalent"


def cmd_apply(args):
    _, rows = read_table()
    row = [r for r in rows if r["id"] == args.id]
    if not row:
        sys.exit(f"mutate: no row {args.id}")
    where = apply_row(row[0], os.path.abspath(args.dest))
    if where is None:
        sys.exit(f"mutate: line of {args.id} is gone")
    print(f"{args.id}: {row[0]['file']}:{where} mutated in {args.dest}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="cmd", required=True)

    p = sub.add_parser("candidates", help="list candidate lines as file:line")
    p.add_argument("files", nargs="+")
    p.set_defaults(func=cmd_candidates)

    p = sub.add_parser("pick", help="add drawn file:line entries from stdin to the table")
    p.add_argument("--seed", required=True)
    p.set_defaults(func=cmd_pick)

    p = sub.add_parser("apply", help="copy rtl/ and dv/ to DEST and apply one row")
    p.add_argument("id")
    p.add_argument("dest")
    p.set_defaults(func=cmd_apply)

    p = sub.add_parser("run", help="build and run mutants against their unit tests")
    p.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    p.add_argument("--jobs", type=int, default=4)
    p.add_argument("--record", action="store_true", help="write the results to the table")
    p.add_argument("--keep", action="store_true", help="keep the simulation binaries")
    p.add_argument("--base-only", action="store_true", help="run only the unchanged copies")
    p.add_argument("--verilator", default="verilator")
    p.add_argument("--vflags", default=os.environ.get("MUT_VFLAGS", ""))
    p.add_argument("--run-flags", default=os.environ.get("MUT_RUN_FLAGS", "+verilator+rand+reset+2"))
    p.add_argument("--python", default=os.environ.get("MUT_PY", sys.executable))
    p.add_argument("--build-timeout", type=int, default=900)
    p.add_argument("--run-timeout", type=int, default=600)
    p.add_argument("ids", nargs="*")
    p.set_defaults(func=cmd_run)

    args = parser.parse_args()
    args.func(args)


if __name__ == "__main__":
    main()
