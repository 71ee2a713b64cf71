#!/usr/bin/env python3
"""Draws one-line RTL faults and appends them to the mutant table.

Lines are drawn with GNU shuf and the committed random source, so a draw is
reproducible from the RTL, the table and the command line alone (and the git
history, for a draw on the lines changed since a commit). Existing rows are
never changed.
"""

import argparse
import csv
import random
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.csv"
RANDOM_SOURCE = HERE / "random_source.bin"

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
TABLE_NOTE = ("# deliberate test bugs: each row is applied by dv/mutants/run.py to a copy "
              "of rtl/ under build/mutants/, never to the design")


UNITS = ["cmd", "csr_walker", "index_streamer", "gather_issue", "feature_cache", "axi_rd_mgr",
         "neighbor_reorder", "unpack", "reduce", "norm_pack", "writeback", "sampler"]


def unit_files(unit):
    files = sorted(ROOT.glob(f"rtl/abx_{unit}*.sv"))
    if unit == "reduce":
        files += sorted(ROOT.glob("rtl/arith/*.sv"))
    return files


# tokens

NUMBER = r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?"
OPERATORS = ["<<<=", ">>>=", "===", "!==", "<<<", ">>>", "<<=", ">>=", "|->", "|=>", "<->",
             "->", "+:", "-:", "::", "==", "!=", "<=", ">=", "&&", "||", "<<", ">>", "++",
             "--", "+=", "-=", "**", "~&", "~|", "~^", "^~"]
TOKEN = re.compile(r'\s*(?:(?P<str>"(?:\\.|[^"\\])*")|(?P<num>' + NUMBER + r')'
                   r"|(?P<id>[A-Za-z_][\w$]*|\$[\w$]+)"
                   r"|(?P<op>" + "|".join(re.escape(o) for o in OPERATORS) + r"|[^\s\w]))")

KEYWORDS = {"assign", "if", "else", "case", "unique", "unique0", "priority", "casez", "casex",
            "for", "foreach", "while", "begin", "end", "default", "return", "endcase",
            "always_ff", "always_comb", "always_latch", "always", "posedge", "negedge", "or",
            "inside", "int", "unsigned", "signed", "logic", "genvar"}
OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}
COMPARISONS = {"==", "!=", "<", "<=", ">", ">="}


class Tok:
    __slots__ = ("kind", "text", "start", "end", "depth")

    def __init__(self, kind, text, start, end, depth):
        self.kind, self.text, self.start, self.end, self.depth = kind, text, start, end, depth


def tokenize(text):
    tokens = []
    position = 0
    depth = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match or match.end() == position:
            break
        kind = match.lastgroup
        value = match.group(kind)
        start = match.start(kind)
        if value in CLOSERS:
            depth -= 1
        tokens.append(Tok(kind, value, start, match.end(), depth))
        if value in OPENERS:
            depth += 1
        position = match.end()
    return tokens


def operand_end(token):
    return token.kind in ("id", "num") and token.text not in KEYWORDS or token.text in CLOSERS


def is_binary(tokens, index):
    return index > 0 and operand_end(tokens[index - 1])


def is_assignment_arrow(tokens, index):
    """a depth-0 '<=' after nothing but an lvalue is a non-blocking assignment"""
    if tokens[index].depth != 0:
        return False
    for token in tokens[:index]:
        if token.depth != 0 or token.kind in ("id", "num"):
            continue
        if token.text in (".", ":", "[", "]", "{", "}", ","):
            continue
        return False
    return True


def in_range_bound(tokens, index):
    """tokens[index] lies in the bounds of a part select such as [W-1:0]"""
    depth = tokens[index].depth
    if depth == 0:
        return False
    for other in range(index, -1, -1):
        if tokens[other].depth == depth - 1 and tokens[other].text in OPENERS:
            if tokens[other].text != "[":
                return False
            close = matching(tokens, other)
            end = close if close is not None else len(tokens)
            return any(tokens[k].depth == depth and tokens[k].text in (":", "+:", "-:")
                       for k in range(other + 1, end))
    return False


