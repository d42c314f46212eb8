#!/usr/bin/env python3
# =============================================================================
# draw.py : draw the mutant lines and their faults
# =============================================================================
"""Draw one-line RTL faults for the mutation campaign.

Candidate lines come from the unit RTL (rtl/tdbs_<unit>*.sv) at one git
revision. Packages, the top, the primitives, the macro models and generated
constant tables are left out, and so are comments, declarations, instance
headers and parameter overrides, loop and case headers, the reset test, the
assertion block inside `ifndef SYNTHESIS, and lines that no operator changes.

Every candidate is classed as control or datapath. Control is a condition,
an assignment to a name with a control word (state, valid, ready, count,
enable, flag and the like), a comparison or boolean, a 1-bit constant, or a
counter (a register stepped from its own value). The list is shuffled once
with GNU shuf and the committed random source, and the shuffled list is walked
in order. A line is taken while its class holds fewer than CLASS_ROWS rows and
its unit fewer than UNIT_CAP. The fault of a line is operator number
(line mod n) among the n operators of OPERATORS that apply to it.

The table is written once. Later runs with --add only append rows, for
example after a row was removed because it did not build or its line is gone.
"""

import argparse
import csv
import hashlib
import io
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.csv"
RANDOM_SOURCE = HERE / "random_source.bin"
RANDOM_SEED = b"talavera-dbs mutants"
RANDOM_BYTES = 65536

CLASS_ROWS = {"control": 15, "datapath": 15}
UNIT_CAP = 4

UNITS = ("ingest", "itfm", "rfft", "cube", "dfft", "cfar", "dbf", "ego", "dbsm", "grid", "dma", "ctl")
TOP_TEST = "dv/tb/test_top_frames.py::test_frames"
UNIT_TESTS = {
    "ingest": "dv/units/ingest/test_ingest.py::test_ingest",
    "itfm": "dv/units/itfm/test_itfm.py::test_itfm",
    "rfft": "dv/units/rfft/test_rfft.py::test_rfft",
    "cube": "dv/units/cube/test_cube.py::test_cube",
    "dfft": "dv/units/p1/test_p1.py::test_p1",
    "cfar": "dv/units/p1/test_p1.py::test_p1",
    "dbf": "dv/units/dbf/test_dbf.py::test_dbf",
    "ego": "dv/units/ego/test_ego.py::test_ego",
    "dbsm": "dv/units/dbsm/test_dbsm.py",
    "grid": "dv/units/grid/test_grid.py::test_grid",
    "dma": "dv/units/dma/test_dma.py::test_dma",
    "ctl": "dv/units/ctl/test_ctl.py::test_ctl",
}

HEADER = """\
# Mutation campaign table. Every row is a DELIBERATE TEST BUG: a one-line
# fault that is applied to a copy of rtl/ under build/mutants/ and never to the
# product. A row is killed when its test fails on the copy.
# Drawn by dv/mutants/draw.py from revision {rev} with shuf and
# dv/mutants/random_source.bin. Rows leave only when they do not build or
# their line is gone, and later draws only add rows.
# ids issued: {issued}
"""
FIELDS = ["id", "unit", "file", "line", "old", "new", "class", "operator", "test"]


# =============================================================================
# Tokens
# =============================================================================
TOKEN_RE = re.compile(
    r"""
    (?P<ws>\s+)
  | (?P<str>"(?:[^"\\]|\\.)*")
  | (?P<num>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+ | '[01xXzZ](?![\w']) | \d[\d_]*(?:\.\d+)?)
  | (?P<sys>\$\w+)
  | (?P<id>[A-Za-z_][\w$]*)
  | (?P<op><<<=|>>>=|===|!==|==\?|!=\?|<->|\|->|\|=>|<<<|>>>|->|<<|>>|<=|>=|==|!=|&&|\|\||~&|~\||~\^|\^~
         |\*\*|\+\+|--|\+=|-=|\+:|-:|::|'\{|'\(|[-+*/%&|^~!<>=?:;,.(){}\[\]\#@'`])
    """,
    re.VERBOSE,
)

