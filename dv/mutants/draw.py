#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf and append them to mutants.csv.

The draw is repeatable: shuf reads its randomness from a byte stream derived
from --seed, and the eligible lines are listed in a fixed order.
"""

import argparse
import csv
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test", "cases", "draw",
          "status", "waiver", "proof"]

OPERATORS = [
    "invert_condition",
    "swap_and_or",
    "swap_eq_ne",
    "off_by_one_compare",
    "off_by_one_constant",
    "swap_add_sub",
    "drop_term",
    "change_bit_index",
    "hold_register",
]

# The sequence wrap case alone takes three minutes of simulation, so send mutants run the
# other cases to keep the whole run near ten minutes.
SEND_CASES = "^(?!.*sequence_wrap)"

# unit test per file, first match wins
TESTS = [
    ("rtl/common/thr_fifo.sv", "common", "dv/tests/common/test_common.py::test_fifo"),
    ("rtl/common/thr_crc32_step.sv", "common", "dv/tests/common/test_common.py::test_crc32_step"),
    ("rtl/common/thr_secded_", "common", "dv/tests/common/test_common.py::test_secded"),
    ("rtl/common/thr_ram_1p.sv", "common", "dv/tests/common/test_common.py::test_ram_1p"),
    ("rtl/common/thr_ram_1r1w.sv", "common", "dv/tests/common/test_common.py::test_ram_1r1w"),
    ("rtl/common/thr_ecc_ram.sv", "common", "dv/tests/common/test_common.py::test_ecc_ram"),
    ("rtl/mcast/", "mcast", "dv/tests/mcast/test_mcast.py::test_mcast"),
    ("rtl/assembler/", "assembler", "dv/tests/assembler/test_assembler.py::test_assembler"),
    ("rtl/send/thr_timer_wheel.sv", "timer_wheel",
     "dv/tests/timer_wheel/test_timer_wheel.py::test_timer_wheel"),
    ("rtl/send/", "send", "dv/tests/send/test_send.py::test_send", SEND_CASES),
    ("rtl/tx/", "tx", "dv/tests/tx/test_tx.py::test_tx"),
    ("rtl/reorder/", "reorder", "dv/tests/reorder/test_reorder.py::test_reorder"),
    ("rtl/ingress/", "ingress", "dv/tests/ingress/test_ingress.py"),
    ("rtl/rx/", "rx", "dv/tests/rx/test_rx.py"),
    ("rtl/regs/", "regs", "dv/tests/regs/test_regs.py"),
]

CONTROL_NAME = re.compile(
    r"valid|ready|vld|rdy|enable|(^|_)en($|_)|state|cnt|count|ptr|head|tail|full|empty|busy"
    r"|req|ack|grant|gnt|sel|stall|credit|(^|_)go($|_)|take|push|pop|hit|wait|done|first|last"
    r"|phase|pending|open|clos|idle|start|step|live|owned|evict|age|due|fire|init|avail|space"
    r"|room|need|alloc|free|issue|emit|(^|_)(rd|wr|we|re)($|_)|write|read|match|prio|turn"
    r"|mask|flag|err|run|fwd|lag|retry|expire|window|limit|marker",
    re.I)

CONTROL_END = re.compile(
    r"(valid|ready|vld|rdy|en|enable|state|count|cnt|ptr|go|take|push|pop|req|grant|full|empty"
    r"|busy|done|hit|credit|stall|sel|pending|live|open|due|last|first|sent|passed|ok|cur"
    r"|index|budget|outstanding)"
    r"(_[dqio])?$", re.I)
CONDITION_OPS = {"?", "&&", "||", "==", "!=", "<", "<=", ">", ">=", "!"}
DATA_NAME = re.compile(
    r"data|payload|crc|syndrome|feedback|hdr|field|event|epoch|tick|seq|stream|addr|flits|time"
    r"|columns|bitmap|desc|value|word|mask|sum|off|base", re.I)

TOKEN = re.compile(
    r"\s+|\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d[\d_]*|[A-Za-z_$][\w$]*"
    r"|===|!==|<<<|>>>|\|->|\|=>|<=|>=|==|!=|&&|\|\||->|\+:|-:|\*\*|\+\+|--|::|<<|>>"
    r"|[|&^+\-*/%]=|.")

DECLARED = re.compile(r"\s*[A-Za-z_]\w*(\s*::\s*[A-Za-z_]\w*)?\s*(\[[^\]]*\]\s*)*"
                      r"(#|[A-Za-z_]\w*\s*[,;(\[]|[A-Za-z_]\w*\s*$)")
KEYWORDS = {
    "assign", "if", "else", "case", "casez", "casex", "unique", "unique0", "priority", "end",
    "begin", "endcase", "default", "return", "for", "foreach", "while", "repeat", "always_ff",
    "always_comb", "always_latch", "always", "initial", "final", "generate", "endgenerate",
    "module", "endmodule", "package", "endpackage", "function", "endfunction", "task", "endtask",
    "assert", "assume", "cover", "property", "endproperty", "sequence", "endsequence",
}
DECLARATIONS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint", "localparam",
    "parameter", "genvar", "typedef", "import", "input", "output", "inout", "var", "struct",
    "enum", "string", "real", "automatic", "static", "const",
}
CONTINUED = {"&&", "||", "&", "|", "^", "==", "!=", "<", ">", "<=", ">=", "+", "-", "!", "?", "~"}
SKIP_FIRST = {
    "module", "endmodule", "package", "endpackage", "function", "endfunction", "task", "endtask",
    "always_ff", "always_comb", "always_latch", "always", "initial", "final", "generate",
    "endgenerate", "for", "foreach", "while", "repeat", "begin", "endcase", "assert", "assume",
    "cover", "property", "endproperty", "sequence", "endsequence", "case", "casez", "casex",
    "unique", "unique0", "priority",
}


def tokens(text):
    return TOKEN.findall(text)


def is_operand_end(tok):
    return bool(tok) and (tok[-1].isalnum() or tok[-1] in "_)]}'$")


def prev_code(toks, i):
    j = i - 1
    while j >= 0 and toks[j].isspace():
        j -= 1
    return toks[j] if j >= 0 else ""


def next_code(toks, i):
    j = i + 1
    while j < len(toks) and toks[j].isspace():
        j += 1
    return toks[j] if j < len(toks) else ""


def depths(toks):
    """Nesting depth before each token: parentheses and braces, and brackets apart."""
    paren, bracket, out = 0, 0, []
    for tok in toks:
        if tok in ")}":
            paren -= 1
        if tok == "]":
            bracket -= 1
        out.append((paren, bracket))
        if tok in "({":
            paren += 1
        if tok == "[":
            bracket += 1
    return out


class Line:
    """One logic line split into its tokens and the span its faults may touch."""

    def __init__(self, code, kind, target, span):
        self.code = code
        self.kind = kind
        self.parent = kind
        self.target = target
        self.toks = tokens(code)
        self.depth = depths(self.toks)
        self.start, self.stop = span

    def region(self):
        return range(self.start, self.stop)


def find_close(toks, open_index):
    level = 0
    for i in range(open_index, len(toks)):
        if toks[i] in "([{":
            level += 1
        elif toks[i] in ")]}":
            level -= 1
            if level == 0:
                return i
    return len(toks)


def assignment_index(toks):
    level = 0
    for i, tok in enumerate(toks):
        if tok in "([{":
            level += 1
        elif tok in ")]}":
            level -= 1
        elif level == 0 and tok in ("=", "<=", "|=", "&=", "^=", "+=", "-="):
            return i
        elif level == 0 and tok in ("?", ";"):
            return None
    return None


def statement_end(toks, begin):
    level = 0
    for i in range(begin, len(toks)):
        if toks[i] in "([{":
            level += 1
        elif toks[i] in ")]}":
            level -= 1
            if level < 0:
                return i
        elif level == 0 and toks[i] == ";":
            return i
    return len(toks)


def classify(code):
    """Return a Line for a logic line, or None."""
    toks = tokens(code)
    words = [t for t in toks if not t.isspace()]
    if not words:
        return None
    first = words[0]
    if first.startswith("`") or first == "." or first.startswith("$"):
        return None
    if first in DECLARATIONS or first in SKIP_FIRST:
        return None
    if any(w in ("assert", "assume", "cover", "$error", "$fatal", "$display", "|->", "|=>")
           for w in words):
        return None

    # leading end / else
    lead = 0
    while lead < len(toks) and (toks[lead].isspace() or toks[lead] in ("end", "else")):
        lead += 1
    rest = [t for t in toks[lead:] if not t.isspace()]
    if not rest:
        return None
    head = rest[0]

    # conditions
    if head == "if":
        if re.search(r"\bif\s*\(\s*!\s*rst_ni\s*\)", code):
            return None
        i = toks.index("if", lead)
        open_index = toks.index("(", i)
        close_index = find_close(toks, open_index)
        return Line(code, "condition", None, (open_index + 1, close_index))

    # declarations and instances: a type name, packed ranges, then a name
    if DECLARED.match("".join(toks[lead:])) and head not in KEYWORDS:
        return None
    if re.match(r"[\s)]*(#\s*)?\(?\s*;?$", code):
        return None

    # case items
    level = 0
    for i in range(lead, len(toks)):
        tok = toks[i]
        if tok in "([{":
            level += 1
        elif tok in ")]}":
            level -= 1
        elif tok in ("=", "<=", "?", ";"):
            break
        elif tok == ":" and level == 0:
            if head == "default":
                after = assignment_index(toks[i + 1:])
                if after is None:
                    return None
                begin = i + 1 + after + 1
                target = "".join(toks[i + 1:i + 1 + after]).strip()
                return Line(code, "assignment", target,
                            (begin, statement_end(toks, begin)))
            if re.search(r":\s*begin\s*:", code):
                return None
            return Line(code, "case_item", None, (lead, len(toks)))

    # assignments
    body = lead + 1 if head == "assign" else lead
    while body < len(toks) and toks[body].isspace():
        body += 1
    index = assignment_index(toks[body:])
    if index is not None:
        index += body
        target = "".join(toks[body:index]).strip()
        return Line(code, "assignment", target, (index + 1, statement_end(toks, index + 1)))

    # continuation of an expression
    if head in KEYWORDS or not any(t in CONTINUED for t in toks):
        return None
    return Line(code, "continuation", None, (lead, statement_end(toks, lead)))


def cast_widths(toks):
    """Token positions inside the width of a cast, as in (W + 1)'(x)."""
    inside = set()
    for i, tok in enumerate(toks):
        if tok == ")" and i + 1 < len(toks) and toks[i + 1] == "'":
            level = 0
            for j in range(i, -1, -1):
                level += toks[j] == ")"
                level -= toks[j] == "("
                inside.add(j)
                if level == 0:
                    break
    return inside


