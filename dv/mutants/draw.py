#!/usr/bin/env python3
"""Draw the mutation-testing table once: 30 one-line RTL faults, 15 in control logic
and 15 in the datapath, written to dv/mutants/mutants.tsv.

Candidates are every one-line operator, constant or condition change of a
statement line of the unit RTL (rtl/<unit>/*.v and rtl/common/*.v; not rtl/top,
not rtl/include): && <-> ||, binary & <-> |, ^ -> |, == <-> !=, < -> <=,
> -> >=, >= -> >, <= (comparison) -> <, binary + <-> -, a dropped ~ or !, a
constant changed by one (the last bit for binary and hex), a constant bit index
off by one, a state name on the right of an assignment replaced by another
state of the same FSM, and an if condition negated. Declarations, parameters,
port lists, loop headers, lines naming a system task, generate blocks, the
LSN_ASAP7 branches (not simulated), arithmetic and constants inside bit
selects and replication counts, and lines whose text is not unique in their
file are not candidates.

A candidate is control logic or datapath by the names and widths of the
signals of its line (a heuristic; the test plan gives the review of the drawn
table): control when the line names an FSM state (a localparam assigned to or
compared with a state register), or when the signal it assigns is control: its
last word is a
control word (CONTROL_WORDS: valid/ready, handshake, state, counter, pointer,
credit, enable, start/done/flush/abort, error flag, reset, ...; wr_ptr, crc_en),
it is a counter of the file (assigned from itself plus or minus something), or
it names no data (DATA_WORDS: data, value, accumulator, CRC, address, ...) and
is one bit wide or has a control word; a vector named neither way is control
when its right side is logic without arithmetic on control signals. An if
condition, a continued expression or a port connection is control when one of
its signals is. Every other candidate is datapath.

The draw: candidates in file order, shuffled with random.Random(SEED), taken
in that order while their class has fewer than 15, at most one per file, and
only when the mutated module still compiles (verilator --lint-only -Wno-fatal,
front-camera and driver-monitor, in a copy of the RTL under --build, with the
module as top, or lsn_npu when the module does not elaborate alone); a
candidate that does not compile is skipped and counted in the table header.
The lint checks of the candidates the draw would take run -j at a time, repeated
until the draw takes no unchecked candidate, so the table is the one that checking
one candidate at a time gives.

Each row names the unit folder, the file, the whitespace-stripped original
line, the stripped replacement line and the tests that run it: manifest paths,
each optionally with ":<prefix>" (only the manifest's tests whose name starts
with it). dv/mutants/run.py applies a row to a copy of the tree and runs those
tests.

A redraw (--redraw C04,D07) replaces the named rows of the existing table and
keeps every other row as it is, for rows whose original line a later change of
the RTL removed. Each named row, in id order, gets a candidate of the present
tree of its own unit folder and class, from a file that no other row of the
table names and with an original line whose stripped text no row holds (the
rows being replaced included); the candidates are shuffled with
random.Random("<table seed>:<row id>") and the first that compiles (the same
lint check) is taken, so a redraw of the same rows on the same tree gives the
same rows. The header then lists the rows of each draw with its commit; a
redraw needs the RTL to be that of the commit (no uncommitted change in rtl/).

    draw.py [--seed N] [--build DIR] [--out dv/mutants/mutants.tsv]
    draw.py --redraw C04,D07 [--build DIR] [--out dv/mutants/mutants.tsv]
"""
import argparse
import concurrent.futures as cf
import glob
import os
import random
import re
import shutil
import subprocess
import sys
import threading

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SEED = 7411
N_PER_CLASS = 15

CONTROL_WORDS = {
    "st", "state", "fsm", "v", "vld", "valid", "ready", "rdy", "pop", "push", "go",
    "free", "done", "issue", "fire", "cnt", "count", "ptr", "cred", "credit", "busy",
    "idle", "start", "flush", "last", "first", "full", "empty", "en", "ena", "enable",
    "req", "gnt", "grant", "stall", "hand", "hp", "sel", "abort", "fence", "pend",
    "pending", "can", "we", "ack", "toggle", "phase", "eoc", "eos", "eol", "active",
    "accept", "deny", "tmo", "timeout", "wait", "run", "lock", "clr", "clear", "inc",
    "dec", "left", "head", "tail", "avail", "hold", "drain", "ev", "irq", "rst",
    "reset", "launch", "step", "load", "advance", "wrap", "qreq", "hit", "occ", "used",
    "idx", "rem", "slots", "be",
}
CONTROL_STEMS = ("cnt", "count", "ptr", "state", "valid", "ready", "accept", "done")
# A one-bit signal with one of these words is datapath (a data, code or address bit)
DATA_WORDS = {
    "data", "wdata", "rdata", "value", "val", "acc", "sum", "psum", "crc", "bias", "syn",
    "syndrome", "code", "addr", "kaddr", "base", "word", "pix", "weight", "prod", "check",
    "parity", "ecc",
}