OPERAND_END = {")", "]", "}"}


class Tok:
    __slots__ = ("kind", "text", "start", "end")

    def __init__(self, kind, text, start, end):
        self.kind, self.text, self.start, self.end = kind, text, start, end


def tokenize(code):
    toks, pos = [], 0
    while pos < len(code):
        m = TOKEN_RE.match(code, pos)
        if not m:
            toks.append(Tok("other", code[pos], pos, pos + 1))
            pos += 1
            continue
        if m.lastgroup != "ws":
            toks.append(Tok(m.lastgroup, m.group(), m.start(), m.end()))
        pos = m.end()
    return toks


def is_operand_end(tok):
    return tok is not None and (tok.kind in ("id", "num", "sys") or tok.text in OPERAND_END)


# =============================================================================
# Lines
# =============================================================================
DECL_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint", "localparam",
    "parameter", "typedef", "input", "output", "inout", "genvar", "import", "module", "endmodule",
    "function", "endfunction", "task", "endtask", "package", "endpackage", "interface",
    "endinterface", "struct", "enum", "signed", "unsigned", "automatic", "real", "string", "var",
}
SKIP_FIRST = {"for", "case", "casez", "casex", "unique", "unique0", "priority", "endcase", "generate",
              "endgenerate", "always_ff", "always_comb", "always_latch", "always", "initial", "final",
              "begin", "end", "default", "assert", "assume", "cover", "property", "endproperty",
              "sequence", "endsequence", "else"}
RESET_RE = re.compile(r"^\s*(else\s+)?if\s*\(\s*!\s*i_rst_n\s*\)")
TYPE_DECL_RE = re.compile(r"^\s*[A-Za-z_]\w*(::\w+)?\s*(#\s*\(.*\))?\s*(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(;|,|=[^=])")
INST_PARAM_RE = re.compile(r"^\s*[A-Za-z_]\w*\s*#\s*\(\s*$")
INST_PLAIN_RE = re.compile(r"^\s*[A-Za-z_]\w*\s+[A-Za-z_]\w*\s*\(\s*$")
INST_NAME_RE = re.compile(r"^\s*\)\s*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)?\(\s*$")
PORT_RE = re.compile(r"^\s*\.\s*([A-Za-z_]\w*)\s*\(")
LABEL_RE = re.compile(r"^\s*(?:[A-Za-z_][\w:]*|[\d']+[\w']*)(?:\s*,\s*(?:[A-Za-z_][\w:]*|[\d']+[\w']*))*\s*:(?!:)\s*")

CONTROL_WORDS = {
    "state", "fsm", "valid", "vld", "ready", "rdy", "cnt", "count", "counter", "en", "enable", "we",
    "wen", "ren", "flag", "flags", "busy", "done", "last", "first", "start", "stop", "flush", "drop",
    "dropped", "err", "error", "full", "empty", "ptr", "pend", "pending", "req", "gnt", "grant",
    "ack", "sel", "phase", "idx", "index", "credit", "credits", "active", "run", "running", "stall",
    "hold", "wait", "timeout", "irq", "take", "fire", "push", "pop", "go", "clear", "clr", "kill",
    "abort", "ok", "hit", "match", "lock", "claim", "own", "owner", "seq", "tag", "bank", "slot",
    "mode", "wr", "rd", "addr", "head", "tail", "level", "used", "outstanding", "watchdog", "wd",
    "seen", "expired", "refresh", "commit", "swap", "ovf", "overflow", "soft", "restart", "turn",
    "read", "write", "ended",
}
ENABLE_WORDS = {"valid", "vld", "ready", "rdy", "en", "enable", "we", "wen", "ren", "req", "start",
                "push", "pop", "take", "fire", "go", "clear", "clr", "flush", "ack", "gnt", "grant"}