def one_value(tokens, index):
    """end index of a literal one at tokens[index] (1, 'd1, 32'd1, 1'b1, T'(1))"""
    if index >= len(tokens):
        return None
    token = tokens[index]
    if token.kind == "num" and re.fullmatch(r"(\d*'[sS]?[bdhoBDHO])?0*1", token.text.replace("_", "")):
        return index
    if (token.kind in ("id", "num") and index + 3 < len(tokens) and tokens[index + 1].text == "'"
            and tokens[index + 2].text == "(" and tokens[index + 3].text == "1"
            and index + 4 < len(tokens) and tokens[index + 4].text == ")"):
        return index + 4
    return None


def matching(tokens, index):
    """index of the bracket that closes tokens[index], or None on this line"""
    want = OPENERS[tokens[index].text]
    for other in range(index + 1, len(tokens)):
        if tokens[other].text == want and tokens[other].depth == tokens[index].depth:
            return other
    return None


def replace(text, start, end, new):
    return text[:start] + new + text[end:]


# operators, in their fixed order; each returns the new text or None


def op_invert_condition(text, tokens):
    for index, token in enumerate(tokens):
        if token.text == "if" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            close = matching(tokens, index + 1)
            if close is None:
                return None
            inner = text[tokens[index + 1].end:tokens[close].start]
            return replace(text, tokens[index + 1].start, tokens[close].end, f"(!({inner}))")
    return None


def op_swap_equality(text, tokens):
    for token in tokens:
        if token.text in ("==", "!="):
            return replace(text, token.start, token.end, "!=" if token.text == "==" else "==")
    return None


def op_swap_strictness(text, tokens):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for index, token in enumerate(tokens):
        if token.text not in swap or not is_binary(tokens, index):
            continue
        if token.text == "<=" and is_assignment_arrow(tokens, index):
            continue
        if index > 0 and tokens[index - 1].text == "#":
            continue
        return replace(text, token.start, token.end, swap[token.text])
    return None


def op_flip_one(text, tokens):
    for index, token in enumerate(tokens):
        if (token.text in ("+", "-") and is_binary(tokens, index) and one_value(tokens, index + 1)
                and not in_range_bound(tokens, index)):
            return replace(text, token.start, token.end, "-" if token.text == "+" else "+")
    return None


def op_drop_plus_one(text, tokens):
    for index, token in enumerate(tokens):
        if token.text == "+" and is_binary(tokens, index) and not in_range_bound(tokens, index):
            last = one_value(tokens, index + 1)
            if last is not None:
                return replace(text, tokens[index - 1].end, tokens[last].end, "")
    return None


def op_swap_logic(text, tokens):
    for token in tokens:
        if token.text in ("&&", "||"):
            return replace(text, token.start, token.end, "||" if token.text == "&&" else "&&")
    return None


def op_flip_constant(text, tokens):
    flips = {"1'b1": "1'b0", "1'b0": "1'b1", "'1": "'0", "'0": "'1"}
    for token in tokens:
        if token.text in flips:
            return replace(text, token.start, token.end, flips[token.text])
    return None


def op_swap_arms(text, tokens):
    for index, token in enumerate(tokens):
        if token.text != "?":
            continue
        nested = 0
        colon = None
        for other in range(index + 1, len(tokens)):
            if tokens[other].depth < token.depth:
                return None
            if tokens[other].depth != token.depth:
                continue
            if tokens[other].text == "?":
                nested += 1
            elif tokens[other].text == ":":
                if nested == 0:
                    colon = other
                    break
                nested -= 1
        if colon is None or colon == index + 1:
            return None
        stop = None
        for other in range(colon + 1, len(tokens)):
            if tokens[other].depth < token.depth or (
                    tokens[other].depth == token.depth and tokens[other].text in (";", ",")):
                stop = other
                break
        if stop is None or stop == colon + 1:
            return None
        first = text[tokens[index + 1].start:tokens[colon - 1].end]
        second = text[tokens[colon + 1].start:tokens[stop - 1].end]
        return (text[:tokens[index + 1].start] + second + text[tokens[colon - 1].end:tokens[colon + 1].start]
                + first + text[tokens[stop - 1].end:])
    return None


