#!/usr/bin/env python3
"""Draw one-line RTL mutants for mutation testing."""

import argparse
import fnmatch
import hashlib
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

# Test per file or unit, edited by hand. "harness:BUILD:TEST" is a top-level
# harness test (make test-one), "unit:BUILD:BENCH" a unit testbench.
TESTS = {
    "default": "harness:small:random",
    "swl_prio_select": "unit:small:prio_select",
    "swl_probe_sched": "unit:small:probe_sched",
    "swl_regs": "harness:small:registers",
    "swl_regs_epoch": "harness:small:update_epoch_random",
    "swl_regs_isolation": "harness:small:isolation_random",
    "swl_regs_overlap": "harness:small:isolation_random",
    "swl_regs_sequence": "harness:small:isolation_random",
    "swl_regs_stats": "harness:small:statistics",
    "swl_update": "harness:small:update_random",
    "swl_update_check": "harness:small:update_errors",
}

ROOT = Path(__file__).resolve().parents[2]
SOURCES = ["rtl/units/*.sv", "rtl/common/*.sv"]
EXCLUDED = {"rtl/common/swl_lpm_pkg.sv", "rtl/flow/swl_flow_pkg.sv"}
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "removed"]

HEADER = """\
# Deliberate test bugs for mutation testing. Each row is a one-line RTL fault
# that run.py applies to a copy of the tree; the design never contains them.
# Later draws only add rows. A row that does not build or whose line is gone
# is marked in the removed column ("no-build" or "line gone") and stops counting.
"""