def mutate(line, operator, file_text):
    """Return the mutated code of a line, or None where the operator does not apply."""
    toks = list(line.toks)
    region = list(line.region())
    if not region:
        return None
    base = line.depth[region[0]][0]
    casts = cast_widths(toks)
    region = [i for i in region if i not in casts]
    unselected = [i for i in region if line.depth[i][1] == 0]

    if operator == "invert_condition":
        if line.kind == "condition":
            toks[line.start:line.stop] = ["!(", "".join(toks[line.start:line.stop]), ")"]
            return "".join(toks)
        for i in region:
            if toks[i] == "?" and line.depth[i][0] == base:
                toks[line.start:i] = [" !(", "".join(toks[line.start:i]).strip(), ") "]
                return "".join(toks)
        for i in region:
            if toks[i] == "!" and re.match(r"[A-Za-z_(]", next_code(toks, i) or " "):
                toks[i] = ""
                return "".join(toks)
        return None

    if operator == "swap_and_or":
        swaps = {"&&": "||", "||": "&&"}
        for i in region:
            if toks[i] in swaps:
                toks[i] = swaps[toks[i]]
                return "".join(toks)
        for i in region:
            if toks[i] in ("&", "|") and is_operand_end(prev_code(toks, i)):
                toks[i] = "|" if toks[i] == "&" else "&"
                return "".join(toks)
        return None

    if operator == "swap_eq_ne":
        swaps = {"==": "!=", "!=": "==", "===": "!==", "!==": "==="}
        for i in region:
            if toks[i] in swaps:
                toks[i] = swaps[toks[i]]
                return "".join(toks)
        return None

    if operator == "off_by_one_compare":
        swaps = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        for i in region:
            if toks[i] in swaps and line.depth[i][1] == 0:
                toks[i] = swaps[toks[i]]
                return "".join(toks)
        return None

    if operator == "off_by_one_constant":
        for i in unselected:
            tok = toks[i]
            if tok in ("'0", "'1"):
                toks[i] = "'1" if tok == "'0" else "'0"
                return "".join(toks)
            sized = re.match(r"(\d*)'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)$", tok)
            if sized:
                width = int(sized.group(1)) if sized.group(1) else 32
                radix = {"b": 2, "o": 8, "d": 10, "h": 16}[sized.group(3).lower()]
                value = int(sized.group(4).replace("_", ""), radix)
                value = value + 1 if value + 1 < (1 << width) else value - 1
                digits = {2: "b", 8: "o", 10: "d", 16: "h"}[radix]
                text = format(value, digits if radix != 10 else "d")
                if radix == 2:
                    text = text.zfill(len(sized.group(4).replace("_", "")))
                toks[i] = f"{sized.group(1)}'{sized.group(2)}{sized.group(3)}{text}"
                return "".join(toks)
            if re.match(r"\d[\d_]*$", tok) and next_code(toks, i) not in ("'", "{"):
                toks[i] = str(int(tok.replace("_", "")) + 1)
                return "".join(toks)
        return None

    if operator == "swap_add_sub":
        for i in region:
            if (toks[i] in ("+", "-") and line.depth[i][1] == 0
                    and is_operand_end(prev_code(toks, i))):
                toks[i] = "-" if toks[i] == "+" else "+"
                return "".join(toks)
        return None

    if operator == "drop_term":
        ops = [i for i in region
               if toks[i] in ("||", "&&", "|", "&", "^") and line.depth[i] == (base, 0)
               and is_operand_end(prev_code(toks, i))]
        if not ops:
            return None
        last = ops[-1]
        while last > 0 and toks[last - 1].isspace():
            last -= 1
        del toks[last:line.stop]
        return "".join(toks).rstrip()

    if operator == "change_bit_index":
        for i in range(len(toks) - 2):
            if toks[i] == "[" and re.match(r"\d+$", toks[i + 1]) and toks[i + 2] == "]":
                value = int(toks[i + 1])
                toks[i + 1] = str(value - 1 if value > 0 else value + 1)
                return "".join(toks)
        return None

    if operator == "hold_register":
        if line.kind != "assignment" or not line.target:
            return None
        name = re.match(r"[A-Za-z_]\w*", line.target)
        if not name:
            return None
        name = name.group(0)
        if name.endswith("_q"):
            held = line.target
        elif name.endswith("_d") and re.search(rf"\b{name[:-2]}_q\b", file_text):
            held = line.target.replace(name, name[:-2] + "_q", 1)
        else:
            return None
        old = "".join(toks[line.start:line.stop]).strip()
        if old == held:
            return None
        toks[line.start:line.stop] = [" " + held]
        return "".join(toks)

    raise ValueError(operator)


