#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table."""

import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = ["intake", "map", "valid", "sb", "gc", "alloc", "sched", "wm", "regs", "common", "journal", "wear", "ckpt", "rebuild"]
FIRST_SEED = "hacksaw-mutants-1"
TOTAL = 30
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status", "waiver"]

# Operators, tried in this order; a line takes the first one that applies
OPERATORS = ["eq_ne", "lt_le", "and_or", "invert", "inc_dec", "const_bit", "drop_term", "swap_dq", "add_sub",
             "shift", "zero_ones"]

HEADER = """\
# Mutant table: deliberate test bugs. Each row is one planted one-line RTL fault. dv/mutants/run.py applies it to a
# copy of rtl/ under build/mutants/<id>/ and runs the row's test there; the shipped rtl/ never carries one.
# Rows are drawn by dv/mutants/draw.py. By hand we only add tests to a row's test column (comma separated) when
# a survivor gets a new test, and write a waiver reason (at most two rows); run.py writes the status. A row leaves
# the table only if it does not build or its line is gone, and later draws only add rows (draw.py --add N).
# Classes: control is an if or case condition, or an assignment to a one-bit signal, an enumerated state or a
# signal named as a handshake, enable or flag; data is every other assignment (payload, counts, addresses).
# Operators in the order tried: {operators}
"""

CONTROL_NAME = re.compile(r"(valid|ready|vld|rdy|(^|_)en(_|$)|enable|state|busy|full|empty|stall|grant|gnt|req|ack|"
                          r"done|start|pop|push|fire|take|credit|allow|sel|kill|flush|pend|active|hit|miss|hold|"
                          r"urgent|idle|last|first|wait|block|run|lock|ok|err|match|clear|(^|_)go(_|$))")
