#!/usr/bin/env python3
"""Mutant line draw"""

import argparse
import csv
import hashlib
import io
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = Path(__file__).resolve().parent
TABLE = HERE / "table.rst"
OPERATORS = HERE / "operators.txt"
RANDOM_DIR = ROOT / "build" / "mutants" / "random"

TABLE_TITLE = "Mutants"
WAIVER_TITLE = "Waived survivors"
COLUMNS = ["ID", "Unit", "File", "Line", "Class", "Operator", "Old text", "New text",
           "Test", "Seeds"]
WAIVER_COLUMNS = ["ID", "Reason"]
EQUIV_TITLE = "Proved equivalent"
EQUIV_COLUMNS = ["ID", "Proof", "Reason"]

# File to unit test, first match wins
UNIT_MAP = [
    ("mvr_regs.sv", "regs"),
    ("mvr_ras.sv", "ras"),
    ("mvr_axi_shared.sv", "axi_shared"),
    ("mvr_fe_*.sv", "frontend"),
    ("mvr_frontend.sv", "frontend"),
    ("mvr_warp.sv", "warp"),
    ("mvr_wp_*.sv", "warp"),
    ("mvr_tr_*.sv", "traverse"),
    ("mvr_traverse.sv", "traverse"),
    ("mvr_vf_*.sv", "vfetch"),
    ("mvr_vfetch.sv", "vfetch"),
    ("mvr_sb_*.sv", "slicebuf"),
    ("mvr_slicebuf.sv", "slicebuf"),
    ("mvr_interp.sv", "interp"),
    ("mvr_ip_lerp.sv", "interp"),
    ("mvr_gradient.sv", "gradient"),
    ("mvr_gr_*.sv", "gradient"),
    ("mvr_cl_*.sv", "classify"),
    ("mvr_classify.sv", "classify"),
    ("mvr_il_*.sv", "illum"),
    ("mvr_illum.sv", "illum"),
    ("mvr_co_*.sv", "composite"),
    ("mvr_composite.sv", "composite"),
    ("mvr_fifo.sv", "fifo"),
    ("mvr_skid.sv", "skid"),
    ("mvr_rr_arb.sv", "rr_arb"),
    ("mvr_mul.sv", "mul"),
    ("mvr_div.sv", "div"),
    ("mvr_div_pipe.sv", "div_pipe"),
    ("mvr_sqrt.sv", "sqrt"),
    ("mvr_crc32.sv", "crc32"),
    ("mvr_secded_*.sv", "secded"),
    ("mvr_ram_*.sv", "ram"),
]

# The gradient files were still changing at the first draw; a later draw adds them
FIRST_DRAW_UNITS = sorted({unit for _, unit in UNIT_MAP} - {"gradient"})

# Words of a target name that make its line control logic
CONTROL_WORDS = {
    "state", "valid", "ready", "busy", "done", "start", "en", "enable", "cnt", "count",
    "ptr", "head", "tail", "full", "empty", "grant", "last", "stall", "abort", "fatal",
    "irq", "pending", "flag", "sel", "select", "we", "re", "push", "pop", "ack", "err",
    "error", "timeout", "wdog", "beat", "run", "running", "active", "hold", "issue",
    "fire", "go", "hit", "miss", "kill", "flush", "clear", "drain", "lock", "credit",
    "outstanding", "level", "timer", "idle", "req", "advance", "stop", "skip", "step",
    "wait", "load", "store", "shift", "accept", "request", "turn", "phase", "mode",
    "take", "wr", "rd", "room", "space", "writes", "reads", "beats", "retire", "alloc",
    "write", "read",
}