def op_narrow_select(text, tokens):
    for index, token in enumerate(tokens):
        if token.text != "[":
            continue
        close = matching(tokens, index)
        if close is None:
            continue
        colons = [k for k in range(index + 1, close)
                  if tokens[k].text == ":" and tokens[k].depth == token.depth + 1]
        if len(colons) != 1:
            continue
        high = text[tokens[index + 1].start:tokens[colons[0] - 1].end]
        low = text[tokens[colons[0] + 1].start:tokens[close - 1].end]
        if high == low or not high:
            continue
        folded = re.fullmatch(r"(.*\S)\s*-\s*(\d+)", high)
        if high.isdigit():
            if int(high) == 0:
                continue
            new_high = str(int(high) - 1)
        elif folded and "?" not in high:
            new_high = f"{folded.group(1)} - {int(folded.group(2)) + 1}"
        else:
            new_high = f"{high} - 1"
        return replace(text, tokens[index + 1].start, tokens[colons[0] - 1].end, new_high)
    return None


def bump_literal(literal):
    match = re.fullmatch(r"(\d*)'([sS]?)([bdhoBDHO])([0-9a-fA-F_]+)", literal)
    if match:
        size, signed, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
        value = int(digits.replace("_", ""), radix) + 1
        if size and value >= 1 << int(size):
            value -= 2
        formatted = {2: "{:b}", 10: "{:d}", 16: "{:X}", 8: "{:o}"}[radix].format(value)
        return f"{size}'{signed}{base}{formatted}"
    if re.fullmatch(r"\d[\d_]*", literal):
        return str(int(literal.replace("_", "")) + 1)
    return None


def op_shift_constant(text, tokens):
    for index, token in enumerate(tokens):
        if token.text not in COMPARISONS or not is_binary(tokens, index):
            continue
        if token.text == "<=" and is_assignment_arrow(tokens, index):
            continue
        if index + 1 < len(tokens) and tokens[index + 1].kind == "num":
            bumped = bump_literal(tokens[index + 1].text)
            if bumped:
                return replace(text, tokens[index + 1].start, tokens[index + 1].end, bumped)
    return None


def op_swap_add_sub(text, tokens):
    for index, token in enumerate(tokens):
        if token.text in ("+", "-") and is_binary(tokens, index) and not in_range_bound(tokens, index):
            return replace(text, token.start, token.end, "-" if token.text == "+" else "+")
    return None


def op_swap_bitwise(text, tokens):
    swap = {"&": "|", "|": "&", "^": "|"}
    for index, token in enumerate(tokens):
        if token.text in swap and is_binary(tokens, index):
            return replace(text, token.start, token.end, swap[token.text])
    return None


def op_drop_negation(text, tokens):
    for index, token in enumerate(tokens):
        if token.text in ("!", "~") and not is_binary(tokens, index):
            end = token.end
            while end < len(text) and text[end] == " ":
                end += 1
            return replace(text, token.start, end, "")
    return None


def op_swap_shift(text, tokens):
    for token in tokens:
        if token.text in ("<<", ">>"):
            return replace(text, token.start, token.end, ">>" if token.text == "<<" else "<<")
    return None


OPERATOR_LIST = [
    ("invert_condition", op_invert_condition),
    ("swap_equality", op_swap_equality),
    ("swap_strictness", op_swap_strictness),
    ("flip_one", op_flip_one),
    ("drop_plus_one", op_drop_plus_one),
    ("swap_logic", op_swap_logic),
    ("flip_constant", op_flip_constant),
    ("swap_arms", op_swap_arms),
    ("narrow_select", op_narrow_select),
    ("shift_constant", op_shift_constant),
    ("swap_add_sub", op_swap_add_sub),
    ("swap_bitwise", op_swap_bitwise),
    ("drop_negation", op_drop_negation),
    ("swap_shift", op_swap_shift),
]