KEEP_SYSTEM = {"$clog2", "$bits", "$signed", "$unsigned"}
ASSIGN_OPS = {"<=", "=", "|=", "&=", "^=", "+=", "-="}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_][A-Za-z0-9_$]*|\$[A-Za-z_]\w*|`\w+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|\|->|\|=>|<->|->|<<=|>>=|==|!=|<=|>=|&&|\|\||<<|>>|\*\*|::|\+:|-:|\+\+|--|
         \+=|-=|\|=|&=|\^=|~&|~\||~\^|\^~|.)
""", re.VERBOSE)


def tokenize(code):
    tokens = []
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        if kind == "space":
            continue
        tokens.append((kind, match.group(), match.start(), match.end()))
    return tokens


def blank_comments(text):
    """Replace comments by spaces, keeping every offset and line break."""
    out = []
    i = 0
    n = len(text)
    while i < n:
        if text.startswith("//", i):
            j = text.find("\n", i)
            j = n if j < 0 else j
            out.append(" " * (j - i))
            i = j
        elif text.startswith("/*", i):
            j = text.find("*/", i + 2)
            j = n if j < 0 else j + 2
            out.append("".join(c if c == "\n" else " " for c in text[i:j]))
            i = j
        elif text[i] == '"':
            j = i + 1
            while j < n and text[j] != '"' and text[j] != "\n":
                j += 2 if text[j] == "\\" else 1
            out.append(text[i:j + 1])
            i = j + 1
        else:
            out.append(text[i])
            i += 1
    return "".join(out)


def number_value(text):
    text = text.replace("_", "").replace(" ", "")
    match = re.fullmatch(r"(\d*)'[sS]?([bBoOdDhH])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2).lower()])
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def matching(tokens, start, opener, closer):
    depth = 0
    for i in range(start, len(tokens)):
        if tokens[i][1] == opener:
            depth += 1
        elif tokens[i][1] == closer:
            depth -= 1
            if depth == 0:
                return i
    return None


# Types

class Types:
    """Typedefs of every RTL file: logic vectors with their dimension count, enums and structs."""

    def __init__(self, texts):
        self.vectors = {}
        self.enums = set()
        self.structs = set()
        for text in texts:
            for match in re.finditer(r"typedef\s+(?:logic|bit)\s*(?:signed\s*)?((?:\[[^\]]*\]\s*)*)(\w+)\s*;", text):
                self.vectors[match.group(2)] = match.group(1).count("[")
            for match in re.finditer(r"typedef\s+enum\b[^{;]*\{[^}]*\}\s*(\w+)\s*;", text):
                self.enums.add(match.group(1))
            for match in re.finditer(r"typedef\s+(?:struct|union)\b[^{;]*\{.*?\}\s*(\w+)\s*;", text, re.S):
                self.structs.add(match.group(1))

    def declarations(self, text):
        decls = {}
        pattern = re.compile(r"^\s*(?:(?:input|output|inout)\s+)?(?:var\s+)?(?:(?:\w+::)?(\w+))\s*(?:signed\s*|unsigned\s*)?"
                             r"((?:\[[^\]]*\]\s*)*)([A-Za-z_]\w*)\s*((?:\[[^\]]*\]\s*)*)\s*(?:[,;)]|$)")
        for line in text.splitlines():
            match = pattern.match(line)
            if not match:
                continue
            base, packed, name, unpacked = match.groups()
            if base in ("logic", "bit", "wire", "reg"):
                kind, dims = "logic", 0
            elif base in self.vectors:
                kind, dims = "logic", self.vectors[base]
            elif base in self.enums:
                kind, dims = "enum", 0
            elif base in self.structs:
                kind, dims = "struct", 0
            else:
                continue
            decls[name] = (kind, dims + packed.count("["), unpacked.count("["))
        return decls


# Statements

class Statement:
    def __init__(self, regions, lhs_tokens, condition, context):
        self.regions = regions
        self.lhs = lhs_tokens
        self.condition = condition
        self.context = context


def parse_assignment(tokens, i, context):
    """LHS, operator, RHS up to a final ';'. Returns (lhs tokens, rhs region) or None."""
    depth = 0
    for j in range(i, len(tokens)):
        text = tokens[j][1]
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif depth == 0 and text in ASSIGN_OPS:
            lhs = tokens[i:j]
            if not lhs or tokens[-1][1] != ";" or j + 1 >= len(tokens) - 1:
                return None
            if not is_lvalue(lhs):
                return None
            return lhs, (tokens[j + 1][2], tokens[-2][3])
        elif text == ";":
            return None
    return None


def is_lvalue(lhs):
    if lhs[0][1] == "{":
        return matching(lhs, 0, "{", "}") == len(lhs) - 1
    if lhs[0][0] != "ident" or lhs[0][1].startswith(("$", "`")) or lhs[0][1] in KEYWORDS:
        return False
    k = 1
    while k < len(lhs):
        if lhs[k][1] == "[":
            close = matching(lhs, k, "[", "]")
            if close is None:
                return False
            k = close + 1
        elif lhs[k][1] == "." and k + 1 < len(lhs) and lhs[k + 1][0] == "ident":
            k += 2
        else:
            return False
    return True


KEYWORDS = {"if", "else", "begin", "end", "case", "casez", "casex", "endcase", "for", "unique", "priority",
            "unique0", "default", "assign", "return", "logic", "localparam", "parameter", "typedef", "always_ff",
            "always_comb", "always_latch", "always", "initial", "final", "function", "endfunction", "module",
            "endmodule", "genvar", "int", "automatic", "while", "repeat", "forever", "foreach", "inside"}