COND_OPS = {"==", "!=", "<", ">", "<=", ">=", "&&", "||", "!", "===", "!=="}


def strip_comments(lines):
    """Return the code part of every line, without // and /* */ comments."""
    out, in_block = [], False
    for line in lines:
        code, i = "", 0
        while i < len(line):
            if in_block:
                j = line.find("*/", i)
                if j < 0:
                    i = len(line)
                else:
                    in_block, i = False, j + 2
            elif line.startswith("//", i):
                break
            elif line.startswith("/*", i):
                in_block, i = True, i + 2
            elif line[i] == '"':
                j = i + 1
                while j < len(line) and line[j] != '"':
                    j += 2 if line[j] == "\\" else 1
                code += line[i:j + 1]
                i = j + 1
            else:
                code += line[i]
                i += 1
        out.append(code.rstrip())
    return out


def name_words(name):
    name = re.sub(r"^(i|o)_", "", name)
    name = re.sub(r"_(r|q|nxt|d|n)$", "", name)
    return set(name.lower().split("_"))


def last_word(name):
    name = re.sub(r"^(i|o)_", "", name)
    name = re.sub(r"_(r|q|nxt|d|n)$", "", name)
    return name.lower().split("_")[-1]


def find_assign(toks, begin):
    """Index of the assignment operator of a statement starting at begin, or None."""
    depth = 0
    for i in range(begin, len(toks)):
        t = toks[i]
        if t.text in ("(", "[", "{", "'{"):
            depth += 1
        elif t.text in (")", "]", "}"):
            depth -= 1
        elif depth == 0:
            if t.text in ("=", "<=", "+=", "-="):
                return i if i > begin else None
            if not (t.kind == "id" or t.text in (".", ",", "::")):
                return None
    return None


def matching_paren(toks, i):
    depth = 0
    for j in range(i, len(toks)):
        if toks[j].text in ("(", "'("):
            depth += 1
        elif toks[j].text == ")":
            depth -= 1
            if depth == 0:
                return j
    return None


class Line:
    """One code line with its mutable region and class."""

    def __init__(self, number, text, code, toks, kind, region, lhs, cond=None):
        self.number, self.text, self.code, self.toks = number, text, code, toks
        self.kind, self.region, self.lhs, self.cond = kind, region, lhs, cond
        self.cls = None