def logic_lines(path):
    """Yield (number, code, Line) for every line that may carry a mutant."""
    text = path.read_text()
    raw_lines = text.splitlines()
    in_comment = False
    skip_stack = []
    macro_level = 0
    header_level = None
    declaration = False
    typedef_level = None
    statement = None
    reset_level = None

    for number, raw in enumerate(raw_lines, 1):
        code = raw
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", "", code)
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0].rstrip()
        stripped = code.strip()

        # simulation-only and conditional blocks
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            skip_stack.append(bool(re.match(r"`ifndef\s+SYNTHESIS\b", stripped)))
            continue
        if stripped.startswith("`else"):
            if skip_stack:
                skip_stack[-1] = not skip_stack[-1] if skip_stack[-1] else False
            continue
        if stripped.startswith("`endif"):
            if skip_stack:
                skip_stack.pop()
            continue
        if any(skip_stack):
            continue

        # macro calls over several lines
        if macro_level > 0:
            macro_level += stripped.count("(") - stripped.count(")")
            continue
        if stripped.startswith("`"):
            macro_level = max(0, stripped.count("(") - stripped.count(")"))
            continue

        # module header and port list
        if header_level is not None:
            header_level += stripped.count("(") - stripped.count(")")
            if header_level <= 0 and stripped.endswith(";"):
                header_level = None
            continue
        if re.match(r"module\b", stripped):
            header_level = stripped.count("(") - stripped.count(")")
            if header_level <= 0 and stripped.endswith(";"):
                header_level = None
            continue

        # typedefs and declarations over several lines
        if typedef_level is not None:
            typedef_level += stripped.count("{") - stripped.count("}")
            if typedef_level <= 0 and stripped.endswith(";"):
                typedef_level = None
            continue
        if re.match(r"typedef\b", stripped):
            typedef_level = stripped.count("{") - stripped.count("}")
            if typedef_level <= 0 and stripped.endswith(";"):
                typedef_level = None
            continue
        if declaration:
            declaration = not stripped.endswith(";")
            continue
        first = re.match(r"[A-Za-z_]\w*", stripped)
        if first and first.group(0) in DECLARATIONS:
            declaration = not stripped.endswith(";")
            continue

        if not stripped:
            continue
        # reset branches
        if reset_level is not None:
            for word in re.findall(r"\b(begin|end)\b", stripped):
                reset_level += 1 if word == "begin" else -1
                if reset_level == 0:
                    reset_level = None
                    break
            continue
        if re.search(r"\bif\s*\(\s*!\s*rst_ni\s*\)\s*begin", stripped):
            reset_level = 1
            continue

        following = raw_lines[number] if number < len(raw_lines) else ""
        if re.search(r"\$(error|fatal)", following):
            continue
        line = classify(code)
        if line is not None and line.kind == "continuation" and statement is not None:
            line.target, line.parent = statement.target, statement.kind
        if line is not None and line.kind != "continuation":
            statement = line
        if re.search(r"(;|\bbegin|\bend)$", stripped):
            statement = None
        if line is not None:
            yield number, code, line