def pick_fault(relpath, number, text):
    """first operator that fits, starting at a place seeded by the line's position"""
    tokens = tokenize(text)
    start = random.Random(f"{relpath}:{number}").randrange(len(OPERATOR_LIST))
    for step in range(len(OPERATOR_LIST)):
        name, function = OPERATOR_LIST[(start + step) % len(OPERATOR_LIST)]
        new = function(text, tokens)
        if new is not None and new != text:
            return name, new
    return None


# candidate lines

DECLARATION_WORDS = {"logic", "wire", "reg", "bit", "byte", "int", "integer", "input", "output",
                     "inout", "parameter", "localparam", "typedef", "import", "genvar", "function",
                     "task", "package", "struct", "enum", "automatic", "longint", "shortint", "var"}
STRUCTURE_WORDS = {"endfunction", "endtask", "endmodule", "endpackage", "endgenerate", "generate",
                   "initial", "final", "always_ff", "always_comb", "always_latch", "always",
                   "endcase", "fork", "join"}
STATEMENT_WORDS = {"assign", "if", "else", "case", "unique", "unique0", "priority", "casez",
                   "casex", "for", "foreach", "while", "begin", "end", "default", "return",
                   "do", "break", "continue"}
CHECK_WORDS = {"assert", "assume", "cover", "restrict", "$error", "$fatal", "$warning",
               "$info", "$display", "$write", "$finish", "$stop"}
STRUCTURE = re.compile(r"((end|else|begin)\b\s*)+(:\s*\w+)?|\w+\s*:\s*begin(\s*:\s*\w+)?"
                       r"|default\s*:\s*begin|\)\s*;?|\);")


def strip_comments(lines):
    out = []
    in_block = False
    for line in lines:
        result = ""
        position = 0
        while position < len(line):
            if in_block:
                end = line.find("*/", position)
                if end < 0:
                    position = len(line)
                else:
                    in_block = False
                    position = end + 2
                continue
            match = re.compile(r'"(?:\\.|[^"\\])*"|//|/\*').search(line, position)
            if not match:
                result += line[position:]
                break
            result += line[position:match.start()]
            if match.group() == "//":
                break
            if match.group() == "/*":
                in_block = True
                position = match.end()
                continue
            result += match.group()
            position = match.end()
        out.append(result.rstrip())
    return out


def is_declaration(tokens):
    """a type followed by a name: variables, nets, instances"""
    if not tokens:
        return False
    first = tokens[0].text
    if first in DECLARATION_WORDS:
        return True
    if tokens[0].kind != "id" or first in STATEMENT_WORDS or first in KEYWORDS:
        return False
    index = 1
    while index + 1 < len(tokens) and tokens[index].text == "::":
        index += 2
    while index < len(tokens) and tokens[index].text in ("signed", "unsigned"):
        index += 1
    while index < len(tokens) and tokens[index].text == "[":
        close = matching(tokens, index)
        if close is None:
            return False
        index = close + 1
    if index < len(tokens) and tokens[index].text == "#":
        return True
    return index < len(tokens) and tokens[index].kind == "id" and tokens[index].text not in KEYWORDS


