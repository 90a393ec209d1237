# Mutant table, fault operators and the RTL line rules shared by draw.py and run.py.

import csv
import pathlib
import re

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "table.csv"
DROPPED = HERE / "dropped.csv"
OPERATORS = HERE / "operators.txt"
SHARES = HERE / "shares.txt"
RANDOM_SOURCE = HERE / "random_source"

TABLE_NOTE = ("# Deliberate test faults: run.py applies each one to a scratch copy of the "
              "repository, and none is ever present in the product RTL.")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]
DROPPED_COLUMNS = COLUMNS + ["reason"]
MAX_WAIVERS = 2  # the specification's limit

# LINE RULES
SKIP_FIRST_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint",
    "localparam", "parameter", "typedef", "genvar", "input", "output", "inout",
    "import", "export", "module", "endmodule", "package", "endpackage", "interface",
    "endinterface", "function", "endfunction", "task", "endtask", "struct", "enum",
    "always_ff", "always_comb", "always_latch", "always", "initial", "final",
    "generate", "endgenerate", "begin", "end", "else", "endcase", "default", "for",
    "foreach", "while", "return", "bind", "assert", "assume", "cover", "property",
    "endproperty", "sequence", "endsequence", "unique", "unique0", "priority", "case",
    "casez", "casex", "automatic", "static", "var", "const", "string", "real",
    "shortreal", "realtime", "time",
}
SKIP_WORDS = re.compile(
    r"\b(assert|assume|cover|property|sequence|rst_n|rst|gen_\w*|disable\s+iff)\b"
    r"|\$(error|fatal|warning|info|display|write|finish|stop)\b")
TYPE_DECL = re.compile(r"^\s*(\w+::)?\w+_[te]\b(\s*\[[^\]]*\])*\s+\w+")
INSTANCE = re.compile(r"^\s*(\.\w+\s*\(|\)\s*u_\w+\s*\(|\w+\s+(#\s*\(|u_\w+\s*\())")
IF_HEAD = re.compile(r"^\s*([A-Za-z_]\w*\s*:\s*)?(end\s+)?(else\s+)?if\s*\(")
OPEN_ENDINGS = (";", "begin", "end", "else", "endcase", ":", ")", "endfunction")

CONTROL_WORDS = {
    "state", "st", "fsm", "next", "valid", "vld", "ready", "rdy", "req", "ack", "gnt",
    "grant", "busy", "done", "start", "en", "enable", "stall", "hold", "fire", "flag",
    "pending", "tick", "set", "clr", "clear", "fault", "timeout", "sel", "go", "last",
    "first", "active", "armed", "run", "stop", "ok", "hit", "match", "err", "error",
    "warn", "bad", "blind", "warm", "stuck", "freeze", "overrun", "infeasible",
    "stretch", "lock", "wait", "idle", "phase", "mode", "launch", "issue", "apply",
    "applied", "update", "wr", "rd", "we", "write", "read", "irq", "force", "allow",
}
STATE_CONSTANT = re.compile(r"\s*[A-Z][A-Z0-9_]*\s*;?\s*")
FLAG_CONSTANT = re.compile(r"\s*1'b[01]\s*;?\s*")
DECISION = re.compile(r"&&|\|\||==|!=|<=|>=|(?<![<])<(?![<=])|(?<![>-])>(?![>=])|!(?!=)|\?")
ARITHMETIC = re.compile(r"[+*-]|<<|>>")


def load_operators(path=OPERATORS):
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    return [(row["name"], re.compile(row["pattern"]), row["replacement"] or "") for row in rows]


def load_shares(path=SHARES):
    shares = {}
    for line in pathlib.Path(path).read_text().splitlines():
        if line.strip():
            unit, count = line.split()
            shares[unit] = int(count)
    return shares


def read_rows(path, columns=COLUMNS):
    path = pathlib.Path(path)
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines(keepends=True)
             if not line.startswith("#")]
    rows = list(csv.DictReader(lines))
    for row in rows:
        missing = [name for name in columns if name not in row]
        if missing:
            raise SystemExit(f"{path}: missing columns {missing}")
    return rows


def append_rows(path, rows, columns=COLUMNS, note=TABLE_NOTE):
    path = pathlib.Path(path)
    fresh = not path.exists() or path.stat().st_size == 0
    with open(path, "a", newline="") as handle:
        if fresh:
            if note:
                handle.write(note + "\n")
            handle.write(",".join(columns) + "\n")
        writer = csv.DictWriter(handle, fieldnames=columns, lineterminator="\n")
        for row in rows:
            writer.writerow({name: row.get(name, "") for name in columns})


def write_rows(path, rows, columns=COLUMNS, note=TABLE_NOTE):
    pathlib.Path(path).unlink(missing_ok=True)
    append_rows(path, rows, columns, note)


# CODE AND COMMENTS
def split_comment(line, in_block):
    """Return the code part of a line, and whether a block comment is still open after it."""
    code = []
    i = 0
    in_string = False
    while i < len(line):
        pair = line[i:i + 2]
        if in_block:
            if pair == "*/":
                in_block = False
                i += 2
            else:
                i += 1
            continue
        if in_string:
            code.append(line[i])
            if line[i] == '"' and line[i - 1] != "\\":
                in_string = False
            i += 1
            continue
        if pair == "//":
            break
        if pair == "/*":
            in_block = True
            i += 2
            continue
        if line[i] == '"':
            in_string = True
        code.append(line[i])
        i += 1
    return "".join(code).rstrip(), in_block