def parse_statement(tokens, context):
    """Recognize one complete statement on a line and return its mutable regions."""
    i = 0
    while i < len(tokens) and tokens[i][1] in ("end", "else"):
        i += 1
    if i >= len(tokens):
        return None
    first = tokens[i][1]
    procedural = context in ("proc", "func")

    if first == "assign":
        if context != "module":
            return None
        parsed = parse_assignment(tokens, i + 1, context)
        return Statement([parsed[1]], parsed[0], False, context) if parsed else None
    if not procedural:
        return None

    if first == "if":
        if i + 1 >= len(tokens) or tokens[i + 1][1] != "(":
            return None
        close = matching(tokens, i + 1, "(", ")")
        if close is None:
            return None
        region = (tokens[i + 2][2], tokens[close - 1][3])
        rest = tokens[close + 1:]
        if not rest or (rest[0][1] == "begin" and (len(rest) == 1 or rest[1][1] == ":")):
            return Statement([region], None, True, context)
        parsed = parse_assignment(tokens, close + 1, context)
        if not parsed:
            return None
        return Statement([region, parsed[1]], parsed[0], True, context)

    if first in ("unique", "priority", "unique0"):
        i += 1
        first = tokens[i][1] if i < len(tokens) else ""
    if first in ("case", "casez", "casex"):
        if i + 1 >= len(tokens) or tokens[i + 1][1] != "(":
            return None
        close = matching(tokens, i + 1, "(", ")")
        if close is None or close != len(tokens) - 1:
            return None
        return Statement([(tokens[i + 2][2], tokens[close - 1][3])], None, True, context)

    if first == "for":
        if i + 1 >= len(tokens) or tokens[i + 1][1] != "(":
            return None
        close = matching(tokens, i + 1, "(", ")")
        if close is None or close + 1 >= len(tokens) or tokens[close + 1][1] == "begin":
            return None
        return parse_statement(tokens[close + 1:], context)

    if first == "return":
        if tokens[-1][1] != ";" or len(tokens) - i < 3:
            return None
        return Statement([(tokens[i + 1][2], tokens[-2][3])], None, False, context)

    # Case item: a label, a colon at depth zero, then a statement
    depth = 0
    for j in range(i, len(tokens)):
        text = tokens[j][1]
        if text in "([{":
            depth += 1
        elif text in ")]}":
            depth -= 1
        elif depth == 0 and (text in ASSIGN_OPS or text == "?"):
            break
        elif depth == 0 and text == ":":
            rest = tokens[j + 1:]
            if not rest or rest[0][1] == "begin":
                return None
            return parse_statement(rest, context)

    parsed = parse_assignment(tokens, i, context)
    return Statement([parsed[1]], parsed[0], False, context) if parsed else None


# Operators

def is_operand_end(token):
    return token[0] in ("ident", "number") or token[1] in (")", "]", "}")


def in_regions(token, regions):
    return any(start <= token[2] and token[3] <= end for start, end in regions)


def outside_selects(tokens):
    """Mark the tokens that lie outside selects and cast widths, which are left alone."""
    depth = 0
    marks = []
    for token in tokens:
        if token[1] == "[":
            depth += 1
        marks.append(depth == 0)
        if token[1] == "]":
            depth -= 1
    # The width of a cast, as in (Width + 1)'(value)
    for k, token in enumerate(tokens):
        if token[1] == "(":
            close = matching(tokens, k, "(", ")")
            if close is not None and close + 1 < len(tokens) and tokens[close + 1][1] == "'":
                for j in range(k, close + 1):
                    marks[j] = False
    return marks


def replace(code, start, end, text):
    return code[:start] + text + code[end:]


def operand_end(tokens, k, stops):
    """End offset of the operand that starts at token k, stopping at a lower-precedence operator."""
    depth = 0
    end = None
    while k < len(tokens):
        text = tokens[k][1]
        if text in "([{":
            depth += 1
        elif text in ")]}":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and (text in stops or text in ("&&", "||", "?", ":", ",", ";")):
            break
        end = tokens[k][3]
        k += 1
    return end


def one_at(tokens, k):
    """True when tokens from k spell the constant one: 1, 1'b1, 8'd1 or a cast of 1."""
    if k >= len(tokens):
        return False
    if tokens[k][0] == "number" and "'" not in tokens[k][1][:1] and number_value(tokens[k][1]) == 1:
        return k + 1 >= len(tokens) or tokens[k + 1][1] != "'"
    if (k + 4 < len(tokens) and tokens[k][0] in ("ident", "number") and tokens[k + 1][1] == "'"
            and tokens[k + 2][1] == "(" and tokens[k + 3][0] == "number" and number_value(tokens[k + 3][1]) == 1
            and tokens[k + 4][1] == ")"):
        return True
    return False