# Tests that run each RTL file: by folder, with per-file entries where the folder
# holds several units (rtl/host) or common cells tested one by one (rtl/common).
FOLDER_TESTS = {
    "ctrl": "dv/unit/ctrl/tests.txt",
    "idp": "dv/unit/idp/tests.txt",
    "kmem": "dv/unit/kmem/tests.txt",
    "mac": "dv/unit/mac/tests.txt",
    "pixmem": "dv/unit/pixmem/tests.txt",
    "pre": "dv/unit/pre/tests.txt",
    "rdma": "dv/unit/rdma/tests.txt",
    "safety": "dv/unit/safety/tests.txt",
    "seq": "dv/unit/seq/tests.txt",
    "trk": "dv/unit/trk/tests.txt",
    "unpack": "dv/unit/unpack/tests.txt",
    "wdma": "dv/unit/wdma/tests.txt",
}
CM = "dv/unit/common/tests.txt:"
FM = "dv/unit/formal/tests.txt:"
FILE_TESTS = {
    "rtl/host/lsn_regs.v": "dv/unit/regs/tests.txt",
    "rtl/host/lsn_qch.v": "dv/unit/qch/tests.txt",
    "rtl/host/lsn_apb_cdc.v": CM + "common_apb_cdc",
    "rtl/host/lsn_axi_cdc.v": CM + "common_axi_cdc",
    "rtl/common/lsn_sync_2ff.v": " ".join([
        CM + "common_sync_2ff", CM + "common_sync_pulse", CM + "common_async_fifo",
        CM + "common_apb_cdc", CM + "common_axi_cdc", FM + "formal_sync_pulse"]),
    "rtl/common/lsn_sync_pulse.v": CM + "common_sync_pulse " + FM + "formal_sync_pulse",
    "rtl/common/lsn_rst_sync.v": CM + "common_rst_sync",
    "rtl/common/lsn_async_fifo.v": CM + "common_async_fifo " + CM + "common_axi_cdc",
    "rtl/common/lsn_sync_fifo.v": CM + "common_sync_fifo " + FM + "formal_sync_fifo",
    "rtl/common/lsn_skid_buf.v": CM + "common_skid_buf " + FM + "formal_skid_buf",
    "rtl/common/lsn_rr_arb.v": CM + "common_rr_arb " + FM + "formal_rr_arb",
    "rtl/common/lsn_clk_gate.v": CM + "common_clk_gate",
    "rtl/common/lsn_ram_1p_array.v": CM + "common_ram_1p",
    "rtl/common/lsn_ram_1p.v": CM + "common_ram_1p",
    "rtl/common/lsn_ram_1r1w_array.v": CM + "common_ram_1r1w",
    "rtl/common/lsn_ram_1r1w.v": CM + "common_ram_1r1w",
    "rtl/common/lsn_secded_enc.v": " ".join([
        CM + "common_secded", CM + "common_ram_1p_ecc", CM + "common_ram_1r1w_ecc"]),
    "rtl/common/lsn_secded_dec.v": " ".join([
        CM + "common_secded", CM + "common_ram_1p_ecc", CM + "common_ram_1r1w_ecc"]),
    "rtl/common/lsn_ram_1p_ecc.v": CM + "common_ram_1p_ecc",
    "rtl/common/lsn_ram_1r1w_ecc.v": CM + "common_ram_1r1w_ecc",
    "rtl/common/lsn_crc32.v": CM + "common_crc32",
    "rtl/common/lsn_axi_tmo.v": "dv/unit/rdma/tests.txt dv/unit/wdma/tests.txt",
}

SKIP_START = re.compile(r"^\s*(module|parameter|localparam|input|output|inout|integer|genvar|"
                        r"for|always|end|endcase|endmodule|generate|endgenerate|begin|else\s*$|"
                        r"case|casez|default\s*:\s*$|function|endfunction|`)")