def candidate_lines(path):
    """(line number, text) of the lines that hold logic"""
    raw = path.read_text().splitlines()
    code = strip_comments(raw)
    out = []
    skip_depth = 0
    skip_until_semicolon = False
    in_header = False
    in_parameters = False
    sim_only = 0
    for number, (line, clean) in enumerate(zip(raw, code), start=1):
        text = clean.strip()
        tokens = tokenize(text)
        depth_change = sum(1 for t in tokens if t.text in OPENERS) - sum(1 for t in tokens if t.text in CLOSERS)

        if text.startswith("`"):
            if re.match(r"`(ifndef|ifdef)\s+SYNTHESIS\b", text) or sim_only and re.match(r"`if", text):
                sim_only += 1
            elif sim_only and text.startswith("`endif"):
                sim_only -= 1
            if not re.match(r"`(ifn?def|else|elsif|endif|include|define|undef|timescale)\b", text):
                skip_depth = max(depth_change, 0)
            continue
        if sim_only or not text:
            continue
        if skip_depth:
            skip_depth += depth_change
            continue
        if skip_until_semicolon:
            if ";" in text:
                skip_until_semicolon = False
            continue
        if in_header:
            if re.search(r"\)\s*;$", text):
                in_header = False
            continue
        if in_parameters:
            if re.match(r"\)\s*\w+\s*\(", text):
                in_parameters = False
            continue

        first = tokens[0].text if tokens else ""
        if first == "module":
            in_header = not text.endswith(";")
            continue
        if re.match(r"\w+\s*#\s*\($", text):
            in_parameters = True
            continue
        if first in CHECK_WORDS or any(t.text in CHECK_WORDS for t in tokens):
            skip_depth = max(depth_change, 0)
            if not text.endswith(";") and depth_change == 0:
                skip_until_semicolon = True
            continue
        if re.match(r"\w+\s*:\s*(assert|assume|cover)\b", text):
            skip_until_semicolon = not text.endswith(";")
            continue
        if STRUCTURE.fullmatch(text):
            continue
        if first == "for" and "genvar" in text:
            continue
        if first in STRUCTURE_WORDS:
            continue
        if is_declaration(tokens):
            instance = len(tokens) == 3 and tokens[1].kind == "id" and tokens[2].text == "("
            if not instance and not text.endswith(";"):
                skip_depth = max(depth_change, 0)
                skip_until_semicolon = skip_depth == 0
            continue
        if first == "." and not any(t.kind == "op" and t.text not in "()[]{}.,'" for t in tokens[2:]):
            continue
        if re.search(r"\bbegin\s*:\s*g_\w+$", text):
            continue
        if re.match(r"(assign\s+)?unused\w*\s*=", text):
            continue
        if re.fullmatch(r"if\s*\(\s*!\s*rst_ni\s*\)\s*begin", text):
            continue
        out.append((number, line))
    return out


# classification

CONTROL_PARTS = {"valid", "ready", "state", "count", "cnt", "ptr", "head", "tail", "full",
                 "empty", "busy", "done", "last", "first", "credit", "pending", "req", "ack",
                 "grant", "fire", "push", "pop", "start", "stop", "abort", "err", "error", "idle",
                 "en", "enable", "sel", "take", "free", "left", "lines", "flag", "word", "seg",
                 "tag", "room", "any", "none", "hit", "miss", "alloc", "stall", "issue", "retire",
                 "drain", "fence", "irq", "slot", "job", "ring", "doorbell", "kill", "flush",
                 "wait", "run", "lock", "owner", "pos", "index", "idx", "id", "beat", "len",
                 "order", "next", "load", "open", "close", "end", "active", "avail", "mshr",
                 "inflight", "outstanding", "depth", "level", "levels", "kind", "op", "mode"}
DATA_PARTS = {"data", "sum", "acc", "mant", "exp", "sign", "frac", "lane", "lanes", "weight",
              "feat", "feature", "value", "result", "norm", "round", "shift", "sig", "prod",
              "larger", "smaller", "aligned", "zeros", "nan", "inf", "scale", "bits", "elem",
              "addr", "address", "byte", "bytes", "strb", "mask", "identity", "max", "min", "raw",
              "wdata", "rdata", "mul", "add", "product", "fp32", "bf16", "int8", "int32",
              "left", "right", "out", "in", "row", "line", "payload", "record"}