def single_operand(text):
    return re.fullmatch(r"[A-Za-z_]\w*(\s*(\[[^\[\]]*\]|\.\w+))*", text.strip()) is not None


def apply_operator(name, code, tokens, statement, info):
    """Return the mutated code for one operator, or None when it does not apply."""
    regions = statement.regions
    marks = outside_selects(tokens)
    inside = [(k, t) for k, t in enumerate(tokens) if marks[k] and in_regions(t, regions)]

    if name == "eq_ne":
        for k, t in inside:
            if t[1] in ("==", "!="):
                return replace(code, t[2], t[3], "!=" if t[1] == "==" else "==")
    elif name == "lt_le":
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        for k, t in inside:
            if t[1] in swap:
                return replace(code, t[2], t[3], swap[t[1]])
    elif name == "and_or":
        for k, t in inside:
            if t[1] in ("&&", "||"):
                return replace(code, t[2], t[3], "||" if t[1] == "&&" else "&&")
    elif name == "invert":
        targets = []
        if statement.condition:
            targets.append(regions[0])
        if info["one_bit"]:
            targets.append(regions[-1])
        for start, end in targets:
            if code[start:end].strip() in ("'0", "'1") or re.fullmatch(r"\s*1'b[01]\s*", code[start:end]):
                continue
            text = code[start:end]
            if text.startswith("!") and single_operand(text[1:]):
                return replace(code, start, end, text[1:])
            if text.startswith("!(") and text.endswith(")") and matching(tokenize(text), 1, "(", ")") == \
                    len(tokenize(text)) - 1:
                return replace(code, start, end, text[2:-1])
            if single_operand(text):
                return replace(code, start, end, "!" + text)
            return replace(code, start, end, f"!({text})")
    elif name == "inc_dec":
        for k, t in inside:
            if t[1] in ("+", "-") and k > 0 and is_operand_end(tokens[k - 1]) and one_at(tokens, k + 1):
                return replace(code, t[2], t[3], "-" if t[1] == "+" else "+")
    elif name == "const_bit":
        for k, t in inside:
            if t[0] == "number" and re.fullmatch(r"1'[bB][01]", t[1]):
                return replace(code, t[2], t[3], "1'b0" if t[1][-1] == "1" else "1'b1")
    elif name == "drop_term":
        for k, t in inside:
            if t[1] in ("&", "|") and k > 0 and is_operand_end(tokens[k - 1]):
                stops = {"&", "^", "|", "~^", "^~"} if t[1] == "&" else {"|"}
                end = operand_end(tokens, k + 1, stops)
                if end is None:
                    continue
                start = tokens[k - 1][3]
                return replace(code, start, end, "")
    elif name == "swap_dq":
        names = info["names"]
        for k, t in inside:
            if t[0] != "ident" or (k > 0 and tokens[k - 1][1] == "."):
                continue
            if t[1].endswith("_d") and t[1][:-2] + "_q" in names:
                return replace(code, t[2], t[3], t[1][:-2] + "_q")
            if statement.context == "proc" and info["sequential"] and t[1].endswith("_q") \
                    and t[1][:-2] + "_d" in names:
                return replace(code, t[2], t[3], t[1][:-2] + "_d")
    elif name == "add_sub":
        for k, t in inside:
            if t[1] in ("+", "-") and k > 0 and is_operand_end(tokens[k - 1]):
                return replace(code, t[2], t[3], "-" if t[1] == "+" else "+")
    elif name == "shift":
        for k, t in inside:
            if t[1] in ("<<", ">>"):
                return replace(code, t[2], t[3], ">>" if t[1] == "<<" else "<<")
    elif name == "zero_ones":
        for k, t in inside:
            if t[1] in ("'0", "'1"):
                return replace(code, t[2], t[3], "'1" if t[1] == "'0" else "'0")
    return None