def line_class(line):
    if line.parent in ("condition", "case_item"):
        return "control"
    name = re.sub(r"\[.*?\]", "", line.target or "")
    last = re.split(r"\.", name)[-1]
    if CONTROL_END.search(last):
        return "control"
    if name and not DATA_NAME.search(last) and CONTROL_NAME.search(name):
        return "control"
    right = [t for t in line.toks[line.start:line.stop] if not t.isspace()]
    if CONDITION_OPS.intersection(right) or right in (["1'b0"], ["1'b1"]):
        return "control"
    return "data"


def parses(path, text):
    with tempfile.NamedTemporaryFile("w", suffix=path.suffix, delete=False) as handle:
        handle.write(text)
        name = handle.name
    try:
        result = subprocess.run(["verible-verilog-syntax", name], capture_output=True, text=True)
    finally:
        Path(name).unlink()
    return result.returncode == 0


def unit_of(rel):
    for prefix, unit, test, *cases in TESTS:
        if rel.startswith(prefix):
            return unit, test, "".join(cases)
    raise SystemExit(f"no unit test is known for {rel}")


def seed_stream(seed, size=1 << 20):
    """A fixed byte stream for shuf --random-source."""
    out = bytearray()
    counter = 0
    while len(out) < size:
        out += hashlib.sha256(f"{seed}/{counter}".encode()).digest()
        counter += 1
    return bytes(out)