def lvalue(tokens):
    """the assigned name, its last field first, or None"""
    index = 1 if tokens and tokens[0].text == "assign" else 0
    while index < len(tokens) and tokens[index].text in ("else", "default", ":") or (
            index + 1 < len(tokens) and tokens[index + 1].text == ":" and tokens[index].kind == "id"
            and tokens[index].text != "assign"):
        index += 2 if tokens[index].text not in ("else", ":") else 1
    names = []
    for token in tokens[index:]:
        if token.text in ("=", "<=") and token.depth == 0:
            return names
        if token.kind == "id" and token.depth == 0:
            names.append(token.text)
        elif token.depth == 0 and token.text not in (".", "[", "]"):
            return None
    return None


def classify(relpath, text):
    tokens = tokenize(text.strip())
    words = {t.text for t in tokens}
    if words & {"if", "case", "unique", "priority", "for", "while"}:
        return "control"
    if relpath.startswith("rtl/arith/"):
        return "data"
    names = lvalue(tokens)
    if names:
        for name in reversed(names):
            parts = set(name.lower().split("_"))
            if parts & CONTROL_PARTS - DATA_PARTS:
                return "control"
            if parts & DATA_PARTS:
                return "data"
            if parts & CONTROL_PARTS:
                return "control"
    if words & (COMPARISONS | {"&&", "||", "!"}):
        return "control"
    return "data"


def changed_lines(path, revision):
    """line numbers of the file as it stands that were added or changed since revision"""
    relpath = str(path.relative_to(ROOT))
    result = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", "--no-color", "--no-ext-diff",
                             "--no-renames", revision, "--", relpath],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"git diff {revision} -- {relpath} failed: {result.stderr.strip()}")
    numbers = set()
    for line in result.stdout.splitlines():
        hunk = re.match(r"@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@", line)
        if hunk:
            first = int(hunk.group(1))
            count = 1 if hunk.group(2) is None else int(hunk.group(2))
            numbers.update(range(first, first + count))
    return numbers


def resolve(revision):
    result = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--verify", "--quiet",
                             f"{revision}^{{commit}}"], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"--changed-since {revision}: no such commit")
    return result.stdout.strip()


def unit_candidates(unit, revision=None):
    """(relpath, line number, text) of a unit's candidate lines, all or those changed since revision"""
    out = []
    for path in unit_files(unit):
        relpath = str(path.relative_to(ROOT))
        lines = candidate_lines(path)
        if revision:
            changed = changed_lines(path, revision)
            lines = [(number, text) for number, text in lines if number in changed]
        out += [(relpath, number, text) for number, text in lines]
    return out


# table

def read_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        rows = list(csv.DictReader(line for line in handle if not line.startswith("#")))
    for row in rows:
        if list(row.keys()) != COLUMNS:
            sys.exit(f"{path}: columns are {list(row.keys())}, expected {COLUMNS}")
    return rows


def live(row):
    return not row["status"].startswith("removed")


def shuffled(items):
    if not RANDOM_SOURCE.exists():
        sys.exit(f"missing random source {RANDOM_SOURCE}")
    result = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def shares(count, sizes):
    """largest-remainder split of count in proportion to sizes"""
    total = sum(sizes.values())
    exact = {unit: count * size / total for unit, size in sizes.items()}
    result = {unit: int(value) for unit, value in exact.items()}
    order = sorted(sizes, key=lambda unit: (-(exact[unit] - result[unit]), list(sizes).index(unit)))
    for unit in order[:count - sum(result.values())]:
        result[unit] += 1
    return result