# Source scan

def lhs_info(lhs, decls):
    """Kind of the assigned element: 'bit', 'enum', 'struct', 'vector' or None, and its base name."""
    if lhs is None or lhs[0][1] == "{":
        return None, None
    base = lhs[0][1]
    selects = 0
    part = False
    field = False
    k = 1
    while k < len(lhs):
        if lhs[k][1] == "[":
            close = matching(lhs, k, "[", "]")
            inner = [t[1] for t in lhs[k + 1:close]]
            if any(x in (":", "+:", "-:") for x in inner):
                part = True
            selects += 1
            k = close + 1
        else:
            field = True
            k += 2
    if field:
        return "struct", base
    if base not in decls:
        return None, base
    kind, packed, unpacked = decls[base]
    if kind == "logic":
        if not part and selects >= packed + unpacked:
            return "bit", base
        return "vector", base
    if selects >= packed + unpacked and not part:
        return kind, base
    return "vector", base


def scan_file(path, types):
    """Candidate lines of one file: (line number, raw text, statement, class, info)."""
    with open(path) as handle:
        raw = handle.read()
    blanked = blank_comments(raw)
    raw_lines = raw.split("\n")
    code_lines = blanked.split("\n")
    decls = types.declarations(blanked)
    names = set(re.findall(r"\b[A-Za-z_]\w*\b", blanked))

    candidates = []
    stack = [("module", None, False)]
    pending = None
    pending_sequential = False
    sequential_stack = [False]
    in_function = None
    function_bit = False
    ifdef_depth = 0
    fresh = True
    paren_depth = 0

    for number, (code, text) in enumerate(zip(code_lines, raw_lines), 1):
        stripped = code.strip()
        if not stripped:
            continue
        if stripped.startswith("`"):
            word = stripped.split()[0]
            if word in ("`ifdef", "`ifndef"):
                ifdef_depth += 1
            elif word == "`endif":
                ifdef_depth -= 1
            continue

        tokens = tokenize(code)
        context = stack[-1][0]
        in_reset = stack[-1][2]
        sequential = sequential_stack[-1]
        if pending is not None:
            context, sequential = pending, pending_sequential
        if in_function is not None:
            context = in_function

        if fresh and paren_depth == 0 and ifdef_depth == 0 and context in ("module", "proc", "func") \
                and "\t" not in text:
            statement = parse_statement(tokens, context)
            if statement is not None and acceptable(tokens, statement):
                kind, base = lhs_info(statement.lhs, decls)
                if statement.lhs is None and not statement.condition:
                    kind = "bit" if function_bit else None
                if base is None or not base.startswith("unused"):
                    one_bit = kind == "bit"
                    control = statement.condition or kind in ("bit", "enum") or (
                        kind is None and base is not None and CONTROL_NAME.search(base) is not None)
                    info = {"names": names, "sequential": sequential, "one_bit": one_bit,
                            "labels": [entry[1] for entry in stack if entry[1]]}
                    # A payload register's reset value is never read before it is written, so its fault
                    # would be equivalent by design
                    if not (in_reset and not control):
                            candidates.append((number, text, code, tokens, statement,
                                           "control" if control else "data", info))

        # Block structure
        reset_branch = False
        for k, token in enumerate(tokens):
            word = token[1]
            if word in ("always_ff", "always_latch", "always"):
                pending, pending_sequential = "proc", True
            elif word == "always_comb":
                pending, pending_sequential = "proc", False
            elif word in ("initial", "final"):
                pending, pending_sequential = "skip", False
            elif word == "function":
                header = [t[1] for t in tokens[k + 1:k + 4]]
                elaboration = any(w in ("int", "integer", "string", "real") for w in header)
                in_function = "skip" if elaboration else "func"
                rest = [t[1] for t in tokens[k + 1:]]
                if rest and rest[0] == "automatic":
                    rest = rest[1:]
                function_bit = len(rest) > 1 and rest[0] in ("logic", "bit") and rest[1] != "["
            elif word == "endfunction":
                in_function = None
            elif word == "begin":
                label = None
                if k + 2 < len(tokens) and tokens[k + 1][1] == ":":
                    label = tokens[k + 2][1]
                kind = pending if pending is not None else stack[-1][0]
                seq = pending_sequential if pending is not None else sequential_stack[-1]
                stack.append((kind, label, reset_branch or stack[-1][2]))
                reset_branch = False
                sequential_stack.append(seq)
                pending = None
            elif word == "if" and k + 1 < len(tokens) and tokens[k + 1][1] == "(":
                close = matching(tokens, k + 1, "(", ")")
                condition = tokens[k + 2:close] if close is not None else []
                reset_branch = any(t[1].startswith("rst_n") for t in condition)
            elif word == "end" and len(stack) > 1:
                stack.pop()
                sequential_stack.pop()
            elif word == ";" and pending is not None and paren_depth == 0:
                pending = None
            if word in ("(", "[", "{"):
                paren_depth += 1
            elif word in (")", "]", "}"):
                paren_depth -= 1

        last = tokens[-1][1] if tokens else ""
        fresh = paren_depth == 0 and (
            last in (";", "begin", "end", "else", "endcase", "endfunction", "endmodule", "endpackage", ":", ")")
            or (len(tokens) >= 3 and tokens[-3][1] == "begin" and tokens[-2][1] == ":"))
    return candidates


