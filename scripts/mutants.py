#!/usr/bin/env python3
# One-line RTL mutants

import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants" / "table.tsv"
WORK = REPO / "build" / "mut"
RESULTS = WORK / "results.tsv"
UNIT_DIRS = ("rtl/top", "rtl/front", "rtl/core")
COLUMNS = ("id", "file", "line", "unit", "class", "operator", "old", "new",
           "test", "status", "waiver")

# Miters of a mutated module against the original, one .sby file a module, and the
# planted changes that each miter must catch
MITER_DIR = REPO / "dv" / "formal" / "mutants"
CONTROLS = MITER_DIR / "controls.tsv"
CONTROL_COLUMNS = ("id", "file", "line", "old", "new")

# Test of each unit; cb_tbl and cb_top run only in the top-level test
UNIT_TESTS = {
    "cb_csr": "test-cb-csr-small",
    "cb_tbl": "top-test",
    "cb_top": "top-test",
    "cb_llr_in": "test-cb-llr-in-small",
    "cb_sched": "test-cb-sched-small",
    "cb_out": "test-cb-out",
    "cb_rrec": "test-cb-front",
    "cb_quant": "test-cb-front",
    "cb_plan": "test-cb-plan",
    "cb_pe": "test-cb-pe",
    "cb_path": "test-cb-dec",
    "cb_dec": "test-cb-dec",
    "cb_core": "core-test",
}
FILE_TESTS = {"rtl/core/cb_path_sort.sv": "test-cb-path-sort"}

# Builds that a mutant must compile in (slang, each build of cb_top plus cb_dec)
BUILD_CHECKS = (
    [],
    ["-G", "NUM_CORES=4", "-G", "SLOT_UNITS=144", "-G", "ROB_ENTRIES=16"],
)

OPERATORS = ("relational", "logical", "inversion", "constant", "bit", "arith")

# A line is control when it is an if or case condition, a case label, or an
# assignment to a signal whose name has one of these words between underscores
# (or a word ending in valid or ready, as in the AXI names awvalid and rready).
CONTROL_WORDS = {
    "state", "valid", "ready", "busy", "done", "start", "last", "count", "left",
    "ptr", "full", "empty", "free", "pending", "waiting", "grant", "req", "ack",
    "fire", "go", "push", "pop", "alloc", "retire", "accept", "stall", "hold",
    "stop", "abort", "drain", "clear", "idle", "active", "en", "enable", "sel",
    "swap",
}

SKIP_KEYWORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "input", "output",
    "inout", "localparam", "parameter", "typedef", "genvar", "import",
    "module", "endmodule", "function", "endfunction", "task", "endtask",
    "always", "always_ff", "always_comb", "always_latch", "initial", "final",
    "generate", "endgenerate", "for", "foreach", "while", "repeat", "begin",
    "end", "endcase", "struct", "enum", "default", "package", "endpackage",
}

TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<number>(?:\d[\d_]*)?\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+
              | '[01xXzZ](?![\w'])
              | \d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_$][\w$]*)
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|==\?|!=\?|<->|\|->|\|=>|->|<<|>>|<=|>=
           |==|!=|&&|\|\||~&|~\||~\^|\^~|\+:|-:|::|\*\*|\+\+|--|\+=|-=|'\{
           |[-+*/%<>=!~&|^?:;,.#@'(){}\[\]])
""", re.VERBOSE)


class Token:
    def __init__(self, kind, text, start):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)


def tokenize(text):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN_RE.match(text, position)
        if not match:
            return None
        if match.lastgroup != "space":
            tokens.append(Token(match.lastgroup, match.group(), position))
        position = match.end()
    return tokens


def balanced(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def strip_comment(line):
    tokens_text = line
    index = tokens_text.find("//")
    while index >= 0:
        if tokens_text[:index].count('"') % 2 == 0:
            return tokens_text[:index]
        index = tokens_text.find("//", index + 2)
    return tokens_text


def operand_end(token):
    return token is not None and (token.kind in ("ident", "number")
                                  or token.text in (")", "]", "}"))


def range_bracket_tokens(tokens):
    """Indices of tokens inside a [a:b], [a+:b] or [a-:b] select."""
    inside = set()
    stack = []
    for index, token in enumerate(tokens):
        if token.text == "[":
            stack.append((index, False))
        elif token.text in (":", "+:", "-:") and stack:
            stack[-1] = (stack[-1][0], True)
        elif token.text == "]" and stack:
            begin, is_range = stack.pop()
            if is_range:
                inside.update(range(begin, index + 1))
    return inside


def number_value(text):
    match = re.fullmatch(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        width = int(match.group(1).replace("_", "")) if match.group(1) else None
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
        return width, base, int(match.group(4).replace("_", ""), base), match
    if re.fullmatch(r"\d[\d_]*", text):
        return None, 10, int(text.replace("_", "")), None
    return None


def format_number(width, base, value, match):
    if match is None:
        return str(value)
    body = {2: format(value, "b"), 8: format(value, "o"), 10: str(value),
            16: format(value, "x")}[base]
    return f"{match.group(1) or ''}'{match.group(2)}{match.group(3)}{body}"


def off_by_one(text):
    parsed = number_value(text)
    if parsed is None:
        return None
    width, base, value, match = parsed
    if width == 1:
        return None
    if width is None or value + 1 < (1 << width):
        value += 1
    else:
        value -= 1
    return format_number(width, base, value, match)


def splice(text, start, end, replacement):
    return text[:start] + replacement + text[end:]


def invert_condition(text, start, end):
    """Add or remove a leading ! on the condition text[start:end]."""
    condition = text[start:end].strip()
    offset = start + text[start:end].index(condition)
    inner = condition[1:].strip() if condition.startswith("!") else None
    if inner is not None and not condition.startswith("!=") and (
            re.fullmatch(r"[\w$.]+(\s*\[[^\]]*\])*", inner)
            or (inner.startswith("(") and inner.endswith(")") and balanced(inner[1:-1]))):
        return splice(text, offset, offset + len(condition), inner)
    return splice(text, offset, offset + len(condition), f"!({condition})")


def mutate_span(text, start, end, condition_span=None):
    """First operator of the fixed list that applies to text[start:end]."""
    tokens = tokenize(text[start:end])
    if tokens is None:
        return None
    for token in tokens:
        token.start += start
        token.end += start
    ranges = range_bracket_tokens(tokens)
    usable = [index for index in range(len(tokens)) if index not in ranges]

    def previous(index):
        return tokens[index - 1] if index > 0 else None

    def following(index):
        return tokens[index + 1] if index + 1 < len(tokens) else None

    # Relational flip
    flips = {"<": "<=", "<=": "<", ">": ">=", ">=": ">", "==": "!=", "!=": "=="}
    for index in usable:
        token = tokens[index]
        if token.text in flips and operand_end(previous(index)):
            return "relational", splice(text, token.start, token.end, flips[token.text])

    # Logical swap
    for index in usable:
        token = tokens[index]
        if token.text in ("&&", "||"):
            swapped = "||" if token.text == "&&" else "&&"
            return "logical", splice(text, token.start, token.end, swapped)

    # Condition inversion
    if condition_span is not None:
        return "inversion", invert_condition(text, *condition_span)
    for index in usable:
        token = tokens[index]
        if token.text == "!":
            return "inversion", splice(text, token.start, token.end, "")

    # Constant off by one, except width casts, replication counts and 1-bit literals
    for index in usable:
        token = tokens[index]
        if token.kind != "number":
            continue
        after = following(index)
        if after is not None and after.text in ("'", "{"):
            continue
        if after is not None and after.text == "'{":
            continue
        replacement = off_by_one(token.text)
        if replacement is not None:
            return "constant", splice(text, token.start, token.end, replacement)

    # Bit constant flip
    for index in usable:
        token = tokens[index]
        if token.kind == "number" and re.fullmatch(r"1'[bB][01]", token.text):
            flipped = token.text[:-1] + ("1" if token.text[-1] == "0" else "0")
            return "bit", splice(text, token.start, token.end, flipped)

    # Operator swap on binary operators
    swaps = {"+": "-", "-": "+", "&": "|", "|": "&", "^": "&"}
    for index in usable:
        token = tokens[index]
        if token.text in swaps and operand_end(previous(index)):
            return "arith", splice(text, token.start, token.end, swaps[token.text])
    return None


def top_level_question(tokens):
    depth = 0
    for token in tokens:
        if token.text in ("(", "[", "{", "'{"):
            depth += 1
        elif token.text in (")", "]", "}"):
            depth -= 1
        elif token.text == "?" and depth == 0:
            return token
    return None


def name_words(lhs):
    names = re.sub(r"\[[^\]]*\]", "", lhs)
    words = set()
    for name in re.findall(r"[A-Za-z_]\w*", names):
        words.update(part.lower() for part in name.split("_") if part)
    return words


ASSIGN_RE = re.compile(
    r"^(?P<assign>assign\s+)?(?P<lhs>\{[^}]*\}|[A-Za-z_]\w*(?:\s*\[[^\]]*\])*"
    r"(?:\.\w+(?:\s*\[[^\]]*\])*)*)\s*(?P<op><=|=)(?!=)\s*(?P<rhs>.*);$")
IF_RE = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\(")
CASE_RE = re.compile(r"^(?:unique\s+|priority\s+|unique0\s+)?case[zx]?\s*\(")
LABEL_RE = re.compile(r"^(?P<label>[\w']+(?:\s*,\s*[\w']+)*)\s*:\s*(?P<rest>.*)$")


def paren_close(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def statement_mutation(text, start):
    """Mutate the assignment or return statement that begins at text[start:]."""
    statement = text[start:]
    match = ASSIGN_RE.match(statement)
    if match:
        rhs_start = start + match.start("rhs")
        rhs_end = start + match.end("rhs")
        if not balanced(match.group("rhs")):
            return None
        rhs_tokens = tokenize(match.group("rhs"))
        if rhs_tokens is None:
            return None
        question = top_level_question(rhs_tokens)
        words = name_words(match.group("lhs"))
        handshake = any(word.endswith(("valid", "ready")) for word in words)
        kind = "control" if handshake or words & CONTROL_WORDS else "datapath"
        result = mutate_span(text, rhs_start, rhs_end)
        if result and question is not None and result[0] not in ("relational", "logical"):
            # A ternary condition is inverted ahead of constants and operators
            result = ("inversion",
                      invert_condition(text, rhs_start, rhs_start + question.start))
        elif result is None and question is not None:
            result = ("inversion",
                      invert_condition(text, rhs_start, rhs_start + question.start))
        return (kind,) + result if result else None
    match = re.match(r"^return\s+(?P<value>.*);$", statement)
    if match and balanced(match.group("value")):
        result = mutate_span(text, start + match.start("value"), start + match.end("value"))
        return ("datapath",) + result if result else None
    return None


def candidate(text, in_case_items):
    """(class, operator, new text) of one stripped logic line, or None."""
    if IF_RE.match(text):
        open_index = text.index("(")
        close_index = paren_close(text, open_index)
        if close_index is None:
            return None
        condition = text[open_index + 1:close_index]
        if re.fullmatch(r"\s*!\s*rst_ni\s*", condition):
            return None
        result = mutate_span(text, open_index + 1, close_index,
                             condition_span=(open_index + 1, close_index))
        return ("control",) + result if result else None
    if CASE_RE.match(text):
        open_index = text.index("(")
        close_index = paren_close(text, open_index)
        if close_index is None:
            return None
        result = mutate_span(text, open_index + 1, close_index)
        return ("control",) + result if result else None
    if in_case_items:
        match = LABEL_RE.match(text)
        if match and match.group("label") != "default":
            result = mutate_span(text, match.start("label"), match.end("label"))
            if result:
                return ("control",) + result
            rest = match.group("rest")
            if rest and rest != "begin":
                return statement_mutation(text, match.start("rest"))
            return None
        if match and match.group("label") == "default":
            rest = match.group("rest")
            if rest and rest != "begin":
                return statement_mutation(text, match.start("rest"))
            return None
    first = re.match(r"[`\w$]+", text)
    if first is None and not text.startswith("{"):
        return None
    if first is not None and (first.group() in SKIP_KEYWORDS or first.group().startswith("`")):
        if first.group() != "assign":
            return None
    return statement_mutation(text, 0)


def logic_lines(source):
    """Yield (line number, stripped text, in case items) for candidate lines."""
    case_depths = []
    depth = 0
    macro_depth = 0
    checker_open = False
    typedef_open = 0
    header_open = False
    for number, raw in enumerate(source.splitlines(), start=1):
        text = strip_comment(raw).strip()
        if not text:
            continue

        # Skip checker code, macro calls, type bodies and the module header
        if checker_open:
            checker_open = not text.startswith("`endif")
            continue
        if re.match(r"^`ifndef\s+(CB_ASSERT_OFF|SYNTHESIS)\b", text):
            checker_open = True
            continue
        if macro_depth > 0:
            macro_depth += text.count("(") - text.count(")")
            continue
        if text.startswith("`"):
            macro_depth = text.count("(") - text.count(")")
            continue
        if typedef_open:
            typedef_open += text.count("{") - text.count("}")
            continue
        if re.match(r"^typedef\b", text):
            typedef_open = text.count("{") - text.count("}")
            continue
        if re.match(r"^module\b", text):
            header_open = True
        if header_open:
            if text.endswith(");"):
                header_open = False
            continue

        in_items = bool(case_depths) and case_depths[-1] == depth
        yield number, text, in_items

        # Track begin/end nesting and open case blocks
        if CASE_RE.match(text):
            case_depths.append(depth)
        words = re.findall(r"\b(begin|end|endcase|fork|join)\b", text)
        for word in words:
            if word in ("begin", "fork"):
                depth += 1
            elif word in ("end", "join"):
                depth -= 1
            elif word == "endcase" and case_depths:
                case_depths.pop()


def unit_of(path):
    stem = Path(path).stem
    for unit in sorted(UNIT_TESTS, key=len, reverse=True):
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return stem


def test_of(path):
    return FILE_TESTS.get(path, UNIT_TESTS.get(unit_of(path)))


def read_table(path=TABLE):
    rows = []
    if not path.exists():
        return rows
    lines = path.read_text().splitlines()
    header = lines[0].split("\t")
    if tuple(header) != COLUMNS:
        sys.exit(f"mutants: {path} has an unexpected header")
    for line in lines[1:]:
        if not line.strip():
            continue
        fields = line.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows, path=TABLE):
    path.parent.mkdir(parents=True, exist_ok=True)
    text = "\t".join(COLUMNS) + "\n"
    for row in rows:
        text += "\t".join(str(row.get(column, "")) for column in COLUMNS) + "\n"
    path.write_text(text)


def git_text(path, revision):
    if revision is None:
        return (REPO / path).read_text()
    return subprocess.run(["git", "show", f"{revision}:{path}"], cwd=REPO, check=True,
                          capture_output=True, text=True).stdout


def export_rtl(destination, revision):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    if revision is None:
        shutil.copytree(REPO / "rtl", destination / "rtl")
        return
    archive = subprocess.run(["git", "archive", revision, "rtl"], cwd=REPO, check=True,
                             capture_output=True).stdout
    subprocess.run(["tar", "-x", "-C", str(destination)], input=archive, check=True)


def builds(rtl_root):
    """True when the RTL under rtl_root compiles in slang for every shipped build."""
    for params in BUILD_CHECKS:
        command = ["slang", "--quiet", "--top", "cb_top", "--top", "cb_dec", *params,
                   "-F", str(rtl_root / "cb_sim.f"), str(rtl_root / "core" / "cb_dec.sv")]
        if subprocess.run(command, capture_output=True).returncode != 0:
            return False
    return True


def random_source(seed, path, size=1 << 20):
    """Deterministic byte stream for shuf, from SHA-256 in counter mode."""
    with open(path, "wb") as stream:
        for counter in range(size // 32):
            stream.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())


def apply_mutation(source, line, old, new):
    lines = source.splitlines(keepends=True)
    text = lines[line - 1]
    indent = text[:len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    comment = text.rstrip("\n")[len(indent) + len(strip_comment(text.rstrip("\n")[len(indent):]).rstrip()):]
    lines[line - 1] = indent + new + comment + ending
    return "".join(lines)


def locate(source, line, old):
    """Line number of the old text, nearest the drawn line, or None when gone."""
    lines = [strip_comment(text).strip() for text in source.splitlines()]
    if 0 < line <= len(lines) and lines[line - 1] == old:
        return line
    matches = [index + 1 for index, text in enumerate(lines) if text == old]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - line))


def added_lines(path, since, revision):
    """Line numbers of path that are new or changed since the given revision"""
    command = ["git", "diff", "-U0", since] + ([revision] if revision else []) + ["--", path]
    diff = subprocess.run(command, cwd=REPO, check=True, capture_output=True, text=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(start, start + count))
    return numbers


def command_draw(args):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    wanted = {"control": args.control, "datapath": args.datapath}
    for row in rows:
        if row["class"] in wanted:
            wanted[row["class"]] -= 1
    if wanted["control"] <= 0 and wanted["datapath"] <= 0:
        print("mutants: table already holds the requested rows")
        return 0

    # Collect candidate lines from the committed RTL
    revision = None if args.worktree else "HEAD"
    paths = set(args.paths.split()) if args.paths else None
    candidates = {}
    for folder in UNIT_DIRS:
        for path in sorted((REPO / folder).glob("*.sv")):
            relative = str(path.relative_to(REPO))
            if paths is not None and relative not in paths:
                continue
            source = git_text(relative, revision)
            fresh = added_lines(relative, args.since, revision) if args.since else None
            for number, text, in_items in logic_lines(source):
                if fresh is not None and number not in fresh:
                    continue
                result = candidate(text, in_items)
                if result is None or (relative, text) in taken:
                    continue
                kind, operator, new = result
                if new == text:
                    continue
                candidates[f"{relative}:{number}"] = (relative, number, text, kind, operator, new)
    counts = {kind: sum(1 for item in candidates.values() if item[3] == kind)
              for kind in ("control", "datapath")}
    print(f"mutants: {len(candidates)} candidate lines "
          f"({counts['control']} control, {counts['datapath']} datapath)")

    # Shuffle once with a seeded stream
    WORK.mkdir(parents=True, exist_ok=True)
    source_path = WORK / f"random_source_{args.seed}"
    random_source(args.seed, source_path)
    order = subprocess.run(["shuf", f"--random-source={source_path}"],
                           input="\n".join(sorted(candidates)) + "\n",
                           capture_output=True, text=True, check=True).stdout.split()

    # Take lines in shuffled order until both classes are full
    check_root = WORK / "draw"
    export_rtl(check_root, revision)
    next_id = max([int(row["id"][1:]) for row in rows] or [0]) + 1
    for key in order:
        relative, number, text, kind, operator, new = candidates[key]
        if wanted[kind] <= 0:
            continue
        target = check_root / relative
        original = target.read_text()
        target.write_text(apply_mutation(original, number, text, new))
        compiles = builds(check_root / "rtl")
        target.write_text(original)
        if not compiles:
            print(f"mutants: {key} {operator} does not compile, next line")
            continue
        row = {"id": f"m{next_id:02d}", "file": relative, "line": number,
               "unit": unit_of(relative), "class": kind, "operator": operator,
               "old": text, "new": new, "test": test_of(relative), "status": "",
               "waiver": ""}
        rows.append(row)
        print(f"mutants: {row['id']} {key} {kind} {operator}")
        next_id += 1
        wanted[kind] -= 1
        if wanted["control"] <= 0 and wanted["datapath"] <= 0:
            break
    write_table(rows)
    if wanted["control"] > 0 or wanted["datapath"] > 0:
        print(f"mutants: too few candidate lines, {wanted} still missing")
        return 1
    print(f"mutants: wrote {TABLE.relative_to(REPO)} with {len(rows)} rows")
    return 0


# A failed compile of the test's own model is no kill
BUILD_ERROR_RE = re.compile(r"internal compiler error|: fatal error: |\.(?:c|cc|cpp|h):\d+:\d+: error: "
                            r"|verilated\.mk:\d+: .*\] Error \d+|collect2: error", re.MULTILINE)


def run_make(target, rtl_root, log_path, timeout):
    command = ["make", "--no-print-directory", f"RTL_ROOT={rtl_root}",
               f"BUILD_DIR={WORK.relative_to(REPO) / 'work'}", target]
    # Run a make of its own, not a part of the calling make's job server
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    started = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=REPO, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True,
                                   env=environment)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - started


def run_row(row, timeout):
    folder = WORK / row["id"]
    export_rtl(folder, None)
    target = folder / row["file"]
    source = target.read_text()
    line = locate(source, int(row["line"]), row["old"])
    if line is None:
        return "gone", 0.0, None
    target.write_text(apply_mutation(source, line, row["old"], row["new"]))
    if not builds(folder / "rtl"):
        return "no-build", 0.0, line
    code, seconds = run_make(row["test"], folder / "rtl", folder / "test.log", timeout)
    if code is None:
        return "timeout", seconds, line
    if code != 0 and BUILD_ERROR_RE.search((folder / "test.log").read_text(errors="replace")):
        return "build-error", seconds, line
    return ("survived" if code == 0 else "killed"), seconds, line


def command_run(args):
    rows = read_table()
    if not rows:
        print("mutants: the table is empty")
        return 1
    units = set(args.units.split()) if args.units else None
    selected = [row for row in rows if (units is None or row["unit"] in units)
                and (not args.ids or row["id"] in args.ids.split())]
    skipped = [row for row in rows if row not in selected]
    WORK.mkdir(parents=True, exist_ok=True)

    # Run each test once on an unchanged copy, which also builds its inputs, and the rows of
    # each test once its baseline is done. The baselines run one at a time, because two
    # tests can share an input that the first of them writes, and the tests with the most
    # rows go first. The free workers take the rows whose test ran longest first, so that
    # the long rows do not end the run.
    baseline = {}
    base_root = WORK / "base"
    export_rtl(base_root, None)
    targets = sorted({row["test"] for row in selected},
                     key=lambda target: (-sum(row["test"] == target for row in selected), target))
    waiting = list(selected)
    results = {}

    def run_baseline(target):
        code, seconds = run_make(target, base_root / "rtl", WORK / f"base_{target}.log",
                                 args.baseline_timeout)
        return code == 0, seconds

    def one(row):
        passed, seconds = baseline[row["test"]]
        if not passed:
            return "baseline-failed", 0.0, None
        timeout = max(args.min_timeout, args.timeout_factor * seconds)
        return run_row(row, timeout)

    # Pick the ready row of the longest test whose test is not running. Two runs of one test
    # would rewrite the same files in the shared build folder, so a row waits for its test.
    def next_row(running_tests):
        ready = [row for row in waiting
                 if row["test"] in baseline and row["test"] not in running_tests]
        if not ready:
            return None
        ready.sort(key=lambda row: -baseline[row["test"]][1])
        waiting.remove(ready[0])
        return ready[0]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        running = {}
        while targets or waiting or running:
            baseline_running = any(kind == "baseline" for kind, _ in running.values())
            while len(running) < args.jobs:
                if targets and not baseline_running:
                    target = targets.pop(0)
                    print(f"mutants: baseline {target}", flush=True)
                    running[pool.submit(run_baseline, target)] = ("baseline", target)
                    baseline_running = True
                    continue
                row = next_row({item["test"] for kind, item in running.values() if kind == "row"})
                if row is None:
                    break
                running[pool.submit(one, row)] = ("row", row)
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = running.pop(future)
                if kind == "baseline":
                    passed, seconds = future.result()
                    baseline[item] = (passed, seconds)
                    state = "passed" if passed else "FAILED"
                    print(f"mutants: baseline {item} {state} in {seconds:.1f} s", flush=True)
                    continue
                status, seconds, line = future.result()
                results[item["id"]] = status
                place = f"{item['file']}:{line or item['line']}"
                print(f"mutants: {item['id']} {place} {item['test']} {status} ({seconds:.1f} s)",
                      flush=True)

    # Store the results and print the table
    with open(RESULTS, "w") as stream:
        stream.write("id\tstatus\n")
        for row in selected:
            stream.write(f"{row['id']}\t{results[row['id']]}\n")
    if args.write_table:
        kept = []
        for row in rows:
            status = results.get(row["id"])
            if status in ("gone", "no-build"):
                print(f"mutants: {row['id']} leaves the table ({status})")
                continue
            if status is not None:
                row["status"] = status
            kept.append(row)
        write_table(kept)
    print_table(rows, results, skipped)
    return 0


def print_table(rows, results, skipped):
    print()
    print(f"{'id':4} {'unit':10} {'class':8} {'operator':10} {'test':22} {'status':15} line")
    for row in rows:
        status = results.get(row["id"])
        if status is None:
            status = "not in CI" if row in skipped else "not run"
        if row["waiver"] and not row["waiver"].startswith("redrawn:") and status != "killed":
            status += "*"
        print(f"{row['id']:4} {row['unit']:10} {row['class']:8} {row['operator']:10} "
              f"{row['test']:22} {status:15} {row['file']}:{row['line']}")
        print(f"     - {row['old']}")
        print(f"     + {row['new']}")
    if any(row["waiver"] and not row["waiver"].startswith("redrawn:") for row in rows):
        print("* waived or proved equivalent, see the table")


def read_controls():
    lines = CONTROLS.read_text().splitlines()
    if tuple(lines[0].split("\t")) != CONTROL_COLUMNS:
        sys.exit(f"mutants: {CONTROLS} has an unexpected header")
    return {fields[0]: dict(zip(CONTROL_COLUMNS, fields))
            for fields in (line.split("\t") for line in lines[1:] if line.strip())}


def miter_config(template, mutant):
    """The .sby text of template with its files made absolute and the mutant added."""
    text = []
    section = None
    for line in template.read_text().splitlines():
        if line.startswith("["):
            section = line.strip()
        elif section == "[files]" and line.strip():
            line = str((template.parent / line.strip()).resolve())
        text.append(line)
    if section != "[files]":
        sys.exit(f"mutants: {template} must end with its [files] section")
    text.append(f"{mutant.name} {mutant}")
    return "\n".join(text) + "\n"


def miter_tasks(template):
    """Task names of an .sby file, in file order."""
    names = []
    section = None
    for line in template.read_text().splitlines():
        if line.startswith("["):
            section = line.strip()
        elif section == "[tasks]" and line.split():
            names.append(line.split()[0])
    return names


def run_sby(folder, config, task, timeout):
    """Status word of one sby task (PASS, FAIL, ERROR, UNKNOWN or TIMEOUT) and its log."""
    command = ["sby", "-f", "-d", str(folder / task), config.name, task]
    with open(folder / f"{task}.log", "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", (folder / f"{task}.log").read_text()
    status_file = folder / task / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    return status, (folder / f"{task}.log").read_text()


def prove_with_miter(row, module, template, args):
    """Prove a row equivalent, or show that the miter catches its control change."""
    change = row
    task = "prove"
    if args.control:
        controls = read_controls()
        if row["id"] not in controls:
            print(f"mutants: no control for {row['id']} in {CONTROLS.relative_to(REPO)}")
            return 1
        change = controls[row["id"]]
        task = "control"
    folder = WORK / f"{task}_{row['id']}"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    # Apply the change to a copy of the module and rename it for the miter
    source = (REPO / change["file"]).read_text()
    line = locate(source, int(change["line"]), change["old"])
    if line is None:
        print(f"mutants: {row['id']} {task} line is gone from {change['file']}")
        return 1
    changed = apply_mutation(source, line, change["old"], change["new"])
    changed, count = re.subn(rf"^module\s+{module}\b", f"module {module}_mutant", changed,
                             count=1, flags=re.MULTILINE)
    if count != 1:
        print(f"mutants: no module {module} in {change['file']}")
        return 1
    mutant = folder / f"{module}_mutant.sv"
    mutant.write_text(changed)
    config = folder / template.name
    config.write_text(miter_config(template, mutant))

    # Run the miter's tasks for this change, one build after the other
    tasks = [name for name in miter_tasks(template) if name.startswith(task)]
    if not tasks:
        print(f"mutants: {template.relative_to(REPO)} has no {task} task")
        return 1
    print(f"mutants: {task} {row['id']}, {change['file']}:{line} against the original "
          f"in the miter {template.relative_to(REPO)}", flush=True)
    print(f"     - {change['old']}")
    print(f"     + {change['new']}", flush=True)
    failures = 0
    for name in tasks:
        print(f"mutants: {row['id']} {name} started", flush=True)
        started = time.monotonic()
        status, log = run_sby(folder, config, name, args.timeout)
        seconds = time.monotonic() - started
        for text in log.splitlines():
            if "summary:" in text and "Elapsed" not in text:
                print("  " + text.split("summary:", 1)[1].strip())
        where = (folder / name).relative_to(REPO)
        if task == "prove":
            verdict = {"PASS": "equivalent",
                       "FAIL": "NOT equivalent"}.get(status, f"undecided ({status})")
            failures += status != "PASS"
        else:
            verdict = {"FAIL": "difference found",
                       "PASS": "NOT caught"}.get(status, f"undecided ({status})")
            failures += status != "FAIL"
        print(f"mutants: {row['id']} {name} {verdict} in {seconds:.0f} s, log in {where}",
              flush=True)
    return 1 if failures else 0


def command_prove(args):
    rows = {row["id"]: row for row in read_table()}
    if args.id not in rows:
        print(f"mutants: no row {args.id}")
        return 1
    row = rows[args.id]
    module = Path(row["file"]).stem
    # Rows with a control in controls.tsv are proved in their module's miter
    template = MITER_DIR / f"{module}.sby"
    if template.exists() and args.id in read_controls():
        if shutil.which("sby") is None:
            print("mutants: sby not found on PATH")
            return 1
        return prove_with_miter(row, module, template, args)
    if args.control:
        print(f"mutants: {row['id']} has no miter control in {CONTROLS.relative_to(REPO)}")
        return 1

    # Other modules are compared whole by eqy
    folder = WORK / f"prove_{row['id']}"
    export_rtl(folder / "gate", None)
    gold = REPO / "rtl"
    gate = folder / "gate" / "rtl"
    target = folder / "gate" / row["file"]
    source = target.read_text()
    line = locate(source, int(row["line"]), row["old"])
    if line is None:
        print(f"mutants: {row['id']} line is gone")
        return 1
    target.write_text(apply_mutation(source, line, row["old"], row["new"]))

    # Compare the mutated module with the original, partition by partition
    # The RAM wrappers instantiate the macros, whose models are not in the file list
    macro_models = " ".join(str(path) for path in sorted((gold / "macro_models").glob("*.sv")))
    sections = []
    for name, root in (("gold", gold), ("gate", gate)):
        sections.append(f"[{name}]\n"
                        f"read_slang -D SYNTHESIS --unroll-limit=1000000 --top {module} -F {root}/cb.f "
                        f"{macro_models}\n"
                        f"prep -top {module}\nmemory_map\n")
    sections.append(f"[strategy sby]\nuse sby\ndepth {args.depth}\nengine smtbmc bitwuzla\n")
    config = folder / f"{row['id']}.eqy"
    config.write_text("\n".join(sections))
    print(f"mutants: proving {row['id']} ({module}) equivalent with eqy, log in "
          f"{(folder / row['id']).relative_to(REPO)}", flush=True)
    started = time.monotonic()
    with open(folder / "eqy.log", "w") as log:
        process = subprocess.Popen(["eqy", "-j", str(args.jobs), "-f", config.name], cwd=folder,
                                   stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.monotonic() - started
    verdict = {0: "equivalent", None: "undecided (TIMEOUT)"}.get(code, "not proved equivalent")
    print(f"mutants: {row['id']} {verdict} in {seconds:.0f} s")
    return 0 if code == 0 else 1


def command_check(args):
    rows = read_table()
    units = set(args.units.split())
    if not RESULTS.exists():
        print(f"mutants: no results in {RESULTS.relative_to(REPO)}, run first")
        return 1
    results = {}
    for line in RESULTS.read_text().splitlines()[1:]:
        identifier, status = line.split("\t")
        results[identifier] = status
    # A survivor listed in the README's known issues is neither a waiver nor a failure. A
    # redrawn row's note only says why its text changed, so it excuses no survivor.
    waivers = [row for row in rows if row["waiver"] and not row["waiver"].startswith(
        ("equivalent:", "known issue:", "redrawn:"))]
    failures = 0
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} rows waived, at most 2 allowed")
        failures += 1
    killed = 0
    for row in rows:
        if row["unit"] not in units:
            continue
        status = results.get(row["id"])
        if status == "killed":
            killed += 1
        elif status is None:
            print(f"mutants: {row['id']} ({row['unit']}) was not run")
            failures += 1
        elif not row["waiver"] or row["waiver"].startswith("redrawn:"):
            print(f"mutants: {row['id']} ({row['unit']}) {status} without a waiver")
            failures += 1
        elif row["waiver"].startswith("known issue:"):
            print(f"mutants: {row['id']} ({row['unit']}) {status}, listed as a known issue")
    print(f"mutants: {killed} killed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="Draw, run and check one-line RTL mutants.")
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", help="add rows to the table until both classes are full")
    draw.add_argument("--seed", type=int, default=1)
    draw.add_argument("--control", type=int, default=15)
    draw.add_argument("--datapath", type=int, default=15)
    draw.add_argument("--worktree", action="store_true",
                      help="draw from the work tree instead of the last commit")
    draw.add_argument("--paths", help="draw only from these RTL files (space separated)")
    draw.add_argument("--since", help="draw only lines new or changed since this revision")

    run = commands.add_parser("run", help="apply each row to a copy and run its test")
    run.add_argument("--units", help="run only rows of these units (space separated)")
    run.add_argument("--ids", help="run only these rows (space separated)")
    run.add_argument("--jobs", type=int, default=2)
    run.add_argument("--min-timeout", type=float, default=60.0)
    run.add_argument("--timeout-factor", type=float, default=10.0)
    run.add_argument("--baseline-timeout", type=float, default=600.0)
    run.add_argument("--write-table", action="store_true",
                     help="store the status in the table and drop rows that are gone")

    prove = commands.add_parser("prove", help="prove a row equivalent to the original, in its "
                                "module's miter where there is one and with eqy otherwise")
    prove.add_argument("id")
    prove.add_argument("--control", action="store_true",
                       help="run the miter on the row's control change, which it must catch")
    prove.add_argument("--timeout", type=float, default=1200.0,
                       help="seconds before a miter or eqy run is stopped and fails")
    prove.add_argument("--depth", type=int, default=2)
    prove.add_argument("--jobs", type=int, default=os.cpu_count() or 2)

    check = commands.add_parser("check", help="fail on a survivor without a waiver")
    check.add_argument("--units", required=True, help="units whose rows are in CI")

    args = parser.parse_args()
    handlers = {"draw": command_draw, "run": command_run, "prove": command_prove,
                "check": command_check}
    handler = handlers[args.command]
    return handler(args)


if __name__ == "__main__":
    sys.exit(main())