# Words that keep a target in the datapath even beside a control word
DATA_WORDS = {
    "data", "wdata", "rdata", "addr", "address", "sum", "value", "crc", "product",
    "quotient", "remainder", "syndrome", "pixel", "color", "colour", "alpha", "weight",
    "payload", "entry", "word", "words",
}

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "input", "output", "inout", "parameter", "localparam", "typedef", "genvar", "import",
    "export", "function", "endfunction", "task", "endtask", "module", "endmodule",
    "package", "endpackage", "interface", "struct", "enum", "automatic", "const", "var",
    "signed", "unsigned", "type", "generate", "endgenerate", "initial", "final",
}

STATEMENT_WORDS = {
    "if", "else", "case", "casez", "unique", "unique0", "priority", "begin", "end",
    "endcase", "return", "assign", "default", "always", "always_ff", "always_comb",
    "always_latch", "for", "foreach", "while", "do", "repeat", "forever", "break",
    "continue", "inside",
}

TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>(?:\d[\d_]*\s*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|\d[\d_]*(?:\.\d+)?)
  | (?P<fill>'[01xXzZ](?![\w']))
  | (?P<ident>[A-Za-z_][A-Za-z0-9_$]*|\$[A-Za-z_][A-Za-z0-9_$]*|`[A-Za-z_]\w*)
  | (?P<op><<<=|>>>=|===|!==|==\?|!=\?|<<<|>>>|<<=|>>=|\|->|\|=>|<->|->|==|!=|<=|>=|&&|\|\||
          <<|>>|\*\*|~&|~\||~\^|\^~|\+:|-:|\+\+|--|\+=|-=|&=|\|=|\^=|::|\#\#|[-+*/%<>=!~&|^?:;,.(){}\[\]@#'])
""", re.VERBOSE)

OPERAND_END = {"ident", "number", "fill", "string"}
CLOSERS = {")", "]", "}"}


class Token:
    __slots__ = ("kind", "text", "start", "end")

    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN_RE.match(code, position)
        if not match:
            tokens.append(Token("other", code[position], position, position + 1))
            position += 1
            continue
        kind = match.lastgroup
        if kind != "space":
            tokens.append(Token(kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def read_operators(path=OPERATORS):
    names = []
    for raw in path.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if text:
            names.append(text.split()[0])
    return names


def unit_of(path_name):
    for pattern, unit in UNIT_MAP:
        if Path(path_name).match(pattern):
            return unit
    return None


# ---------------------------------------------------------------------------
# Line scan
# ---------------------------------------------------------------------------

def strip_comments(line, in_block):
    """Return the code part of a line and whether a block comment stays open."""
    code = []
    index = 0
    while index < len(line):
        if in_block:
            close = line.find("*/", index)
            if close < 0:
                return "".join(code), True
            index = close + 2
            in_block = False
            continue
        if line.startswith("//", index):
            break
        if line.startswith("/*", index):
            in_block = True
            index += 2
            continue
        if line[index] == '"':
            close = index + 1
            while close < len(line) and line[close] != '"':
                close += 2 if line[close] == "\\" else 1
            code.append(line[index:close + 1])
            index = close + 1
            continue
        code.append(line[index])
        index += 1
    return "".join(code), in_block


def depth_change(tokens):
    depth = 0
    for token in tokens:
        if token.text in ("(", "[", "{"):
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
    return depth


def ends_statement(tokens, start_depth):
    depth = start_depth
    for token in tokens:
        if token.text in ("(", "[", "{"):
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
        elif token.text == ";" and depth == 0:
            return True
    return False


def starts_declaration(tokens):
    """A declaration, a module header or an instance (not logic)."""
    if not tokens:
        return False
    first = tokens[0]
    if first.kind == "ident" and first.text in DECLARATION_WORDS:
        return True
    if first.text.startswith("`"):
        return True
    if first.kind != "ident" or first.text in STATEMENT_WORDS:
        return False
    # Type name (with package) followed by a name, a dimension list or parameters
    index = 1
    while index + 1 < len(tokens) and tokens[index].text == "::":
        index += 2
    if index >= len(tokens):
        return False
    following = tokens[index]
    if following.text == "#":
        return True
    if following.kind == "ident" and following.text not in STATEMENT_WORDS:
        return True
    if following.text == "[" and index > 1 and tokens[index - 1].kind == "ident":
        # pkg::type_t [3:0] name
        return True
    return False


def is_reset_test(tokens):
    texts = [t.text for t in tokens]
    return "rst_ni" in texts and "!" in texts and "if" in texts


def target_words(tokens):
    """Words of the assigned names on a line (after a leading if or case label)."""
    words = set()
    for index, token in enumerate(tokens):
        if token.text in ("<=", "=") and index > 0:
            if token.text == "<=" and not is_assignment(tokens, index):
                continue
            back = index - 1
            while back >= 0 and (tokens[back].kind == "ident"
                                 or tokens[back].text in (".", "::", "[", "]", "{", "}", ",")
                                 or tokens[back].kind in ("number", "fill")):
                if tokens[back].kind == "ident":
                    words.update(w.lower() for w in tokens[back].text.split("_") if w)
                back -= 1
    return words


def is_assignment(tokens, index):
    """Whether the <= at index assigns (else it compares)."""
    back = index - 1
    seen_name = False
    while back >= 0:
        token = tokens[back]
        if token.text in ("]", "}"):
            opener = "[" if token.text == "]" else "{"
            depth = 0
            while back >= 0:
                if tokens[back].text == token.text:
                    depth += 1
                elif tokens[back].text == opener:
                    depth -= 1
                    if depth == 0:
                        break
                back -= 1
            back -= 1
            continue
        if token.kind == "ident" and token.text not in STATEMENT_WORDS:
            seen_name = True
            back -= 1
            continue
        if token.text in (".", "::"):
            back -= 1
            continue
        return seen_name and token.text in (")", "else", ":", "begin", ";", "default")
    return seen_name


def scan_file(path):
    """Yield (line number, stripped line, tokens, class) for each logic line."""
    lines = path.read_text().splitlines()
    in_block = False
    skip_stack = []
    statement = None
    statement_class = None
    depth = 0
    results = []
    for number, line in enumerate(lines, start=1):
        code, in_block = strip_comments(line, in_block)
        stripped_code = code.strip()

        # Follow conditional compilation; checks sit under `ifndef SYNTHESIS
        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped_code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                skip_stack.append(word == "ifndef" and name == "SYNTHESIS")
            elif word in ("else", "elsif") and skip_stack:
                skip_stack[-1] = False
            elif word == "endif" and skip_stack:
                skip_stack.pop()
            continue
        if any(skip_stack) or not stripped_code:
            continue

        tokens = tokenize(stripped_code)
        if statement is None:
            depth = 0
            if starts_declaration(tokens):
                statement = "declaration"
            elif tokens and tokens[0].text in ("for", "foreach", "always", "always_ff",
                                               "always_comb", "always_latch"):
                statement = "header"
            else:
                statement = "logic"
                statement_class = None
        kind = statement

        if kind == "logic":
            line_class = classify_line(tokens, statement_class is None)
            if statement_class == "control":
                line_class = "control"
            statement_class = line_class
            excluded = (is_reset_test(tokens) or "unused" in target_words(tokens)
                        or is_generate_condition(tokens)
                        or not line.strip().startswith(stripped_code))
            if not excluded and tokens:
                results.append((number, line.strip(), stripped_code, line_class))

        # Close the statement at its semicolon, or a header at its last parenthesis
        if ends_statement(tokens, depth):
            statement = None
        elif kind == "header" and depth + depth_change(tokens) <= 0:
            statement = None
        elif kind == "logic" and depth + depth_change(tokens) <= 0 and not any(
                t.text in ("=", "<=", "assign", "return") for t in tokens):
            statement = None
        else:
            depth += depth_change(tokens)
    return results


def classify_line(tokens, first):
    texts = [t.text for t in tokens]
    if any(word in texts for word in ("if", "case", "casez", "unique", "priority")):
        return "control"
    # A case item label starts its statement
    if first and ":" in texts and texts.index(":") <= 2 and "?" not in texts:
        return "control"
    words = target_words(tokens)
    # A field of an assignment pattern is named by its label
    if len(texts) > 2 and tokens[0].kind == "ident" and texts[1] == ":":
        words = {w.lower() for w in texts[0].split("_") if w}
    if words & CONTROL_WORDS and not words & DATA_WORDS:
        return "control"
    return "datapath"


def is_generate_condition(tokens):
    """An if whose condition names no signal is resolved at elaboration."""
    texts = [t.text for t in tokens]
    if "if" not in texts:
        return False
    # Generate blocks carry a label
    for index, text in enumerate(texts[:-1]):
        if text == "begin" and texts[index + 1] == ":":
            return True
    start = texts.index("if") + 1
    if start >= len(tokens) or texts[start] != "(":
        return False
    close = matching_close(tokens, start)
    inner = tokens[start + 1:close] if close is not None else tokens[start + 1:]
    return not any(t.kind == "ident" and re.fullmatch(r"[a-z][a-z0-9_]*", t.text)
                   for t in inner)


# ---------------------------------------------------------------------------
# Operators
# ---------------------------------------------------------------------------

def in_range_select(tokens, index):
    """Whether a token sits inside a [a:b], [a+:b] or [a-:b] select."""
    depth = 0
    back = index - 1
    while back >= 0:
        text = tokens[back].text
        if text in CLOSERS:
            depth += 1
        elif text in ("(", "[", "{"):
            if depth == 0:
                if text != "[":
                    return in_range_select(tokens, back)
                close = matching_close(tokens, back)
                if close is None:
                    return True
                if any(t in (":", "+:", "-:") for t in top_level(tokens, back + 1, close)):
                    return True
                return in_range_select(tokens, back)
            depth -= 1
        back -= 1
    return False


def matching_close(tokens, open_index):
    pairs = {"(": ")", "[": "]", "{": "}"}
    opener = tokens[open_index].text
    closer = pairs[opener]
    depth = 0
    for index in range(open_index, len(tokens)):
        if tokens[index].text == opener:
            depth += 1
        elif tokens[index].text == closer:
            depth -= 1
            if depth == 0:
                return index
    return None


def top_level(tokens, start, stop):
    depth = 0
    texts = []
    for token in tokens[start:stop]:
        if token.text in ("(", "[", "{"):
            depth += 1
        elif token.text in CLOSERS:
            depth -= 1
        elif depth == 0:
            texts.append(token.text)
    return texts


def binary(tokens, index):
    if index == 0:
        return False
    before = tokens[index - 1]
    return before.kind in OPERAND_END or before.text in CLOSERS or before.text == "'"


def candidates(code, tokens):
    """All (operator, start, end, replacement) faults for one line of code."""
    found = []

    def add(name, token, replacement):
        found.append((name, token.start, token.end, replacement))

    for index, token in enumerate(tokens):
        text = token.text
        if token.kind == "op" and in_range_select(tokens, index):
            continue
        if text == "==":
            add("eq-to-ne", token, "!=")
        elif text == "!=":
            add("ne-to-eq", token, "==")
        elif text == "&&":
            add("and-to-or", token, "||")
        elif text == "||":
            add("or-to-and", token, "&&")
        elif text == "<":
            add("lt-to-le", token, "<=")
        elif text == "<=" and not is_assignment(tokens, index):
            add("le-to-lt", token, "<")
        elif text == ">":
            add("gt-to-ge", token, ">=")
        elif text == ">=":
            add("ge-to-gt", token, ">")
        elif text == "+" and binary(tokens, index):
            add("add-to-sub", token, "-")
        elif text == "-" and binary(tokens, index):
            add("sub-to-add", token, "+")
        elif text == "&" and binary(tokens, index):
            add("and-to-or-bitwise", token, "|")
        elif text == "|" and binary(tokens, index):
            add("or-to-and-bitwise", token, "&")
        elif text == "^" and binary(tokens, index):
            add("xor-to-or", token, "|")
        elif text in ("<<", "<<<"):
            add("shift-left-to-right", token, ">>" if text == "<<" else ">>>")
        elif text in (">>", ">>>"):
            add("shift-right-to-left", token, "<<" if text == ">>" else "<<<")
        elif text in ("1'b0", "'0"):
            add("const-zero-to-one", token, text.replace("0", "1"))
        elif text in ("1'b1", "'1"):
            add("const-one-to-zero", token, text[:-1] + "0")
        elif text == "~":
            add("not-removed", token, "")
        elif text == "!":
            add("lnot-removed", token, "")
        elif text == "[" and index > 0 and (tokens[index - 1].kind == "ident"
                                             or tokens[index - 1].text == "]"):
            close = matching_close(tokens, index)
            if close is None or close == index + 1:
                continue
            if any(t in (":", "+:", "-:") for t in top_level(tokens, index + 1, close)):
                continue
            inner = tokens[index + 1:close]
            if not any(t.kind == "ident" and re.fullmatch(r"[a-z][a-z0-9_]*", t.text)
                       for t in inner):
                continue
            expression = code[inner[0].start:inner[-1].end]
            if len(inner) > 1:
                expression = f"({expression})"
            found.append(("index-plus-one", inner[0].start, inner[-1].end,
                          f"{expression} + 1"))
        elif text == "if" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            close = matching_close(tokens, index + 1)
            if close is None:
                continue
            inner = tokens[index + 2:close]
            if not inner:
                continue
            condition = code[inner[0].start:inner[-1].end]
            found.append(("cond-inverted", inner[0].start, inner[-1].end,
                          f"!({condition})"))
    return found


def apply(line, fault):
    """Apply a fault to the stripped line, whose code part starts the line."""
    name, start, end, replacement = fault
    return (line[:start] + replacement + line[end:]).rstrip()


# ---------------------------------------------------------------------------
# Pool and draw
# ---------------------------------------------------------------------------

def pool(units, operator_names):
    entries = []
    for path in sorted((ROOT / "rtl").glob("mvr_*.sv")):
        unit = unit_of(path.name)
        if unit is None or unit not in units:
            continue
        for number, line, code, line_class in scan_file(path):
            faults = [f for f in candidates(code, tokenize(code)) if f[0] in operator_names]
            if faults:
                entries.append({
                    "file": f"rtl/{path.name}",
                    "line": number,
                    "text": line,
                    "code": code,
                    "class": line_class,
                    "unit": unit,
                    "faults": faults,
                })
    return entries


def random_source(seed, purpose):
    """Create the byte file shuf reads, from the seed and the purpose of the draw."""
    RANDOM_DIR.mkdir(parents=True, exist_ok=True)
    digest = hashlib.sha256(purpose.encode()).hexdigest()[:16]
    path = RANDOM_DIR / f"{seed}-{digest}.bin"
    if not path.is_file():
        blocks = []
        for counter in range(8192):
            blocks.append(hashlib.sha256(f"{seed}:{purpose}:{counter}".encode()).digest())
        path.write_bytes(b"".join(blocks))
    return path


def shuf(items, count, seed, purpose):
    source = random_source(seed, purpose)
    text = "".join(f"{item}\n" for item in items)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def unit_seeds(unit):
    path = ROOT / "dv" / "unit" / unit / "seeds"
    seeds = []
    if path.is_file():
        for raw in path.read_text().splitlines():
            text = raw.split("#", 1)[0].strip()
            if text:
                seeds.append(text)
    return seeds or ["1"]


def test_lists_file(unit, file_name):
    """Whether the unit test's file list reaches the file, through nested lists."""
    def expand(list_path, seen):
        if list_path in seen or not list_path.is_file():
            return []
        seen.add(list_path)
        words = list_path.read_text().split()
        found = []
        index = 0
        while index < len(words):
            if words[index] in ("-f", "-F") and index + 1 < len(words):
                found += expand(ROOT / words[index + 1], seen)
                index += 2
                continue
            found.append(words[index])
            index += 1
        return found
    return file_name in expand(ROOT / "dv" / "unit" / unit / "test.f", set())


# ---------------------------------------------------------------------------
# Table
# ---------------------------------------------------------------------------

def read_tables(path=TABLE):
    """Return {title: [row dicts]} for every csv-table in the document."""
    tables = {}
    if not path.is_file():
        return tables
    lines = path.read_text().splitlines()
    index = 0
    while index < len(lines):
        match = re.match(r"\.\. csv-table::\s*(.*)", lines[index])
        if not match:
            index += 1
            continue
        title = match.group(1).strip()
        index += 1
        header = None
        body = []
        while index < len(lines) and (lines[index].startswith("   ") or not lines[index].strip()):
            text = lines[index].strip()
            if text.startswith(":header:"):
                header = next(csv.reader([text[len(":header:"):].strip()],
                                         skipinitialspace=True))
            elif text.startswith(":"):
                pass
            elif text:
                body.append(text)
            index += 1
        rows = []
        for fields in csv.reader(body, skipinitialspace=True):
            rows.append(dict(zip(header, fields)))
        tables[title] = rows
    return tables


def csv_line(fields):
    buffer = io.StringIO()
    csv.writer(buffer, lineterminator="").writerow(fields)
    return buffer.getvalue()


def table_block(title, columns, rows):
    out = [f".. csv-table:: {title}",
           f"   :header: {csv_line(columns)}",
           "", ]
    for row in rows:
        out.append("   " + csv_line([row[c] for c in columns]))
    return out


def write_table(path, rows, waivers, seeds_used, proofs=()):
    draws = ", ".join(seeds_used)
    text = [
        "Mutant table",
        "============",
        "",
        "Every row below is a deliberate bug for testing the tests. It is applied by",
        "``dv/mutants/run.py`` to a copy of ``rtl/`` under ``build/mutants/`` and is never",
        "a switch, option or parameter of the product. The product files are never edited.",
        "",
        "A row names the line, its text before and after the fault, the operator that made",
        "the fault, and the unit test with the seeds that must catch it. Rows were drawn by",
        f"``dv/mutants/draw.py`` (draw seeds: {draws}). A row leaves the table only when its",
        "mutant does not build or its line is gone, and later draws only add rows.",
        "",
    ]
    text += table_block(TABLE_TITLE, COLUMNS, rows)
    if proofs:
        text += [
            "",
            "Equivalent mutants",
            "------------------",
            "",
            "A surviving mutant listed here is run against its proof, which compares the",
            "product and the mutated copy as a miter from reset, and counts as equivalent",
            "only when the proof passes.",
            "",
        ]
        text += table_block(EQUIV_TITLE, EQUIV_COLUMNS, proofs)
    text += [
        "",
        "Waivers",
        "-------",
        "",
        "A surviving mutant that no new test can catch and that is not proved equivalent may",
        "be waived here with its reason. At most two rows may be waived.",
        "",
    ]
    if waivers:
        text += table_block(WAIVER_TITLE, WAIVER_COLUMNS, waivers)
    else:
        text.append("No mutant is waived.")
    path.write_text("\n".join(text) + "\n")


def draw_seeds_of(path):
    if not path.is_file():
        return []
    match = re.search(r"draw seeds: ([^)]*)\)", path.read_text().replace("\n", " "))
    return [s.strip() for s in match.group(1).split(",")] if match else []


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines with shuf")
    parser.add_argument("--seed", default="1", help="seed of the random source")
    parser.add_argument("--control", type=int, default=15, help="control lines to draw")
    parser.add_argument("--datapath", type=int, default=15, help="datapath lines to draw")
    parser.add_argument("--units", default=",".join(FIRST_DRAW_UNITS),
                        help="comma list of unit tests whose files are drawn from")
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--list-pool", action="store_true",
                        help="print the eligible lines and stop")
    opts = parser.parse_args()

    table_path = Path(opts.table)
    existing = read_tables(table_path).get(TABLE_TITLE, []) if table_path.is_file() else []
    waivers = read_tables(table_path).get(WAIVER_TITLE, []) if table_path.is_file() else []
    proofs = read_tables(table_path).get(EQUIV_TITLE, []) if table_path.is_file() else []
    if existing and not opts.add:
        print(f"{table_path} already holds {len(existing)} rows; later draws only add rows"
              " (use --add with a new seed)")
        return 1
    seeds_used = draw_seeds_of(table_path) if existing else []
    if opts.seed in seeds_used:
        print(f"seed {opts.seed} was already used for this table")
        return 1

    units = [u.strip() for u in opts.units.split(",") if u.strip()]
    known_units = {unit for _, unit in UNIT_MAP}
    for unit in units:
        if unit not in known_units:
            print(f"unknown unit {unit}")
            return 1

    operator_names = read_operators()
    print(f"draw: {len(operator_names)} operators from {OPERATORS.relative_to(ROOT)}")
    entries = pool(set(units), set(operator_names))
    taken = {(row["File"], row["Old text"]) for row in existing}
    entries = [e for e in entries if (e["file"], e["text"]) not in taken]
    by_key = {f"{e['file']}:{e['line']}": e for e in entries}

    # Check that each file's unit test reaches it
    for file_name in sorted({e["file"] for e in entries}):
        unit = unit_of(file_name)
        if not test_lists_file(unit, file_name):
            print(f"draw: dv/unit/{unit}/test.f does not list {file_name}")
            return 1

    for line_class in ("control", "datapath"):
        count = sum(1 for e in entries if e["class"] == line_class)
        print(f"draw: {count} eligible {line_class} lines in {len(units)} units")
    if opts.list_pool:
        for key, entry in by_key.items():
            print(f"{entry['class']:8} {key}: {entry['text']}")
        return 0

    # Draw the lines of each class, then one fault per line
    drawn = []
    for line_class, count in (("control", opts.control), ("datapath", opts.datapath)):
        keys = [k for k, e in by_key.items() if e["class"] == line_class]
        if len(keys) < count:
            print(f"draw: only {len(keys)} {line_class} lines for {count} draws")
            return 1
        picked = shuf(keys, count, opts.seed, f"lines:{line_class}")
        print(f"draw: {line_class}: {', '.join(picked)}")
        drawn += [by_key[k] for k in picked]

    rows = list(existing)
    next_id = 1 + max((int(r["ID"].lstrip("M")) for r in existing), default=0)
    drawn.sort(key=lambda e: (e["unit"], e["file"], e["line"]))
    for entry in drawn:
        key = f"{entry['file']}:{entry['line']}"
        labels = [f"{i} {f[0]} at column {f[1] + 1}" for i, f in enumerate(entry["faults"])]
        choice = shuf(labels, 1, opts.seed, f"fault:{key}")[0]
        fault = entry["faults"][int(choice.split()[0])]
        new_text = apply(entry["text"], fault)
        rows.append({
            "ID": f"M{next_id:02d}",
            "Unit": entry["unit"],
            "File": entry["file"],
            "Line": str(entry["line"]),
            "Class": entry["class"],
            "Operator": fault[0],
            "Old text": entry["text"],
            "New text": new_text,
            "Test": f"unit/{entry['unit']}",
            "Seeds": " ".join(unit_seeds(entry["unit"])),
        })
        print(f"draw: M{next_id:02d} {key} {fault[0]}")
        next_id += 1

    write_table(table_path, rows, waivers, seeds_used + [opts.seed], proofs)
    print(f"draw: wrote {len(rows)} rows to {table_path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