def acceptable(tokens, statement):
    for token in tokens:
        word = token[1]
        if word.startswith("`"):
            return False
        if word.startswith("$") and word not in KEEP_SYSTEM:
            return False
        if word.startswith("rst_n"):
            return False
    return True


def mutate(candidate):
    number, text, code, tokens, statement, klass, info = candidate
    for name in OPERATORS:
        mutated = apply_operator(name, code, tokens, statement, info)
        if mutated is not None and mutated != code:
            # The code keeps every offset of the raw line, so the comment-free prefix carries over
            length = len(code.rstrip())
            new_line = mutated.rstrip() + text[length:]
            return name, text.strip(), new_line.strip()
    return None


# Units, tests and the table

def unit_files(root):
    files = {}
    for path in sorted(glob.glob(os.path.join(root, "rtl", "**", "*.sv"), recursive=True)):
        rel = os.path.relpath(path, root)
        parts = rel.split(os.sep)
        if len(parts) < 3 or parts[1] not in UNITS:
            continue
        if rel.startswith(os.path.join("rtl", "common", "macros")) or os.path.basename(rel) == "hsw_pkg.sv":
            continue
        files.setdefault(parts[1], []).append(rel)
    return files


def expand_files(root, files, seen=None):
    seen = set() if seen is None else seen
    out = []
    for f in files:
        if f.endswith(".f"):
            if f in seen:
                continue
            seen.add(f)
            with open(os.path.join(root, f)) as handle:
                words = handle.read().split()
            out += expand_files(root, [w for w in words if not w.startswith(("+", "-"))], seen)
        else:
            out.append(f)
    return out


def load_tests(root):
    lists = [os.path.join(root, "dv", "tests.txt")] + sorted(glob.glob(os.path.join(root, "dv", "unit", "*",
                                                                                   "tests.txt")))
    tests = []
    for path in lists:
        if os.path.exists(path):
            for test in run_tests.parse_list(path):
                folder = os.path.dirname(path)
                own = os.path.basename(os.path.dirname(folder)) == "unit"
                test["unit_dir"] = os.path.basename(folder) if own else None
                test["all_files"] = expand_files(root, test["files"])
                tests.append(test)
    return tests


def module_of(path):
    return os.path.splitext(os.path.basename(path))[0]