DECL = re.compile(r"^\s*(wire|reg)\b")
TOKEN = re.compile(r"\s+|(?P<sized>\d*'[sS]?[bBdDhH][0-9a-fA-F_xXzZ]+)|(?P<num>\d+)|"
                   r"(?P<id>[A-Za-z_$`][\w$]*)|(?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||"
                   r"<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*|.)")
OPERAND_END = ("id", "num", "sized", ")", "]", "}")


def tokens(code):
    """Tokens of a code line: (kind, text, start, end, paren depth, bracket depth)."""
    out, paren, brack, rep = [], 0, 0, []
    for m in TOKEN.finditer(code):
        if m.group(0).isspace():
            continue
        kind = m.lastgroup or "ws"
        text = m.group(0)
        if kind == "op" and text in "()[]{}":
            kind = text
        if text == ")":
            paren -= 1
            rep = rep[:-1]
        if text == "]":
            brack -= 1
        # a replication count ({(N - 1) {..}}) counts as bracketed: not mutated
        out.append((kind, text, m.start(), m.end(), paren, brack + (1 if any(rep) else 0)))
        if text == "(":
            paren += 1
            rep.append(len(out) > 1 and out[-2][1] == "{")
        if text == "[":
            brack += 1
    return out


def declared(lines):
    """Kind of each declared name: bit, vec, array of bits or array of vectors."""
    kinds = {}
    rx = re.compile(r"^\s*(input|output|inout|wire|reg|integer)\b\s*(?:wire|reg)?\s*"
                    r"(?:signed\s*)?(\[[^\]]*\])?\s*([A-Za-z_]\w*)\s*(\[)?")
    for ln in lines:
        m = rx.match(ln.split("//", 1)[0])
        if m:
            vec = m.group(2) is not None or m.group(1) == "integer"
            kinds[m.group(3)] = ("array_" if m.group(4) else "") + ("vec" if vec else "bit")
    return kinds


def base(name):
    return re.sub(r"_(q|d|n|next|nxt)$", "", name)


def counters_and_states(lines):
    """Base names of the counters of a file (a signal assigned from itself plus or
    minus something) and the state names of its FSMs (localparams assigned to or
    compared with a state register: st_q, fst_d, state_q, ...)."""
    counters, used = set(), set()
    params = set()
    for ln in lines:
        code = ln.split("//", 1)[0]
        m = re.match(r"\s*localparam\s*(?:\[[^\]]*\])?\s*([A-Z]\w*)\s*=", code)
        if m:
            params.add(m.group(1))
            continue
        m = re.search(r"([A-Za-z_]\w*)\s*(?:\[[^\]]*\])?\s*<?=(?!=)(.*)", code)
        if m:
            rhs = re.sub(r"\[[^\]]*\]", "", m.group(2))
            ids = set(re.findall(r"[A-Za-z_]\w*", rhs))
            if re.search(r"[+-]", rhs) and base(m.group(1)) in {base(x) for x in ids}:
                counters.add(base(m.group(1)))
        if re.search(r"\b\w*(st|state)_[dq]\b", code):
            used |= set(re.findall(r"\b[A-Z][A-Z0-9_]*\b", code))
    return counters, used & params


def is_control(name, kinds, indexed=False, counters=()):
    """Control signal: its last word names control (crc_en, wr_ptr), or it is one
    bit wide and names no data, or it is wider and names state, a counter or
    pointer, a valid vector or another control word. None for a wider signal that
    names none of them (its line decides)."""
    words = [w for w in name.lower().split("_") if w]
    while words and words[-1] in ("q", "d", "r", "n"):
        words = words[:-1]
    if not words:
        return False

    def ctl(w):
        return w in CONTROL_WORDS or w.endswith(CONTROL_STEMS)

    if ctl(words[-1]) or base(name) in counters:
        return True
    kind = kinds.get(name, "vec")
    bit = kind in ("bit", "array_bit") or (indexed and kind == "vec")
    if any(w in DATA_WORDS for w in words):
        return False
    if bit or any(ctl(w) for w in words):
        return True
    return None