def main():
    global ROOT
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", help="unit names, as in rtl/abx_UNIT*.sv")
    parser.add_argument("--count", type=int, help="rows to add over these units")
    parser.add_argument("--census", action="store_true", help="print the candidate lines of every unit")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT_OR_FILE=TEST",
                        help="registered test that must catch a row of this unit or file")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--root", type=Path, default=ROOT, help="tree whose rtl/ is drawn from")
    parser.add_argument("--changed-since", metavar="REV",
                        help="draw only from lines added or changed since this commit")
    parser.add_argument("--dry-run", action="store_true", help="print the rows and leave the table")
    args = parser.parse_args()
    ROOT = args.root.resolve()
    revision = resolve(args.changed_since) if args.changed_since else None
    if args.census:
        for unit in args.units or UNITS:
            print(f"{unit:18s} {len(unit_candidates(unit, revision)):5d}")
        return 0
    if not args.units or args.count is None:
        parser.error("--units and --count are needed for a draw")

    tests = {}
    for item in args.test:
        key, _, test = item.partition("=")
        if not test:
            sys.exit(f"--test {item}: expected UNIT=TEST or FILE=TEST")
        tests[key] = test

    registry = "".join(path.read_text() for path in [ROOT / "dv" / "tests.mk",
                                                     *sorted(ROOT.glob("dv/tests_*.mk"))])
    for test in tests.values():
        if not re.search(rf"cocotb_test,{re.escape(test)},", registry):
            sys.exit(f"test {test} is not registered in dv/tests.mk or dv/tests_*.mk")

    rows = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    kinds = {"control": 0, "data": 0}
    for row in rows:
        if live(row):
            kinds[row["kind"]] += 1
    next_id = 1 + max((int(row["id"].lstrip("m")) for row in rows), default=0)

    pools = {}
    for unit in args.units:
        if not unit_files(unit):
            sys.exit(f"unit {unit}: no RTL file matches rtl/abx_{unit}*.sv")
        pools[unit] = {f"{relpath}:{number}": text
                       for relpath, number, text in unit_candidates(unit, revision)}
        if not pools[unit]:
            sys.exit(f"unit {unit}: no candidate line" + (f" changed since {args.changed_since}"
                                                          if revision else ""))
    quota = shares(args.count, {unit: len(pool) for unit, pool in pools.items()})

    added = []
    for unit in args.units:
        order = shuffled(sorted(pools[unit], key=lambda key: (key.split(":")[0], int(key.split(":")[1]))))
        faults = {}
        for _ in range(quota[unit]):
            wanted = "control" if kinds["control"] <= kinds["data"] else "data"
            choice = fallback = None
            for key in order:
                relpath, number = key.rsplit(":", 1)
                if (relpath, int(number)) in taken:
                    continue
                if key not in faults:
                    text = pools[unit][key]
                    fault = pick_fault(relpath, int(number), text.strip())
                    faults[key] = fault and (classify(relpath, text), *fault)
                if not faults[key]:
                    continue
                if faults[key][0] == wanted:
                    choice = key
                    break
                fallback = fallback or key
            choice = choice or fallback
            if choice is None:
                sys.exit(f"unit {unit}: no line left that an operator fits")
            relpath, number = choice.rsplit(":", 1)
            kind, operator, new = faults[choice]
            test = tests.get(relpath) or tests.get(unit)
            if not test:
                sys.exit(f"no test named for {relpath} (unit {unit}); give --test {unit}=TEST")
            row = dict(id=f"m{next_id:03d}", unit=unit, file=relpath, line=number, kind=kind,
                       operator=operator, old=pools[unit][choice].strip(), new=new, test=test,
                       status="")
            next_id += 1
            taken.add((relpath, int(number)))
            kinds[kind] += 1
            added.append(row)

    writer = csv.DictWriter(sys.stdout, COLUMNS, lineterminator="\n")
    writer.writerows(added)
    print(f"{len(added)} rows drawn; table then holds {kinds['control']} control and "
          f"{kinds['data']} data rows", file=sys.stderr)
    if args.dry_run:
        return 0
    new_table = not args.table.exists()
    with args.table.open("a", newline="") as handle:
        if new_table:
            handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, COLUMNS, lineterminator="\n")
        if new_table:
            writer.writeheader()
        writer.writerows(added)
    return 0


if __name__ == "__main__":
    sys.exit(main())