def pick_test(unit, rel, labels, tests):
    """The unit's own bench that builds the file, preferring one whose DUT is the file's module."""
    own = [t for t in tests if t["unit_dir"] == unit and rel in t["all_files"]]
    if "g_macros" in labels:
        macro = [t for t in own if t["name"].endswith("_macros")]
        if macro:
            return macro[0]["name"]
    for test in own:
        if test["dut"] == module_of(rel):
            return test["name"]
    if own:
        return own[0]["name"]
    top = [t for t in tests if t["unit_dir"] is None and rel in t["all_files"]]
    return top[0]["name"] if top else None


def random_source(seed, stream, directory):
    """A byte stream for shuf, expanded from the readable seed name by SHA-256 in counter mode."""
    path = os.path.join(directory, re.sub(r"[^\w.-]", "_", f"{seed}-{stream}") + ".bin")
    with open(path, "wb") as handle:
        for counter in range(4096):
            handle.write(hashlib.sha256(f"{seed}/{stream}/{counter}".encode()).digest())
    return path


def shuffled(keys, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(keys) + "\n", text=True,
                            stdout=subprocess.PIPE, check=True)
    return [line for line in result.stdout.split("\n") if line]


def allocate(total, weights, minimum):
    """Largest-remainder shares of total in proportion to weights, each at least minimum."""
    names = sorted(weights)
    whole = sum(weights.values())
    quota = {u: total * weights[u] / whole for u in names}
    share = {u: max(minimum, int(quota[u])) for u in names}
    while sum(share.values()) < total:
        best = max(names, key=lambda u: (quota[u] - share[u], u))
        share[best] += 1
    while sum(share.values()) > total:
        best = min((u for u in names if share[u] > minimum), key=lambda u: (quota[u] - share[u], u))
        share[best] -= 1
    return share


def split_classes(share, units, start_with_control=True):
    """Half of each unit's share to each class, the odd ones alternating so the totals are equal."""
    control = {}
    extra_control = start_with_control
    for unit in units:
        control[unit] = share[unit] // 2
        if share[unit] % 2:
            if extra_control:
                control[unit] += 1
            extra_control = not extra_control
    return control


def read_table(path):
    rows = []
    comments = []
    with open(path) as handle:
        lines = handle.read().split("\n")
    header = None
    for line in lines:
        if not line:
            continue
        if line.startswith("#"):
            comments.append(line)
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
            continue
        rows.append(dict(zip(header, fields + [""] * (len(header) - len(fields)))))
    return comments, rows


def write_table(path, comments, rows):
    with open(path, "w") as handle:
        for line in comments:
            handle.write(line + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row.get(c, "")) for c in COLUMNS) + "\n")