def new_sized(text):
    m = re.fullmatch(r"(\d*)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", text)
    if not m:
        return None
    width, sgn, base, digits = m.groups()
    digits = digits.replace("_", "")
    radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
    value = int(digits, radix)
    if radix == 10:
        top = (1 << int(width)) if width else (1 << 32)
        nv = value + 1 if value + 1 < top else value - 1
        return f"{width}'{sgn}{base}{nv}"
    nv = value ^ 1
    fmt = {2: "b", 16: "x"}[radix]
    nd = format(nv, fmt).rjust(len(digits), "0")
    return f"{width}'{sgn}{base}{nd}"


def candidates(path, lines):
    """Every (lineno, op, replacement line, class) of one file."""
    counters, state_names = counters_and_states(lines)
    states = {}
    for ln in lines:
        m = re.match(r"\s*localparam\s*(\[[^\]]*\])?\s*([A-Z]\w*)\s*=", ln)
        if m and m.group(2) in state_names:
            states.setdefault(m.group(1) or "", []).append(m.group(2))
    state_group = {s: g for g in states.values() for s in g}
    counts = {}
    for ln in lines:
        counts[ln.strip()] = counts.get(ln.strip(), 0) + 1
    out = []
    in_header = False
    in_asap7 = False
    prev_open = False  # the previous code line continues a statement
    kinds = declared(lines)
    for no, raw in enumerate(lines, 1):
        code = raw.split("//", 1)[0].rstrip()
        s = code.strip()
        if s.startswith("module"):
            in_header = True
        if in_header:
            if s.endswith(");"):
                in_header = False
            continue
        if s.startswith("`ifdef LSN_ASAP7"):
            in_asap7 = True
        elif in_asap7 and (s.startswith("`else") or s.startswith("`endif")):
            in_asap7 = False
        if not s:
            continue
        cont = prev_open
        prev_open = not re.search(r"(;|\bbegin|\bend|\bendcase|\belse|:)$", s) and \
            not re.match(r"(always|for|if|else|case|casez)\b", s)
        if in_asap7 or counts[raw.strip()] != 1 or "$" in s:
            continue
        if SKIP_START.match(code) or (DECL.match(code) and "=" not in code):
            continue
        tk = tokens(code)
        # the assigned signal of the line (and whether one bit of it is selected)
        lhs, indexed = None, False
        for i, t in enumerate(tk):
            if t[1] in ("=", "<=") and t[4] == 0 and i > 0:
                j = i - 1
                while j >= 0 and (tk[j][5] > 0 or tk[j][1] in ("[", "]")):
                    if tk[j][1] in (":", "+:", "-:"):
                        indexed = None
                    elif tk[j][1] == "]" and indexed is not None:
                        indexed = True
                    j -= 1
                if j >= 0 and tk[j][0] == "id":
                    lhs = tk[j][1]
                break
        if re.search(r"\bbegin\s*:\s*g_\w*$", s):
            continue  # generate block
        ids = [t[1] for t in tk if t[0] == "id" and not re.fullmatch(r"[A-Z0-9_]+", t[1])
               and t[1] not in ("if", "else", "begin", "end", "assign", "wire", "reg")]
        m_if = re.match(r"\s*(?:else\s+)?if\s*\(", code)
        cond_end = -1  # end of the if condition; a change before it is judged by it
        cls_cond = None
        if m_if:
            if re.search(r"\bbegin\s*:", code):
                continue  # generate block
            o = m_if.end() - 1
            cond_end = next((t[3] for t in tk if t[2] > o and t[1] == ")" and t[4] == 0),
                            len(code))
            cids = [t[1] for t in tk if t[0] == "id" and o < t[2] < cond_end]
            if cids and all(re.fullmatch(r"[A-Z0-9_]+", x) for x in cids):
                continue  # generate condition on parameters
            cls_cond = "control" if any(is_control(x, kinds, counters=counters)
                                        for x in cids) else "datapath"
        if lhs is None and not m_if and not ids:
            continue  # an expression of parameters only (generate condition, width)
        if re.match(r"\s*\.\w+\s*\(", code):
            lhs = None  # instance port connection: judged by the connected signals
        elif lhs is None and not (cont or m_if):
            continue
        if any(t[1] in state_group for t in tk):
            cls = "control"  # assigns or compares an FSM state
        elif lhs is not None:
            c = is_control(lhs, kinds, bool(indexed), counters)
            if c is None:
                # a vector named neither way: a flag vector when its right side is
                # logic (no arithmetic) on control signals
                at = next(i for i, t in enumerate(tk) if t[1] in ("=", "<=") and t[4] == 0)
                rhs = tk[at + 1:]
                c = not any(t[1] in ("+", "-", "*") for t in rhs) and \
                    any(t[0] == "id" and is_control(t[1], kinds, counters=counters) for t in rhs)
            cls = "control" if c else "datapath"
        elif m_if:
            cls = cls_cond
        else:
            # a continued expression or a port connection
            cls = "control" if any(is_control(x, kinds, counters=counters)
                                   for x in ids) else "datapath"
        if cls_cond is None or cls == "control" and any(t[1] in state_group for t in tk):
            cls_cond = cls
        assign_at = next((t[2] for t in tk if t[1] in ("=", "<=") and t[4] == 0), -1)

        def sub(t, new, op):
            line = raw[:t[2]] + new + raw[t[3]:]
            if line.strip() != raw.strip():
                out.append((no, op, line.rstrip("\n"), cls_cond if t[2] < cond_end else cls))

        for i, t in enumerate(tk):
            kind, text = t[0], t[1]
            prev = tk[i - 1] if i else None
            nxt = tk[i + 1] if i + 1 < len(tk) else None
            binary = prev is not None and (prev[0] in OPERAND_END)
            if text == "&&":
                sub(t, "||", "&& -> ||")
            elif text == "||":
                sub(t, "&&", "|| -> &&")
            elif text == "&" and binary:
                sub(t, "|", "& -> |")
            elif text == "|" and binary:
                sub(t, "&", "| -> &")
            elif text == "^" and binary:
                sub(t, "|", "^ -> |")
            elif text == "==":
                sub(t, "!=", "== -> !=")
            elif text == "!=":
                sub(t, "==", "!= -> ==")
            elif text == "<" and binary:
                sub(t, "<=", "< -> <=")
            elif text == ">" and binary:
                sub(t, ">=", "> -> >=")
            elif text == ">=":
                sub(t, ">", ">= -> >")
            elif text == "<=" and t[4] > 0:
                sub(t, "<", "<= -> <")
            elif text in ("+", "-") and binary and t[5] == 0 and t[2] > assign_at:
                sub(t, "-" if text == "+" else "+", f"{text} -> {'-' if text == '+' else '+'}")
            elif text == "~" and nxt is not None and nxt[1] not in ("&", "|", "^"):
                sub(t, "", "drop ~")
            elif text == "!":
                sub(t, "", "drop !")
            elif kind == "sized" and t[5] == 0 and t[2] > assign_at:
                nv = new_sized(text)
                if nv:
                    sub(t, nv, f"{text} -> {nv}")
            elif kind == "num" and t[5] == 0 and t[2] > assign_at and \
                    not (nxt is not None and nxt[1] == "{"):
                sub(t, str(int(text) + 1), f"{text} -> {int(text) + 1}")
            elif kind == "num" and prev is not None and prev[1] == "[" and \
                    nxt is not None and nxt[1] == "]" and i >= 2 and tk[i - 2][0] == "id":
                nv = int(text) - 1 if int(text) > 0 else 1
                sub(t, str(nv), f"bit index {text} -> {nv}")
            elif kind == "id" and text in state_group and t[2] > assign_at >= 0:
                others = [x for x in state_group[text] if x != text]
                if others:
                    pick = others[random.Random(f"{path}:{no}:{text}").randrange(len(others))]
                    sub(t, pick, f"state {text} -> {pick}")
        if m_if:
            o = m_if.end() - 1
            depth = 0
            for k in range(o, len(code)):
                depth += {"(": 1, ")": -1}.get(code[k], 0)
                if depth == 0:
                    line = raw[:o] + "(!" + raw[o:k + 1] + ")" + raw[k + 1:]
                    out.append((no, "negate if condition", line.rstrip("\n"), cls_cond))
                    break
    return out