def shuffled(items, seed):
    with tempfile.NamedTemporaryFile(delete=False) as source:
        source.write(seed_stream(seed))
        source_name = source.name
    try:
        result = subprocess.run(["shuf", f"--random-source={source_name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True)
    finally:
        Path(source_name).unlink()
    if result.returncode != 0:
        raise SystemExit(f"shuf failed: {result.stderr.strip()}")
    order = result.stdout.splitlines()
    if sorted(order) != sorted(items):
        raise SystemExit("shuf returned a different set of lines")
    return order


def quotas(sizes, count):
    """Share count among units by eligible lines, at least one each."""
    units = sorted(sizes)
    if count < len(units):
        raise SystemExit(f"{count} mutants cannot cover {len(units)} units")
    total = sum(sizes.values())
    share = {u: 1 for u in units}
    left = count - len(units)
    exact = {u: left * sizes[u] / total for u in units}
    for u in units:
        share[u] += int(exact[u])
    spare = count - sum(share.values())
    for u in sorted(units, key=lambda u: (-(exact[u] - int(exact[u])), u))[:spare]:
        share[u] += 1
    return share


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="+", help="RTL files to draw from")
    parser.add_argument("-n", "--count", type=int, required=True)
    parser.add_argument("--seed", required=True, help="name of the draw, seeds shuf")
    parser.add_argument("--list", action="store_true", help="print the eligible lines only")
    args = parser.parse_args()

    # eligible lines
    pool = {}
    texts = {}
    for name in sorted(set(args.files)):
        path = (Path.cwd() / name).resolve()
        rel = path.relative_to(ROOT).as_posix()
        texts[rel] = path.read_text()
        for number, code, line in logic_lines(path):
            pool[f"{rel}:{number}"] = (rel, number, code, line)

    if args.list:
        for key, (rel, number, code, line) in pool.items():
            print(f"{key:40} {line_class(line):7} {line.kind:12} {code.strip()}")
        return

    rows = read_table()
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    sizes = {}
    for rel, number, code, line in pool.values():
        unit = unit_of(rel)[0]
        sizes[unit] = sizes.get(unit, 0) + 1
    share = quotas(sizes, args.count)
    class_left = {"control": args.count // 2 + args.count % 2, "data": args.count // 2}

    # walk the shuffled pool
    drawn = []
    for key in shuffled(sorted(pool), args.seed):
        if key in taken:
            continue
        rel, number, code, line = pool[key]
        unit, test, cases = unit_of(rel)
        kind = line_class(line)
        if share[unit] == 0 or class_left[kind] == 0:
            continue
        chooser = random.Random(f"{args.seed}/{key}")
        operators = list(OPERATORS)
        chooser.shuffle(operators)
        lines = texts[rel].splitlines(keepends=True)
        for operator in operators:
            new_code = mutate(line, operator, texts[rel])
            if new_code is None or new_code.strip() == code.strip():
                continue
            old_full = lines[number - 1].rstrip("\n")
            new_full = new_code + old_full[len(code):] if old_full.startswith(code) else None
            if new_full is None or new_full == old_full:
                continue
            trial = list(lines)
            trial[number - 1] = new_full + "\n"
            if not parses(Path(rel), "".join(trial)):
                continue
            drawn.append({
                "id": f"m{next_id + len(drawn):02d}",
                "file": rel,
                "line": str(number),
                "class": kind,
                "operator": operator,
                "old": old_full.strip(),
                "new": new_full.strip(),
                "test": test,
                "cases": cases,
                "draw": args.seed,
                "status": "not run",
                "waiver": "",
                "proof": "",
            })
            share[unit] -= 1
            class_left[kind] -= 1
            break
        if len(drawn) == args.count:
            break

    if len(drawn) < args.count:
        raise SystemExit(f"only {len(drawn)} of {args.count} mutants could be drawn")

    # append only
    new_table = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if new_table:
            writer.writeheader()
        writer.writerows(drawn)
    for row in drawn:
        print(f"{row['id']} {row['file']}:{row['line']} {row['class']} {row['operator']}")


if __name__ == "__main__":
    sys.exit(main())