def parse_lines(text):
    """Yield Line objects for the statement and expression lines of one file."""
    raw = text.splitlines()
    code_lines = strip_comments(raw)
    skip_depth = 0          # inside `ifndef SYNTHESIS
    ifdef_stack = []
    header = False          # module or function header, declarations
    header_depth = 0
    param_block = False     # #( ... ) of an instance
    pending = None          # (kind, lhs) of a statement that spans lines
    pending_depth = 0
    for index, code in enumerate(code_lines):
        number = index + 1
        stripped = code.strip()

        # Preprocessor and assertion blocks
        if stripped.startswith("`"):
            word = stripped.split()[0]
            if word in ("`ifdef", "`ifndef"):
                is_syn = word == "`ifndef" and stripped.split()[1:2] == ["SYNTHESIS"]
                ifdef_stack.append(is_syn)
                skip_depth += is_syn
            elif word == "`endif" and ifdef_stack:
                skip_depth -= ifdef_stack.pop()
            continue
        if skip_depth or not stripped:
            continue

        toks = tokenize(code)
        if not toks:
            continue
        first = toks[0].text

        # Module header, declarations (possibly over several lines)
        if header:
            header_depth += sum(t.text in ("(", "[", "{", "'{", "'(") for t in toks)
            header_depth -= sum(t.text in (")", "]", "}") for t in toks)
            if header_depth <= 0 and toks[-1].text == ";":
                header = False
            continue
        if first in DECL_WORDS or (TYPE_DECL_RE.match(code) and first not in
                                   ("assign", "if", "return", "else") and
                                   find_assign(toks, 0) is None):
            header_depth = sum(t.text in ("(", "[", "{", "'{", "'(") for t in toks)
            header_depth -= sum(t.text in (")", "]", "}") for t in toks)
            header = not (header_depth <= 0 and toks[-1].text == ";")
            if first in ("function", "task"):
                header = False
            continue

        # Instances
        if param_block:
            if INST_NAME_RE.match(code):
                param_block = False
            continue
        if INST_PARAM_RE.match(code):
            param_block = True
            continue
        if INST_PLAIN_RE.match(code) or INST_NAME_RE.match(code) or stripped in (");", ")"):
            continue
        port = PORT_RE.match(code)
        if port and port.group(1).startswith("o_"):
            continue
        if port:
            open_i = next(i for i, t in enumerate(toks) if t.text == "(")
            close_i = matching_paren(toks, open_i)
            region = (open_i + 1, close_i if close_i is not None else len(toks))
            yield Line(number, raw[index], code, toks, "port", region, port.group(1))
            continue

        # Continuation of a statement from an earlier line
        if pending is not None:
            kind, lhs = pending
            pending_depth += sum(t.text in ("(", "[", "{", "'{", "'(") for t in toks)
            pending_depth -= sum(t.text in (")", "]", "}") for t in toks)
            if toks[-1].text == ";" or (kind == "if" and pending_depth <= 0):
                pending = None
            yield Line(number, raw[index], code, toks, "cont", (0, len(toks)), lhs,
                       cond=(kind == "if"))
            continue

        if first in ("for",) or RESET_RE.match(code):
            continue

        # Case item label
        start = 0
        label = LABEL_RE.match(code)
        if label and first not in ("if", "assign", "return") and not code.strip().startswith("else"):
            rest = code[label.end():]
            if not rest.strip():
                continue
            start = next(i for i, t in enumerate(toks) if t.start >= label.end())
        if toks[start].text == "else":
            start += 1
            if start >= len(toks):
                continue
        head = toks[start].text
        if head in SKIP_FIRST and head != "else":
            continue

        if head == "if":
            open_i = start + 1
            close_i = matching_paren(toks, open_i)
            if close_i is None:
                pending, pending_depth = ("if", None), sum(
                    t.text in ("(", "[", "{", "'{", "'(") for t in toks) - sum(
                    t.text in (")", "]", "}") for t in toks)
                yield Line(number, raw[index], code, toks, "if", (open_i + 1, len(toks)), None,
                           cond=None)
                continue
            lhs, region_end = None, len(toks)
            body = close_i + 1
            if body < len(toks) and toks[body].text != "begin":
                assign_i = find_assign(toks, body)
                if assign_i is not None:
                    lhs = toks[body].text
            yield Line(number, raw[index], code, toks, "if", (open_i + 1, region_end), lhs,
                       cond=(open_i, close_i))
            continue

        if head == "assign":
            start += 1
        if head == "return":
            yield Line(number, raw[index], code, toks, "return", (start + 1, len(toks)), None)
            if toks[-1].text != ";":
                pending, pending_depth = ("assign", None), 0
            continue
        assign_i = find_assign(toks, start)
        if assign_i is None:
            continue
        lhs = toks[start].text
        if lhs.startswith("unused"):
            continue
        if toks[start].text == "{":
            lhs = next((t.text for t in toks[start:assign_i] if t.kind == "id"), "")
        if toks[-1].text != ";":
            depth = sum(t.text in ("(", "[", "{", "'{", "'(") for t in toks)
            depth -= sum(t.text in (")", "]", "}") for t in toks)
            pending, pending_depth = ("assign", lhs), depth
        yield Line(number, raw[index], code, toks, "assign", (assign_i + 1, len(toks)), lhs)