def matching_paren(code, start):
    depth = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return None


def assignment_split(code):
    """Position just past the first assignment operator at nesting depth zero, or None."""
    depth = 0
    for i, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", i):
            return i + 2
        elif depth == 0 and char == "=" and code[i - 1:i] not in ("=", "!", "<", ">") \
                and code[i + 1:i + 2] != "=":
            return i + 1
    return None


def region_of(code, continued):
    """Span of the line that operators may change: a condition or a right-hand side."""
    head = IF_HEAD.match(code)
    if head:
        keyword = code.index("if", head.start())
        close = matching_paren(code, code.index("(", keyword))
        if close is None:
            return keyword, len(code), "if"
        return keyword, close + 1, "if"
    split = assignment_split(code)
    end = len(code) - 1 if code.endswith(";") else len(code)
    if split is not None:
        return split, end, "assign"
    if continued:
        return len(code) - len(code.lstrip()), end, "continued"
    return None


def lvalue_words(code, region):
    if region[2] != "assign":
        return set()
    target = code[:region[0]].strip().rstrip("<=").strip()
    if target.startswith("assign "):
        target = target[len("assign "):]
    name = re.match(r"[A-Za-z_]\w*(?:\.\w+)*", target.split(":")[-1].strip())
    if not name:
        return set()
    return set(name.group(0).lower().split(".")[-1].split("_"))


def strip_selects(text):
    """Text with every [...] select removed, so index arithmetic is not taken for datapath."""
    while True:
        shorter = re.sub(r"\[[^\[\]]*\]", "", text)
        if shorter == text:
            return text
        text = shorter


def classify(code, region):
    """Conditions, state, flags and decisions are control logic; arithmetic is datapath."""
    text = code[region[0]:region[1]]
    bare = strip_selects(text)
    if region[2] == "if" or re.search(r"&&|\|\|", bare):
        return "control"
    if ARITHMETIC.search(bare):
        return "data"
    if lvalue_words(code, region) & CONTROL_WORDS:
        return "control"
    if STATE_CONSTANT.fullmatch(text) or FLAG_CONSTANT.fullmatch(text) or DECISION.search(bare):
        return "control"
    return "data"


def bracket_depth(text, position):
    return text.count("[", 0, position) - text.count("]", 0, position)


def apply_operator(code, region, operator):
    name, pattern, replacement = operator
    start, end = region[0], region[1]
    text = code[start:end]
    for match in pattern.finditer(text):
        if bracket_depth(text, match.start()) != 0:
            continue
        changed = text[:match.start()] + match.expand(replacement) + text[match.end():]
        if changed != text:
            return code[:start] + changed + code[end:]
    return None


def mutate(line, code, region, operators, row_id):
    """First operator that changes the line, in list order rotated by the row number."""
    count = len(operators)
    first = (row_id - 1) % count
    for k in range(count):
        operator = operators[(first + k) % count]
        changed = apply_operator(code, region, operator)
        if changed is not None:
            return operator[0], changed + line[len(code):]
    return None


def applies(code, region, operators):
    return any(apply_operator(code, region, operator) is not None for operator in operators)


def skipped(code):
    stripped = code.strip()
    if not stripped or stripped.startswith("`"):
        return True
    first = re.match(r"[A-Za-z_]\w*", stripped)
    if first and first.group(0) in SKIP_FIRST_WORDS and not IF_HEAD.match(code):
        return True
    return bool(SKIP_WORDS.search(code) or TYPE_DECL.match(code) or INSTANCE.match(code))


def candidate_lines(path, operators):
    """Yield (line number, text, code, region, class) for every line that can take a fault."""
    in_block = False
    in_header = False
    head_skipped = False
    previous = ";"
    lines = pathlib.Path(path).read_text().splitlines()
    for number, line in enumerate(lines, start=1):
        code, in_block = split_comment(line, in_block)
        stripped = code.strip()
        if not stripped:
            continue
        if re.match(r"module\b", stripped):
            in_header = True
        continued = not previous.endswith(OPEN_ENDINGS) and not previous.startswith("`")
        previous = stripped
        if in_header:
            in_header = not stripped.endswith(");")
            continue

        # A continuation line belongs to the statement that began above it.
        if continued:
            skip = head_skipped
        else:
            skip = skipped(code)
            head_skipped = skip
        if skip:
            continue

        region = region_of(code, continued)
        if region is None or region[1] <= region[0]:
            continue
        if not applies(code, region, operators):
            continue
        yield number, line, code, region, classify(code, region)


# APPLYING A ROW
def locate(lines, row):
    """Index of the row's line: its own number if it still reads the old text, else a unique move.

    Indentation is ignored, so a line that was only reformatted is still found.
    """
    number = int(row["line"])
    old = row["old"].strip()
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number - 1
    places = [i for i, line in enumerate(lines) if line.strip() == old]
    return places[0] if len(places) == 1 else None


def apply_row(line, row):
    """The row's new text with the indentation the line has now."""
    indent = line[:len(line) - len(line.lstrip())]
    return indent + row["new"].strip()