def tests_of(path):
    """The tests column of a row, or None for a file of rtl/common or rtl/host that
    FILE_TESTS does not name (not a candidate; the table header lists such files)."""
    if path in FILE_TESTS:
        return FILE_TESTS[path]
    return FOLDER_TESTS.get(path.split("/")[1])


def module_of(lines):
    for ln in lines:
        m = re.match(r"\s*module\s+(\w+)", ln)
        if m:
            return m.group(1)
    return None


def lint(tree, top, cfg, mdir):
    cmd = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--Mdir", mdir,
           "-f", f"rtl/lsn_{cfg}.f", "--top-module", top]
    p = subprocess.run(cmd, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return p.returncode == 0


COLUMNS = ["id", "class", "unit", "file", "line", "change", "original", "replacement", "tests"]
# The header lines that record the draws: one line per draw, naming its rows.
DRAW_LINE = re.compile(r"^# (Drawn|Redrawn) at commit (\w+) \((.*)\): ([CD]\d\d(?:, [CD]\d\d)*)\.$")
# The header of a table written before redraws existed: one draw of every row.
OLD_DRAW_LINE = re.compile(r"^# seed (\d+), drawn once from the RTL at commit (\w+); (\d+) "
                           r"candidates, (\d+) drawn candidates skipped as not compiling\.$")
SEED_LINE = re.compile(r"^# Seed (\d+)\b")


def read_table(path):
    """(seed, draws, rows) of an existing table: draws are [kind, commit, note, [ids]]."""
    seed, draws, rows, header = None, [], [], None
    with open(path) as fh:
        for raw in fh:
            line = raw.rstrip("\n")
            if line.startswith("#"):
                m = OLD_DRAW_LINE.match(line)
                if m:
                    seed = int(m.group(1))
                    draws.append(["Drawn", m.group(2), f"{m.group(3)} candidates, {m.group(4)} "
                                  "drawn candidates skipped as not compiling", None])
                    continue
                m = SEED_LINE.match(line)
                if m:
                    seed = int(m.group(1))
                    continue
                m = DRAW_LINE.match(line)
                if m:
                    draws.append([m.group(1), m.group(2), m.group(3), m.group(4).split(", ")])
                continue
            if not line.strip():
                continue
            cells = line.split("\t")
            if header is None:
                header = cells
                if header != COLUMNS:
                    sys.exit(f"{path}: unexpected columns: {' '.join(header)}")
                continue
            if len(cells) != len(header):
                sys.exit(f"{path}: row with {len(cells)} cells: {line}")
            rows.append(dict(zip(header, cells)))
    if seed is None or not draws:
        sys.exit(f"{path}: no seed or draw line in the header")
    for d in draws:
        if d[3] is None:
            d[3] = [r["id"] for r in rows]
    drawn = sorted(i for d in draws for i in d[3])
    if drawn != sorted(r["id"] for r in rows):
        sys.exit(f"{path}: the draw lines of the header do not name each row once")
    return seed, draws, rows


def write_table(path, seed, draws, rows, untested):
    with open(path, "w") as fh:
        fh.write("# Mutation-testing table, generated by dv/mutants/draw.py "
                 "(not edited by hand).\n"
                 f"# Seed {seed}. Each row was drawn from the RTL at the commit that its line "
                 "below names (draw.py --redraw\n# redraws named rows on a later tree and "
                 "keeps the others; the test plan, Mutation testing).\n")
        for kind, commit, note, ids in draws:
            if ids:
                fh.write(f"# {kind} at commit {commit} ({note}): {', '.join(sorted(ids))}.\n")
        fh.write("# These are deliberate test bugs. dv/mutants/run.py applies each one to a copy "
                 "of the tree only,\n# never to rtl/, finding the original line by its exact "
                 "stripped text.\n"
                 + (f"# Files without named tests (not candidates): {', '.join(untested)}.\n"
                    if untested else "") +
                 "# Columns: id, class, unit folder, file, source line (at the row's draw), "
                 "change,\n# original line (stripped), replacement line (stripped), tests "
                 "(manifest[:name prefix] ...).\n")
        fh.write("\t".join(COLUMNS) + "\n")
        for r in sorted(rows, key=lambda x: x["id"]):
            fh.write("\t".join(r[c] for c in COLUMNS) + "\n")


def git(*a):
    return subprocess.run(["git"] + list(a), cwd=ROOT, stdout=subprocess.PIPE,
                          text=True).stdout.strip()


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--seed", type=int, default=None,
                    help=f"seed of a full draw (default {SEED}); a redraw uses the table's")
    ap.add_argument("--build", default=os.path.join(ROOT, "build", "mutants", "draw"))
    ap.add_argument("--out", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    ap.add_argument("--redraw", default="",
                    help="comma-separated row ids of the table in --out to draw again on the "
                    "present tree, keeping the other rows")
    ap.add_argument("--stats", action="store_true", help="print the candidate counts only")
    ap.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                    help="lint checks at a time (the table does not depend on it)")
    args = ap.parse_args()

    redraw = [x for x in args.redraw.split(",") if x]
    if redraw:
        seed, draws, rows = read_table(args.out)
        if args.seed is not None and args.seed != seed:
            sys.exit(f"draw: --seed {args.seed} differs from the table's seed {seed}")
        known = {r["id"] for r in rows}
        bad = [x for x in redraw if x not in known]
        if bad or len(set(redraw)) != len(redraw):
            sys.exit(f"draw: --redraw names unknown or repeated rows: {args.redraw}")
        if git("status", "--porcelain", "--", "rtl"):
            sys.exit("draw: uncommitted changes in rtl/: a redraw is of a commit's RTL")
    else:
        seed = SEED if args.seed is None else args.seed

    files = sorted(f for f in glob.glob(os.path.join(ROOT, "rtl", "*", "*.v"))
                   if f.split(os.sep)[-2] not in ("top", "include"))
    untested = [os.path.relpath(f, ROOT) for f in files
                if tests_of(os.path.relpath(f, ROOT)) is None]
    files = [f for f in files if os.path.relpath(f, ROOT) not in untested]
    if untested:
        print("files without named tests, not candidates: " + ", ".join(untested))
    pool, text = [], {}
    for f in files:
        rel = os.path.relpath(f, ROOT)
        with open(f) as fh:
            text[rel] = fh.read().split("\n")
        pool += [(rel,) + c for c in candidates(rel, text[rel])]
    n_ctl = sum(1 for c in pool if c[4] == "control")
    print(f"{len(pool)} candidates in {len(files)} files: {n_ctl} control, "
          f"{len(pool) - n_ctl} datapath")
    if args.stats:
        return 0

    tree = os.path.join(args.build, "tree")
    if os.path.exists(tree):
        shutil.rmtree(tree)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"))
    for cfg in ("fc", "dm"):
        if not lint(tree, "lsn_npu", cfg, os.path.join(args.build, "obj", "npu")):
            sys.exit(f"draw: the unmutated design does not pass verilator --lint-only ({cfg})")

    lock = threading.Lock()
    tops = {}

    def top_of(rel):
        """The module alone when its defaults elaborate, else the whole design."""
        with lock:
            if rel in tops:
                return tops[rel]
        top = module_of(text[rel])
        mdir = os.path.join(args.build, "obj", "top_" + rel.replace("/", "_"))
        t = top if all(lint(tree, top, c, mdir) for c in ("fc", "dm")) else "lsn_npu"
        with lock:
            tops[rel] = t
        return t

    def compiles(k):
        """verilator --lint-only of candidate k, both configurations, in a copy of its own."""
        rel, no, op, new, cls = pool[k]
        top = top_of(rel)
        d = os.path.join(args.build, f"cand{k}")
        shutil.rmtree(d, ignore_errors=True)
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(d, "rtl"))
        mutated = list(text[rel])
        mutated[no - 1] = new
        with open(os.path.join(d, rel), "w") as fh:
            fh.write("\n".join(mutated))
        ok = all(lint(d, top, cfg, os.path.join(d, "obj")) for cfg in ("fc", "dm"))
        shutil.rmtree(d, ignore_errors=True)
        return k, ok

    commit = git("rev-parse", "--short", "HEAD") or "unknown"
    if redraw:
        return redraw_rows(args, seed, draws, rows, redraw, pool, text, compiles, commit,
                           untested)

    rng = random.Random(seed)
    order = list(range(len(pool)))
    rng.shuffle(order)
    ok_cache = {}

    def simulate():
        """The sequential draw with the lint results known so far, a candidate not yet
        linted taken as compiling; returns the draw and the candidates it assumed."""
        taken, used, skipped, assumed = [], set(), [], []
        need = {"control": N_PER_CLASS, "datapath": N_PER_CLASS}
        for k in order:
            rel, no, op, new, cls = pool[k]
            if need[cls] == 0 or rel in used:
                continue
            if k not in ok_cache:
                assumed.append(k)
            elif not ok_cache[k]:
                skipped.append(f"{rel}:{no} ({op})")
                continue
            need[cls] -= 1
            used.add(rel)
            taken.append((cls, rel, no, op, text[rel][no - 1].strip(), new.strip()))
            if not any(need.values()):
                break
        return taken, skipped, need, assumed

    # Lint the candidates that the sequential draw would take, in parallel, until the draw
    # takes no candidate that has not been linted: the same table as one lint at a time.
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as ex:
        while True:
            taken, skipped, need, assumed = simulate()
            if not assumed:
                break
            for k, ok in ex.map(compiles, assumed):
                ok_cache[k] = ok
            print(f"linted {len(assumed)} candidates ({sum(ok_cache.values())} of "
                  f"{len(ok_cache)} compile so far)", flush=True)
    if any(need.values()):
        sys.exit(f"draw: not enough candidates ({need} missing)")

    taken.sort(key=lambda r: (r[0], r[1], r[2]))
    rows = []
    for n, (cls, rel, no, op, orig, new) in enumerate(taken, 1):
        mid = f"{'C' if cls == 'control' else 'D'}{n if cls == 'control' else n - 15:02d}"
        rows.append(dict(zip(COLUMNS, [mid, cls, rel.split("/")[1], rel, str(no), op, orig,
                                       new.strip(), tests_of(rel)])))
    note = (f"{len(pool)} candidates, {len(skipped)} drawn candidates skipped as not "
            "compiling")
    write_table(args.out, seed, [["Drawn", commit, note, [r["id"] for r in rows]]], rows,
                untested)
    print(f"wrote {os.path.relpath(args.out, ROOT)}: {len(taken)} mutants, "
          f"{len(skipped)} skipped (not compiling): {', '.join(skipped) or 'none'}")
    return 0