def classify(line, region_has_cond):
    if line.kind == "if" or line.cond:
        return "control"
    if line.lhs and name_words(line.lhs) & CONTROL_WORDS:
        return "control"
    if region_has_cond:
        return "control"
    if line.lhs and line.kind in ("assign", "if"):
        base = re.sub(r"_(r|q|nxt|d|n)$", "", line.lhs)
        region = line.toks[line.region[0]:line.region[1]]
        own = any(t.kind == "id" and re.sub(r"_(r|q|nxt|d|n)$", "", t.text) == base for t in region)
        if own and any(t.text in ("+", "-") for t in region):
            return "control"
    rhs = [t.text for t in line.toks[line.region[0]:line.region[1]] if t.text != ";"]
    if len(rhs) == 1 and re.fullmatch(r"1'b[01]", rhs[0]):
        return "control"
    return "datapath"


# =============================================================================
# Operators
# =============================================================================
def replace(code, toks, pairs):
    """Replace token spans: pairs of ((first, last), text), last inclusive."""
    out, pos = "", 0
    for (first, last), text in sorted(pairs, key=lambda p: p[0][0]):
        out += code[pos:toks[first].start] + text
        pos = toks[last].end
    return out + code[pos:]


def protected(toks):
    """Tokens that set a width: part-select bounds, cast widths, replication counts."""
    keep, stack = set(), []
    for i, t in enumerate(toks):
        if t.text in ("(", "[", "{", "'{", "'("):
            stack.append(i)
        elif t.text in (")", "]", "}") and stack:
            j = stack.pop()
            inner = range(j + 1, i)
            nxt = toks[i + 1].text if i + 1 < len(toks) else ""
            depth, colon = 0, False
            for k in inner:
                if toks[k].text in ("(", "[", "{", "'{", "'("):
                    depth += 1
                elif toks[k].text in (")", "]", "}"):
                    depth -= 1
                elif depth == 0 and toks[k].text in (":", "+:", "-:"):
                    colon = True
            const_index = t.text == "]" and all(
                toks[k].kind == "num" or (toks[k].kind == "id" and toks[k].text.isupper())
                or toks[k].text in ("+", "-", "*", "(", ")") for k in inner)
            if (t.text == "]" and (colon or const_index)) or (t.text == ")" and nxt == "'("):
                keep.update(inner)
            if t.text == "{" and nxt == "{":
                keep.update(inner)
        if t.kind == "num" and i + 1 < len(toks) and toks[i + 1].text in ("'(", "{"):
            keep.add(i)
    return keep


def region_tokens(line):
    first, last = line.region
    if not hasattr(line, "keep"):
        line.keep = protected(line.toks)
    return [i for i in range(first, min(last, len(line.toks))) if i not in line.keep]


def op_invert(line):
    if line.kind != "if" or not line.cond:
        return None
    open_i, close_i = line.cond
    inner = line.code[line.toks[open_i].end:line.toks[close_i].start]
    return replace(line.code, line.toks, [((open_i, close_i), f"(!({inner.strip()}))")])


def op_swap(pairs_map, binary_only=True):
    def op(line):
        for i in region_tokens(line):
            t = line.toks[i]
            if t.text in pairs_map and (not binary_only or is_operand_end(line.toks[i - 1] if i else None)):
                return replace(line.code, line.toks, [((i, i), pairs_map[t.text])])
        return None
    return op


op_eq = op_swap({"==": "!=", "!=": "=="})
op_rel = op_swap({"<": "<=", "<=": "<", ">": ">=", ">=": ">"})
op_add = op_swap({"+": "-", "-": "+"})
op_logic = op_swap({"&&": "||", "||": "&&", "&": "|", "|": "&"})