def draw(root, count, seed, taken, minimum, units_wanted, report):
    files = unit_files(root)
    missing = [u for u in units_wanted if u not in files]
    if missing:
        raise SystemExit(f"no RTL for units: {' '.join(missing)}")
    texts = []
    for path in sorted(glob.glob(os.path.join(root, "rtl", "**", "*.sv"), recursive=True)):
        with open(path) as handle:
            texts.append(blank_comments(handle.read()))
    types = Types(texts)
    tests = load_tests(root)

    pools = {}
    for unit in units_wanted:
        pools[unit] = {"control": [], "data": []}
        for rel in files[unit]:
            for candidate in scan_file(os.path.join(root, rel), types):
                pools[unit][candidate[5]].append((rel, candidate))
    weights = {u: len(pools[u]["control"]) + len(pools[u]["data"]) for u in units_wanted}
    share = allocate(count, weights, minimum)
    control_share = split_classes(share, sorted(units_wanted))

    rows = []
    with tempfile.TemporaryDirectory() as scratch:
        for unit in sorted(units_wanted):
            for klass in ("control", "data"):
                want = control_share[unit] if klass == "control" else share[unit] - control_share[unit]
                pool = {f"{rel}:{c[0]}": (rel, c) for rel, c in pools[unit][klass]}
                keys = sorted(pool, key=lambda key: (key.split(":")[0], int(key.split(":")[1])))
                order = shuffled(keys, random_source(seed, f"{unit}/{klass}", scratch)) if keys else []
                picked = 0
                skipped = 0
                for key in order:
                    if picked == want:
                        break
                    rel, candidate = pool[key]
                    if (rel, candidate[0]) in taken:
                        continue
                    fault = mutate(candidate)
                    if fault is None:
                        skipped += 1
                        continue
                    operator, old, new = fault
                    test = pick_test(unit, rel, candidate[6]["labels"], tests)
                    if test is None:
                        raise SystemExit(f"{rel}:{candidate[0]}: no test builds this file")
                    rows.append({"unit": unit, "file": rel, "line": candidate[0], "class": klass,
                                 "operator": operator, "old": old, "new": new, "test": test, "status": "",
                                 "waiver": ""})
                    taken.add((rel, candidate[0]))
                    picked += 1
                if picked < want:
                    raise SystemExit(f"{unit} {klass}: only {picked} of {want} lines take an operator")
                report.append(f"{unit:8} {klass:8} lines {len(keys):4}  drawn {picked:2}  skipped {skipped}")
    report.insert(0, f"lines of logic per unit: " + ", ".join(f"{u} {weights[u]}" for u in sorted(weights)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--root", default=ROOT, help="repository whose rtl/ and tests are read")
    parser.add_argument("--add", type=int, metavar="N", help="append N rows to an existing table")
    parser.add_argument("--seed", help="readable seed name (default hacksaw-mutants-K for the K-th draw)")
    parser.add_argument("--units", nargs="*", help="units to draw from when adding rows (default all)")
    parser.add_argument("--first-id", type=int, metavar="K",
                        help="number added rows from mK, for an id range set aside for one unit's rows")
    options = parser.parse_args()
    root = os.path.abspath(options.root)

    report = []
    if options.add is None:
        if os.path.exists(options.table):
            print(f"{options.table} exists: the table is drawn once, and later draws only add rows (--add N)")
            return 1
        seed = options.seed or FIRST_SEED
        rows = draw(root, TOTAL, seed, set(), 1, UNITS, report)
        comments = HEADER.format(operators=", ".join(OPERATORS)).rstrip("\n").split("\n")
        start = 1
    else:
        if not os.path.exists(options.table):
            print(f"{options.table} is missing: draw the first table before adding rows")
            return 1
        comments, old_rows = read_table(options.table)
        draws = sum(1 for line in comments if line.startswith("# Draw "))
        seed = options.seed or f"hacksaw-mutants-{draws + 1}"
        if any(f"seed {seed}," in line for line in comments):
            print(f"seed {seed} was drawn before: give a new --seed")
            return 1
        taken = {(row["file"], int(row["line"])) for row in old_rows}
        units = options.units or UNITS
        rows = draw(root, options.add, seed, taken, 0, units, report)
        start = 1 + max((int(row["id"][1:]) for row in old_rows), default=0)
        if options.first_id is not None:
            used = {int(row["id"][1:]) for row in old_rows}
            wanted = set(range(options.first_id, options.first_id + len(rows)))
            if used & wanted:
                print(f"ids m{min(used & wanted):02d} and on are taken: give another --first-id")
                return 1
            start = options.first_id
        rows = old_rows + rows
        comments = comments[:]
    new_rows = [r for r in rows if not r.get("id")]
    for offset, row in enumerate(new_rows):
        row["id"] = f"m{start + offset:02d}"
    control = sum(1 for r in new_rows if r["class"] == "control")
    comments.append(f"# Draw {sum(1 for c in comments if c.startswith('# Draw ')) + 1}: seed {seed}, "
                    f"{len(new_rows)} rows ({control} control, {len(new_rows) - control} data), "
                    f"generated by dv/mutants/draw.py")
    write_table(options.table, comments, rows)
    for line in report:
        print(line)
    print(f"{len(new_rows)} rows drawn with seed {seed} into {os.path.relpath(options.table)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