def redraw_rows(args, seed, draws, rows, redraw, pool, text, compiles, commit, untested):
    """Replace the named rows, in id order, each by the first compiling candidate of its
    unit folder and class (shuffled with the seed and the row id) in a file no other row
    names, with an original line no row holds."""
    keep = [r for r in rows if r["id"] not in redraw]
    used_files = {r["file"] for r in keep}
    used_lines = {r["original"] for r in rows}
    by_id = {r["id"]: r for r in rows}
    new_rows, skipped = [], []
    with cf.ThreadPoolExecutor(max_workers=args.jobs) as ex:
        for rid in sorted(redraw):
            old = by_id[rid]
            cand = [k for k, c in enumerate(pool)
                    if c[0].split("/")[1] == old["unit"] and c[4] == old["class"] and
                    c[0] not in used_files and text[c[0]][c[1] - 1].strip() not in used_lines]
            random.Random(f"{seed}:{rid}").shuffle(cand)
            pick = None
            # lint in batches of -j in the shuffled order; the first that compiles is taken
            for b in range(0, len(cand), args.jobs):
                batch = cand[b:b + args.jobs]
                ok = dict(ex.map(compiles, batch))
                for k in batch:
                    if ok[k]:
                        pick = k
                        break
                    rel, no, op = pool[k][:3]
                    skipped.append(f"{rel}:{no} ({op})")
                if pick is not None:
                    break
            if pick is None:
                sys.exit(f"draw: no compiling candidate for {rid} ({old['unit']}, "
                         f"{old['class']}, {len(cand)} tried)")
            rel, no, op, new, cls = pool[pick]
            orig = text[rel][no - 1].strip()
            used_files.add(rel)
            used_lines.add(orig)
            new_rows.append(dict(zip(COLUMNS, [rid, cls, rel.split("/")[1], rel, str(no), op,
                                               orig, new.strip(), tests_of(rel)])))
            print(f"{rid}: {rel}:{no} ({op}), from {len(cand)} candidates of {old['unit']} "
                  f"{cls}", flush=True)
    for d in draws:
        d[3] = [i for i in d[3] if i not in redraw]
    note = (f"draw.py --redraw, each from the candidates of its unit folder and class; "
            f"{len(skipped)} skipped as not compiling")
    draws = [d for d in draws if d[3]] + [["Redrawn", commit, note, sorted(redraw)]]
    write_table(args.out, seed, draws, keep + new_rows, untested)
    print(f"wrote {os.path.relpath(args.out, ROOT)}: {', '.join(sorted(redraw))} redrawn at "
          f"{commit}, {len(skipped)} skipped (not compiling): {', '.join(skipped) or 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