NUM_RE = re.compile(r"^(?:(\d[\d_]*)\s*)?'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def bump(text):
    """Constant off by one: +1, or -1 where +1 overflows its width."""
    m = NUM_RE.match(text)
    if m:
        width, signed, base, digits = m.groups()
        radix = BASES[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = 1 << int(width) if width else None
        new = value + 1 if limit is None or value + 1 < limit else value - 1
        if new < 0:
            return None
        body = {2: "{:b}", 8: "{:o}", 10: "{:d}", 16: "{:X}"}[radix].format(new)
        body = body.rjust(len(digits.replace("_", "")), "0")
        if radix == 16 and digits.lower() == digits:
            body = body.lower()
        prefix = text[:text.index("'")]
        return f"{prefix}'{signed}{base}{body}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def op_const(line):
    for i in region_tokens(line):
        t = line.toks[i]
        nxt = line.toks[i + 1].text if i + 1 < len(line.toks) else ""
        prev = line.toks[i - 1].text if i else ""
        if t.kind != "num" or nxt in ("'(", "{") or prev == "[" and nxt in (":", "+:", "-:"):
            continue
        if prev == "[" and nxt == "]":
            continue
        new = bump(t.text)
        if new is not None:
            return replace(line.code, line.toks, [((i, i), new)])
    return None


STOP = {";", ",", ")", "]", "}", "?", ":"}
SUM_OK = {"+", "-", "*", "(", ")", "[", "]", "{", "}", ".", "::", "'(", ":", "+:", "-:", ","}


def op_drop(line):
    """Drop the last term of a top-level sum (the term becomes '0)."""
    first, last = line.region
    toks = line.toks
    if line.kind not in ("assign", "return"):
        return None
    depth, plus = 0, []
    end = len(toks) - 1 if toks[-1].text == ";" else len(toks)
    for i in range(first, min(last, end)):
        t = toks[i]
        if t.text in ("(", "[", "{", "'{", "'("):
            depth += 1
        elif t.text in (")", "]", "}"):
            depth -= 1
        elif depth == 0:
            if t.text in ("+", "-") and is_operand_end(toks[i - 1]):
                plus.append(i)
            elif t.kind not in ("id", "num", "sys") and t.text not in SUM_OK:
                return None
    if not plus or depth != 0:
        return None
    i = plus[-1]
    if i + 1 >= end:
        return None
    return replace(line.code, toks, [((i + 1, end - 1), "'0")])


def op_bitsel(line):
    toks = line.toks
    first, last = line.region
    for i in range(first, min(last, len(toks))):
        if toks[i].text != "[" or i == 0 or not is_operand_end(toks[i - 1]):
            continue
        if i + 2 < len(toks) and toks[i + 1].kind == "num" and toks[i + 2].text == "]":
            if not re.fullmatch(r"\d+", toks[i + 1].text):
                continue
            n = int(toks[i + 1].text)
            return replace(line.code, toks, [((i + 1, i + 1), str(n - 1 if n > 0 else 1))])
        if (i + 4 < len(toks) and toks[i + 1].kind == "num" and toks[i + 2].text == ":"
                and toks[i + 3].kind == "num" and toks[i + 4].text == "]"
                and re.fullmatch(r"\d+", toks[i + 1].text) and re.fullmatch(r"\d+", toks[i + 3].text)):
            hi, lo = int(toks[i + 1].text), int(toks[i + 3].text)
            if lo == 0 or hi < lo:
                continue
            return replace(line.code, toks, [((i + 1, i + 1), str(hi - 1)), ((i + 3, i + 3), str(lo - 1))])
    return None


ZERO_RE = re.compile(r"^(?:'0|\d*'[bBdDhH]0+|0)$")


def op_stuck(line):
    """Stuck-at on an enable: the right-hand side becomes '0 ('1 if it is zero)."""
    if line.kind not in ("assign", "port", "if") or not line.lhs:
        return None
    if line.kind == "port" and line.lhs.startswith("o_"):
        return None
    if last_word(line.lhs) not in ENABLE_WORDS:
        return None
    toks = line.toks
    if line.kind == "if":
        if not line.cond:
            return None
        body = line.cond[1] + 1
        assign_i = find_assign(toks, body)
        if assign_i is None:
            return None
        first = assign_i + 1
    else:
        first = line.region[0]
    last = line.region[1] if line.kind == "port" else len(toks)
    if line.kind != "port":
        if toks[-1].text != ";":
            return None
        last = len(toks) - 1
    if first >= last:
        return None
    rhs = line.code[toks[first].start:toks[last - 1].end].strip()
    value = "'1" if ZERO_RE.match(rhs) else "'0"
    return replace(line.code, toks, [((first, last - 1), value)])


OPERATORS = [
    ("invert_condition", op_invert),
    ("eq_ne", op_eq),
    ("lt_le", op_rel),
    ("add_sub", op_add),
    ("and_or", op_logic),
    ("constant_off_by_one", op_const),
    ("drop_term", op_drop),
    ("bit_select", op_bitsel),
    ("stuck_at_enable", op_stuck),
]


def mutations(line):
    """Applicable (operator, new code) pairs in the fixed operator order."""
    found = []
    for name, op in OPERATORS:
        new = op(line)
        if new is not None and new != line.code:
            found.append((name, new))
    return found


# =============================================================================
# Candidates
# =============================================================================
FILE_RE = re.compile(r"^rtl/tdbs_(" + "|".join(UNITS) + r")(_\w+)?\.sv$")


def git(*args):
    return subprocess.run(["git", "-C", str(ROOT)] + list(args), check=True,
                          capture_output=True, text=True).stdout


def unit_files(rev):
    files = []
    for path in git("ls-tree", "--name-only", rev, "rtl/").split():
        m = FILE_RE.match(path)
        if not m or path.endswith("_pkg.sv"):
            continue
        files.append((m.group(1), path))
    return sorted(files)


def candidates(rev, strict=True):
    found = []
    for unit, path in unit_files(rev):
        text = git("show", f"{rev}:{path}")
        if "placeholder body" in text:
            if strict:
                raise SystemExit(f"{path} at {rev} is still a placeholder: no draw")
            print(f"# {path} is a placeholder", file=sys.stderr)
        if re.search(r"^//.*\bgenerated\b", text, re.MULTILINE | re.IGNORECASE):
            continue
        for line in parse_lines(text):
            muts = mutations(line)
            if not muts:
                continue
            region = [line.toks[i].text for i in region_tokens(line)]
            line.cls = classify(line, any(t in COND_OPS for t in region))
            name, new = muts[line.number % len(muts)]
            indent = len(line.text) - len(line.text.lstrip())
            tail = line.text[len(line.code):] if line.text.startswith(line.code) else ""
            found.append({
                "unit": unit, "file": path, "line": line.number,
                "old": line.text.strip(), "new": (new + tail).strip(),
                "class": line.cls, "operator": name, "indent": indent,
            })
    return found


def make_random_source():
    data, counter = b"", 0
    while len(data) < RANDOM_BYTES:
        data += hashlib.sha256(RANDOM_SEED + counter.to_bytes(4, "big")).digest()
        counter += 1
    RANDOM_SOURCE.write_bytes(data[:RANDOM_BYTES])


def shuffled(keys):
    result = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def test_for(unit, rev):
    test = UNIT_TESTS.get(unit, TOP_TEST)
    path = test.split("::")[0]
    try:
        git("cat-file", "-e", f"{rev}:{path}")
    except subprocess.CalledProcessError:
        return TOP_TEST
    return test


# =============================================================================
# Table
# =============================================================================
def read_table(path=TABLE):
    rows, issued = [], 0
    lines = path.read_text().splitlines()
    for line in lines:
        m = re.match(r"# ids issued: (\d+)", line)
        if m:
            issued = int(m.group(1))
    body = [line for line in lines if not line.startswith("#")]
    rows = list(csv.DictReader(io.StringIO("\n".join(body) + "\n")))
    return rows, issued, [line for line in lines if line.startswith("#")]


def write_table(rows, issued, rev, header_lines=None, path=TABLE):
    out = io.StringIO()
    if header_lines:
        for line in header_lines:
            if line.startswith("# ids issued:"):
                line = f"# ids issued: {issued}"
            out.write(line + "\n")
    else:
        out.write(HEADER.format(rev=rev, issued=issued))
    writer = csv.DictWriter(out, FIELDS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow({k: row[k] for k in FIELDS})
    path.write_text(out.getvalue())


def draw(rev, existing, issued):
    cands = candidates(rev)
    by_key = {f"{c['file']}:{c['line']}": c for c in cands}
    taken = {(r["file"], int(r["line"])) for r in existing}
    taken |= {(r["file"], r["old"]) for r in existing}
    per_class = {cls: sum(r["class"] == cls for r in existing) for cls in CLASS_ROWS}
    per_unit = {}
    for r in existing:
        per_unit[r["unit"]] = per_unit.get(r["unit"], 0) + 1
    rows = []
    for key in shuffled(sorted(by_key)):
        c = by_key[key]
        if (c["file"], c["line"]) in taken or (c["file"], c["old"]) in taken:
            continue
        if per_class[c["class"]] >= CLASS_ROWS[c["class"]] or per_unit.get(c["unit"], 0) >= UNIT_CAP:
            continue
        per_class[c["class"]] += 1
        per_unit[c["unit"]] = per_unit.get(c["unit"], 0) + 1
        issued += 1
        rows.append(dict(c, id=f"M{issued:02d}", test=test_for(c["unit"], rev)))
        if all(per_class[k] >= CLASS_ROWS[k] for k in CLASS_ROWS):
            break
    missing = {k: CLASS_ROWS[k] - per_class[k] for k in CLASS_ROWS if per_class[k] < CLASS_ROWS[k]}
    if missing:
        raise SystemExit(f"too few candidate lines: {missing}")
    return rows, issued


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--rev", default="HEAD", help="git revision to draw from")
    parser.add_argument("--add", action="store_true",
                        help="append rows to an existing table up to the class counts")
    parser.add_argument("--list", choices=("all", "control", "datapath"),
                        help="print the candidate lines and their faults, write nothing")
    parser.add_argument("--make-random-source", action="store_true",
                        help="write the random source file from its fixed seed")
    args = parser.parse_args()

    if args.make_random_source:
        make_random_source()
        return 0
    if not RANDOM_SOURCE.exists():
        raise SystemExit(f"missing {RANDOM_SOURCE.relative_to(ROOT)}")
    rev = git("rev-parse", "--short=12", args.rev).strip()

    if args.list:
        counts = {}
        for c in candidates(rev, strict=False):
            counts[(c["unit"], c["class"])] = counts.get((c["unit"], c["class"]), 0) + 1
            if args.list in ("all", c["class"]):
                print(f"{c['file']}:{c['line']} [{c['class']}] {c['operator']}\n"
                      f"    - {c['old']}\n    + {c['new']}")
        for (unit, cls), n in sorted(counts.items()):
            print(f"# {unit:7s} {cls:8s} {n}")
        return 0

    if TABLE.exists():
        if not args.add:
            raise SystemExit(f"{TABLE.relative_to(ROOT)} exists: the draw happens once (use --add)")
        existing, issued, header = read_table()
        rows, issued = draw(rev, existing, issued)
        write_table(existing + rows, issued, rev, header + [f"# rows added from revision {rev}"])
    else:
        if args.add:
            raise SystemExit("no table to add to")
        rows, issued = draw(rev, [], 0)
        write_table(rows, issued, rev)
    for row in rows:
        print(f"{row['id']} {row['unit']:6s} {row['class']:8s} {row['file']}:{row['line']} "
              f"{row['operator']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