# Lexer
TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w'])|\d[\d_]*(?:\.\d+)?)
  | (?P<cast>\d+'(?=\())
  | (?P<name>[A-Za-z_$][\w$]*)
  | (?P<op><<<=|>>>=|<<<|>>>|<<=|>>=|===|!==|\|->|\|=>|<->|->|::|<<|>>|<=|>=|==|!=|&&|\|\|
           |\*\*|~&|~\||~\^|\^~|\+\+|--|\+:|-:|[-+*/%&|^]=|[-+*/%<>=!~&|^?:;,.()\[\]{}@\#'])
""", re.VERBOSE)

KEYWORDS = {
    "if", "else", "for", "while", "case", "unique", "priority", "begin", "end",
    "assign", "return", "default", "endcase", "or", "posedge", "negedge", "int",
}
DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|int|integer|genvar|parameter|localparam"
    r"|typedef|import|function|endfunction|task|endtask|module|endmodule|package)\b")
USER_DECLARATION = re.compile(
    r"^(?!(?:return|assign|else|begin|end|default)\b)[A-Za-z_]\w*(?:::\w+)?(?:\s*\[[^\]]*\])*"
    r"\s+[A-Za-z_]\w*(?:\s*\[[^\]]*\])*(?:\s*,\s*[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*\s*;$")
ASSIGNMENTS = {"=", "<=", "+=", "-=", "*=", "/=", "%=", "&=", "|=", "^=", "<<=", ">>=", "<<<=", ">>>="}
OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}
CONTROL_WORDS = {
    "valid", "ready", "take", "pop", "push", "load", "grant", "en", "enable", "we", "re",
    "state", "count", "counter", "cnt", "ptr", "pointer", "credit", "credits", "busy",
    "stall", "full", "empty", "avail", "req", "ack", "done", "start", "room", "pending",
    "hold", "fire", "flush", "found", "alloc", "release", "eligible", "backlogged",
    "deficit", "borrow", "stay", "visit", "move", "lap", "wrap", "ok", "idle", "active",
    "wait", "stop", "budget", "outstanding", "inflight", "phase", "retry", "clear", "go",
    "edit",
}
CONTINUED = re.compile(r"(&&|\|\||[-+*&|^?:(,=<>!~{])$")
ZERO = re.compile(r"^(?:'0|0|\d*'[bdh]0+)$")


class Token:
    def __init__(self, kind, text, start, depth, bracket):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.depth = depth
        self.bracket = bracket
        self.lvalue = False
        self.binary = False


class Line:
    def __init__(self, path, number, text, code, tokens, in_reset, function):
        self.path = path
        self.number = number
        self.text = text
        self.code = code
        self.tokens = tokens
        self.in_reset = in_reset
        self.function = function
        self.control = False


def operand_end(token):
    return (token.kind in ("name", "number") and token.text not in KEYWORDS) or token.text in CLOSERS


def lex(code, continued=False):
    tokens = []
    depth = 0
    bracket = 0
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return None
        kind = match.lastgroup
        text = match.group()
        position = match.end()
        if kind == "space":
            continue
        if text in CLOSERS:
            depth -= 1
            if text == "]":
                bracket -= 1
        token = Token(kind, text, match.start(), depth, bracket)
        if text in OPENERS:
            depth += 1
            if text == "[":
                bracket += 1
        tokens.append(token)
    mark(tokens, not continued)
    return tokens


def mark(tokens, expect):
    """Marks assignment targets and binary operators."""
    header = None
    previous = None
    for token in tokens:
        token.binary = previous is not None and operand_end(previous)
        if token.text in ("if", "for", "while", "case"):
            expect = False
            header = token.depth
        elif token.text == ")" and header is not None and token.depth == header:
            header = None
            expect = True
        elif token.depth == 0 and token.text in (";", "begin", "else", "assign"):
            expect = True
        elif token.depth == 0 and token.text in ASSIGNMENTS and expect:
            token.kind = "assign"
            expect = False
        elif expect and token.depth == 0 and token.kind == "op" and token.text not in ".:[]{},'":
            expect = False
        elif expect and token.depth == 0 and header is None:
            token.lvalue = True
        previous = token


def target_name(line):
    """Signal that the line drives, or the port or function it feeds."""
    tokens = line.tokens
    if tokens and tokens[0].text == ".":
        return tokens[1].text if len(tokens) > 1 else ""
    if tokens and tokens[0].text == "return":
        return line.function or ""
    names = []
    for token in tokens:
        if token.lvalue and token.text == ":":
            names = []
        elif token.lvalue and token.kind == "name" and token.text not in KEYWORDS:
            names.append(token)
    if not names:
        return ""
    fields = [t.text for t in names if t.start > 0 and line.code[t.start - 1] == "."]
    return fields[-1] if fields else names[0].text


def classify(line):
    first = [t.text for t in line.tokens[:3]]
    if "if" in first or first[:1] in (["for"], ["case"], ["unique"], ["priority"]):
        return True
    name = re.sub(r"_[qdoi]$", "", target_name(line)).lower()
    return bool(set(name.split("_")) & CONTROL_WORDS) or bool(re.search(r"valid|ready", name))


def scan(path):
    """Candidate lines of one file: logic only, no declarations or checks."""
    lines = []
    rel = path.relative_to(ROOT).as_posix()
    conditions = []
    skip_until_semicolon = False
    skip_parens = 0
    in_comment = False
    in_typedef = False
    in_header = False
    in_overrides = False
    begin_depth = 0
    reset_depth = None
    function = None
    previous = ""
    statement_control = False

    for number, text in enumerate(path.read_text().splitlines(), 1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", " ", code)
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0], True
        code = code.split("//", 1)[0].rstrip()
        stripped = code.strip()

        # Preprocessor
        directive = re.match(r"`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, macro = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditions.append((kind, macro))
            elif kind in ("else", "elsif") and conditions:
                conditions[-1] = ("else", conditions[-1][1])
            elif kind == "endif" and conditions:
                conditions.pop()
            continue

        # Lines under a SYNTHESIS guard are seen by only one of synthesis and
        # simulation, so they are not drawn
        skipped = any(macro == "SYNTHESIS" for kind, macro in conditions)

        # Begin and end depth, for the reset branch
        opening = lowest = begin_depth
        for word in re.findall(r"\b(?:begin|end)\b", stripped):
            begin_depth += 1 if word == "begin" else -1
            lowest = min(lowest, begin_depth)
        if reset_depth is not None and lowest <= reset_depth:
            reset_depth = None
        in_reset = reset_depth is not None
        if re.match(r"if\s*\(\s*!\s*rst_ni\s*\)\s*begin$", stripped):
            reset_depth = opening
            continue

        heading = re.match(r"function\b.*?(\w+)\s*\(", stripped)
        if heading:
            function = heading.group(1)
        elif stripped.startswith("endfunction"):
            function = None

        # Multi-line constructs that hold no logic
        if skip_parens:
            skip_parens += stripped.count("(") - stripped.count(")")
            continue
        if skip_until_semicolon:
            skip_until_semicolon = not stripped.endswith(";")
            continue
        if in_header:
            in_header = not re.search(r"\)\s*;$", stripped)
            continue
        if in_overrides:
            in_overrides = not stripped.startswith(")")
            continue
        if in_typedef:
            in_typedef = not re.search(r"}\s*\w+\s*;$", stripped)
            continue
        if stripped.startswith("typedef") and not stripped.endswith(";"):
            in_typedef = True
            continue
        if re.match(r"module\b", stripped):
            in_header = not stripped.endswith(";")
            continue
        if re.match(r"\w+\s*#\s*\($", stripped):
            in_overrides = True
            continue
        if re.match(r"(`SWL_|assert\b|assume\b|cover\b|\w+\s*:\s*(assert|assume|cover)\b)", stripped):
            skip_parens = stripped.count("(") - stripped.count(")")
            continue
        if re.match(r"(parameter|localparam)\b", stripped) and not stripped.endswith(";"):
            skip_until_semicolon = True
            continue

        if not stripped or skipped or stripped.startswith("`"):
            continue
        if DECLARATION.match(stripped) or USER_DECLARATION.match(stripped):
            continue
        if re.search(r"\$(error|fatal|warning|info|display|finish)\b", stripped):
            continue
        if re.search(r"begin\s*:\s*gen_", stripped) or re.match(r"for\s*\(", stripped):
            continue

        # A continuation line takes the class of its statement
        continued = bool(CONTINUED.search(previous)) and not stripped.startswith(".")
        previous = stripped
        tokens = lex(code, continued)
        if not tokens:
            continue
        line = Line(rel, number, text, code, tokens, in_reset, function)
        if not continued:
            statement_control = classify(line)
        line.control = statement_control
        if applicable(line):
            lines.append(line)
    return lines


# Operators. Each takes a line and returns its new code, or None where it
# does not apply. Only tokens outside assignment targets and bit selects are
# changed.
def applicable(line):
    """Operators that change the line, by name, with the new code."""
    results = {name: operator(line) for name, operator in OPERATORS.items()}
    return {name: code for name, code in results.items() if code not in (None, line.code)}


def mutable(line):
    return [t for t in line.tokens if not t.lvalue and t.bracket == 0 and t.kind != "assign"]


def splice(line, start, end, text):
    return line.code[:start] + text + line.code[end:]


def matching(tokens, index):
    """Index of the token that closes the opener at index, or None."""
    for j in range(index + 1, len(tokens)):
        if tokens[j].depth == tokens[index].depth and tokens[j].text in CLOSERS:
            return j
    return None


def operand_extent(tokens, index, stops):
    """End offset of the operand that starts after tokens[index]."""
    depth = tokens[index].depth
    end = None
    for token in tokens[index + 1:]:
        if token.depth < depth:
            return end
        if token.depth == depth and (token.text in (",", ";", "?", ":") or
                                     (token.text in stops and token.binary)):
            return end
        end = token.end
    return None


def in_cast_width(tokens, index):
    """True for a token inside the width of a cast, as in (W + 1)'(x)."""
    depth = tokens[index].depth
    for j in range(index + 1, len(tokens)):
        if tokens[j].depth < depth:
            depth = tokens[j].depth
            if tokens[j].text == ")" and j + 1 < len(tokens) and tokens[j + 1].text == "'":
                return True
    return False


def one_after(tokens, index):
    """Index of the last token of a literal one (1, 1'b1, W'(1)) that follows
    tokens[index], or None."""
    texts = [t.text for t in tokens] + [""] * 6
    after = tokens[index + 1] if index + 1 < len(tokens) else None
    if after is None:
        return None
    if after.kind == "number" and ONE.match(after.text):
        last = index + 1
    elif after.kind == "cast" and texts[index + 2:index + 5] == ["(", "1", ")"]:
        last = index + 4
    elif after.kind == "name" and texts[index + 2:index + 6] == ["'", "(", "1", ")"]:
        last = index + 5
    else:
        return None
    return None if texts[last + 1] in ("*", "/", "%", "**", "[", ".", "'") else last


def arithmetic(token):
    return token.text in ("+", "-") and token.binary and not token.lvalue and not token.bracket


def invert_condition(line):
    tokens = line.tokens
    for i, token in enumerate(tokens[:-1]):
        if token.text == "if" and tokens[i + 1].text == "(":
            close = matching(tokens, i + 1)
            if close is None or close == i + 2:
                return None
            inner = line.code[tokens[i + 1].end:tokens[close].start]
            return splice(line, tokens[i + 1].end, tokens[close].start, f"!({inner})")
    return None


def swap_logic(line):
    for token in mutable(line):
        if token.text in ("&&", "||"):
            return splice(line, token.start, token.end, "||" if token.text == "&&" else "&&")
    return None


COMPARISONS = {"==": "!=", "!=": "==", "===": "!==", "!==": "===",
               "<": "<=", "<=": "<", ">": ">=", ">=": ">"}


def comparison(line):
    for token in mutable(line):
        if token.kind == "op" and token.text in COMPARISONS:
            return splice(line, token.start, token.end, COMPARISONS[token.text])
    return None


ONE = re.compile(r"^(?:1|\d*'[bdh]0*1)$")


def drop_one(line):
    tokens = line.tokens
    for i, token in enumerate(tokens):
        last = one_after(tokens, i)
        if not arithmetic(token) or last is None or in_cast_width(tokens, i):
            continue
        start = token.start
        while start > 0 and line.code[start - 1] == " ":
            start -= 1
        return splice(line, start, tokens[last].end, "")
    return None


def add_one(line):
    tokens = line.tokens
    for i, token in enumerate(tokens):
        if not arithmetic(token) or one_after(tokens, i) is not None or in_cast_width(tokens, i):
            continue
        end = operand_extent(tokens, i, {"+", "-", "<<", ">>", "&", "|", "^", "&&", "||",
                                         "==", "!=", "<", "<=", ">", ">="})
        if end is None:
            return None
        return splice(line, end, end, " + 1")
    return None


FLIPS = {"1'b1": "1'b0", "1'b0": "1'b1", "'1": "'0", "'0": "'1"}


def flip_constant(line):
    for token in mutable(line):
        if token.text in FLIPS:
            return splice(line, token.start, token.end, FLIPS[token.text])
    return None


def swap_ternary(line):
    tokens = line.tokens
    for i, token in enumerate(tokens):
        if token.text != "?" or token.lvalue or token.bracket:
            continue
        nested = 0
        colon = None
        for j in range(i + 1, len(tokens)):
            if tokens[j].depth < token.depth:
                break
            if tokens[j].depth > token.depth:
                continue
            if tokens[j].text == "?":
                nested += 1
            elif tokens[j].text == ":":
                if nested == 0:
                    colon = j
                    break
                nested -= 1
        if colon is None or colon == i + 1:
            return None
        end = None
        for j in range(colon + 1, len(tokens)):
            if tokens[j].depth < token.depth or (tokens[j].depth == token.depth and
                                                 tokens[j].text in (",", ";")):
                end = tokens[j].start
                break
        if end is None or end == tokens[colon].end:
            return None
        first = line.code[token.end:tokens[colon].start].strip()
        second = line.code[tokens[colon].end:end].strip()
        return splice(line, token.end, end, f" {second} : {first}")
    return None


LOWER = {"||": {"||"}, "&&": {"&&", "||"}, "|": {"|", "&&", "||"},
         "&": {"&", "^", "~^", "^~", "|", "&&", "||"}}


def drop_term(line):
    tokens = line.tokens
    for i, token in enumerate(tokens):
        if token.text not in LOWER or token.lvalue or token.bracket or not token.binary:
            continue
        end = operand_extent(tokens, i, LOWER[token.text])
        if end is None:
            return None
        start = token.start
        while start > 0 and line.code[start - 1] == " ":
            start -= 1
        return splice(line, start, end, "")
    return None


def drop_not(line):
    for token in mutable(line):
        if token.text in ("!", "~") and not token.binary:
            return splice(line, token.start, token.end, "")
    return None


def reset_value(line):
    if not line.in_reset:
        return None
    tokens = line.tokens
    for i, token in enumerate(tokens):
        if token.kind == "assign" and tokens[-1].text == ";" and i + 1 < len(tokens) - 1:
            value = line.code[token.end:tokens[-1].start].strip()
            return splice(line, token.end, tokens[-1].start, " '1" if ZERO.match(value) else " '0")
    return None


OPERATORS = {
    "invert_condition": invert_condition,
    "swap_logic": swap_logic,
    "comparison": comparison,
    "drop_one": drop_one,
    "add_one": add_one,
    "flip_constant": flip_constant,
    "swap_ternary": swap_ternary,
    "drop_term": drop_term,
    "drop_not": drop_not,
    "reset_value": reset_value,
}


# Drawing
def shuffle(items, count, seed):
    """GNU shuf, fed a byte stream expanded from the seed so that a draw repeats.

    We expand the seed with SHA-256 in counter mode because a repeated short
    text (yes SEED) makes shuf favour a few positions of the list.
    """
    with tempfile.NamedTemporaryFile(prefix="mutants-") as source:
        for block in range(1 << 14):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                                input="".join(f"{item}\n" for item in items),
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def unit_of(rel):
    stem = Path(rel).stem
    folder = Path(rel).parent
    if folder.as_posix() in ("rtl/units", "rtl/flow"):
        # A block's top and package are no unit of their own
        tops = sorted(p.stem for p in (ROOT / folder).glob("*.sv")
                      if p.stem not in ("swl_flow", "swl_flow_pkg"))
        for top in tops:
            if stem == top or stem.startswith(top + "_"):
                return top
    return stem


def mutate(line, seed):
    """First operator, in an order drawn from the seed, that changes the line."""
    changes = applicable(line)
    order = shuffle(list(OPERATORS), len(OPERATORS), f"{seed}:{line.path}:{line.number}")
    name = next(name for name in order if name in changes)
    return name, (changes[name] + line.text[len(line.code):]).strip()


def tree_version():
    """Commit of the RTL that was drawn from, as the draw depends on it."""
    def git(*command):
        return subprocess.run(["git", "-C", str(ROOT), *command], capture_output=True,
                              text=True).stdout.strip()
    commit = git("rev-parse", "--short=12", "HEAD") or "no commit"
    changed = git("status", "--porcelain", "--", "rtl")
    return f"RTL of {commit}" + (" with uncommitted changes" if changed else "")


def candidates(files=None, sources=None):
    lines = []
    for pattern in sources or SOURCES:
        for path in sorted(ROOT.glob(pattern)):
            rel = path.relative_to(ROOT).as_posix()
            if rel in EXCLUDED:
                continue
            if files and not any(fnmatch.fnmatchcase(rel, name) for name in files):
                continue
            lines.extend(scan(path))
    return lines


def read_table(path):
    comments, rows = [], []
    if path.exists():
        for text in path.read_text().splitlines():
            if text.startswith("#"):
                comments.append(text)
            elif text.strip() and not text.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return comments, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--out", type=Path, default=ROOT / "dv/mutants/mutants.tsv")
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--files", nargs="+", metavar="PATTERN",
                        help="draw only from these files, as globs relative to the root")
    parser.add_argument("--sources", nargs="+", metavar="PATTERN",
                        help="folders' files to draw from, as globs, instead of the LPM engine's")
    args = parser.parse_args()

    lines = candidates(args.files, args.sources)
    if args.list:
        for line in lines:
            names = list(applicable(line))
            kind = "control" if line.control else "datapath"
            print(f"{line.path}:{line.number}\t{kind}\t{','.join(names)}\t{line.text.strip()}")
        return 0

    if args.out.exists() and not args.append:
        sys.exit(f"{args.out} exists: a table is drawn once, use --append to add rows")
    comments, rows = read_table(args.out)
    if args.append and not rows:
        sys.exit(f"{args.out} has no rows to append to")

    # Lines already in the table are not drawn again
    taken = {(row["file"], row["old"]) for row in rows}
    lines = [line for line in lines if (line.path, line.text.strip()) not in taken]
    by_key = {f"{line.path}:{line.number}": line for line in lines}

    # Half of the live rows in control logic
    live = [row for row in rows if not row.get("removed")]
    live_control = sum(row["class"] == "control" for row in live)
    want_control = min(args.count, max(0, -(-(len(live) + args.count) // 2) - live_control))
    picked = []
    for control, count in ((True, want_control), (False, args.count - want_control)):
        pool = [key for key, line in by_key.items() if line.control == control]
        if len(pool) < count:
            sys.exit(f"only {len(pool)} candidate lines of that class, {count} wanted")
        source = f"{args.seed}:{'control' if control else 'datapath'}"
        picked += [by_key[key] for key in shuffle(pool, count, source)]

    first = max((int(row["id"][1:]) for row in rows), default=0) + 1
    new_rows = []
    for index, line in enumerate(sorted(picked, key=lambda l: (l.path, l.number))):
        operator, text = mutate(line, args.seed)
        unit = unit_of(line.path)
        new_rows.append({
            "id": f"m{first + index:02d}", "unit": unit, "file": line.path,
            "line": str(line.number), "class": "control" if line.control else "datapath",
            "old": line.text.strip(), "new": text,
            "test": TESTS.get(Path(line.path).stem, TESTS.get(unit, TESTS["default"])),
            "removed": "",
        })
        print(f"{new_rows[-1]['id']} {line.path}:{line.number} {operator}")

    record = f"# draw: seed {args.seed}, {len(new_rows)} rows, " \
             f"{new_rows[0]['id']} to {new_rows[-1]['id']}, {tree_version()}"
    if args.files:
        record += f", from {' '.join(args.files)}"
    if not comments:
        comments = HEADER.splitlines()
    out = comments + [record, "\t".join(COLUMNS)]
    out += ["\t".join(row.get(column, "") for column in COLUMNS) for row in rows + new_rows]
    args.out.parent.mkdir(parents=True, exist_ok=True)
    tmp = args.out.with_suffix(".tmp")
    tmp.write_text("\n".join(out) + "\n")
    os.replace(tmp, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
