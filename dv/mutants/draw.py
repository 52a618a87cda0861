#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to mutants.tsv.

Lines are drawn once per unit with shuf, whose random source is a fixed byte
stream derived from the unit name, so a draw can be repeated exactly. Each
drawn line gets the first operator of OPERATORS that applies to it.

A later draw for a unit that already has rows (--since) takes only the lines that
changed in the unit since the given commit, read as they stand at --at (HEAD by
default), with its own random source, and appends its rows after a comment that
names the unit and the commit.

A line counts as control when it holds a condition (if, case, a ternary) or
assigns a signal whose name contains one of CONTROL_WORDS; every other line
counts as datapath. Half of a unit's rows (rounded up) are control.
"""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

CONTROL_WORDS = (
    "valid", "ready", "state", "enable", "busy", "full", "empty", "count", "pointer", "ptr",
    "credit", "last", "first", "start", "done", "grant", "request", "req", "ack", "stall",
    "flush", "error", "pending", "hold", "select", "sel", "level", "head", "tail",
)

SKIP_STARTS = (
    "module", "endmodule", "input", "output", "inout", "parameter", "localparam", "typedef",
    "import", "export", "package", "endpackage", "interface", "endinterface", "modport",
    "logic", "wire", "reg", "bit", "int", "genvar", "function", "endfunction", "task", "endtask",
    "assert", "assume", "cover", "property", "endproperty", "sequence", "endsequence", "bind",
    "`", "always", "initial", "generate", "endgenerate", "begin", "end", "default:", "for ",
)

LITERAL = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
CONDITION = re.compile(r"\bif\s*\(")


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def assignment_split(code):
    """Position after the first assignment operator outside parentheses, or 0."""
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and index > 0:
            before = code[index - 1]
            after = code[index + 1] if index + 1 < len(code) else ""
            if after == "=" or before in "=!>":
                continue
            return index + 1
    return 0


def regions(code):
    """Spans an operator may change: an if or case condition, and the right-hand side."""
    spans = []
    match = re.search(r"\b(if|case)\s*\(", code)
    if match:
        depth, index = 1, match.end()
        while index < len(code) and depth:
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            index += 1
        spans.append((match.end(), index - 1))
    start = assignment_split(code)
    if start:
        stop = code.find(";", start)
        spans.append((start, stop if stop >= 0 else len(code)))
    return spans


def target_name(code):
    start = assignment_split(code)
    match = re.search(r"([A-Za-z_]\w*)(?:\s*\[[^\]]*\])*\s*<?=$", code[:start])
    return match.group(1) if start and match else ""


def is_control(code):
    if CONDITION.search(code) or re.search(r"\bcase\b", code) or "?" in code:
        return True
    name = target_name(code).lower()
    return any(word in name for word in CONTROL_WORDS)


def flip_literal(match):
    width, base, digits = match.group(1), match.group(2), match.group(3).replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
    return f"{width}'{base}{text}"


def replace_in(code, spans, pattern, replacement):
    for match in re.finditer(pattern, code):
        if any(low <= match.start() and match.end() <= high for low, high in spans):
            new = match.expand(replacement) if isinstance(replacement, str) else replacement(match)
            return code[:match.start()] + new + code[match.end():]
    return None


def negate_condition(code):
    match = CONDITION.search(code)
    if not match:
        return None
    depth, index = 1, match.end()
    while index < len(code) and depth:
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        index += 1
    if depth:
        return None
    inner = code[match.end():index - 1]
    return code[:match.end()] + "!(" + inner + ")" + code[index - 1:]


# Fixed operator list, in the order they are tried
OPERATORS = [
    ("eq_to_ne", lambda c, s: replace_in(c, s, r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", lambda c, s: replace_in(c, s, r"!=(?!=)", "==")),
    ("lt_to_le", lambda c, s: replace_in(c, s, r"(?<![<\-])<(?![<=])", "<=")),
    ("gt_to_ge", lambda c, s: replace_in(c, s, r"(?<![>\-])>(?![>=])", ">=")),
    ("le_to_lt", lambda c, s: replace_in(c, s, r"(?<![<>=!])<=", "<")),
    ("ge_to_gt", lambda c, s: replace_in(c, s, r"(?<![<>=!])>=", ">")),
    ("and_to_or", lambda c, s: replace_in(c, s, r"&&", "||")),
    ("or_to_and", lambda c, s: replace_in(c, s, r"\|\|", "&&")),
    ("add_to_sub", lambda c, s: replace_in(c, s, r"(?<=[\w\)\]\s])\+(?![+:])", "-")),
    ("sub_to_add", lambda c, s: replace_in(c, s, r"(?<=[\w\)\]\s])-(?![-:>])", "+")),
    ("bitand_to_bitor", lambda c, s: replace_in(c, s, r"(?<![&])&(?![&])", "|")),
    ("bitor_to_bitand", lambda c, s: replace_in(c, s, r"(?<![|])\|(?![|])", "&")),
    ("flip_constant_bit", lambda c, s: replace_in(c, s, LITERAL.pattern, flip_literal)),
    ("negate_condition", lambda c, s: negate_condition(c)),
]


def reset_free_clear(code, in_reset):
    """`x <= value` becomes `x <= '0` on a nonblocking assignment outside a reset branch."""
    start = assignment_split(code)
    if in_reset or not start or code[start - 2:start] != "<=":
        return None
    stop = code.find(";", start)
    stop = stop if stop >= 0 else len(code)
    value = code[start:stop].strip()
    if value in ("'0", "0", "1'b0") or not value:
        return None
    return code[:start] + " '0" + code[stop:]


def candidates(text):
    """(line number, text, class, new text) for every line an operator applies to."""
    rows = []
    in_reset = False
    for number, raw in enumerate(text.splitlines(), start=1):
        code = code_of(raw)
        stripped = code.strip()
        if re.search(r"if\s*\(\s*!\s*rst_n\s*\)", code):
            in_reset = True
        elif re.match(r"^\s*end\s+else\b|^\s*else\b", code):
            in_reset = False
        if not stripped or "\t" in raw or stripped.startswith(SKIP_STARTS) or "rst_n" in code:
            continue
        spans = regions(code)
        new = None
        for _, operator in OPERATORS:
            new = operator(code, spans)
            if new and new != code:
                break
            new = None
        if new is None:
            new = reset_free_clear(code, in_reset)
        if new is None:
            continue
        kind = "control" if is_control(code) else "datapath"
        rows.append((number, stripped, kind, new.strip()))
    return rows


def random_source(unit, folder, since=None):
    label = unit if since is None else f"{unit} since {since}"
    path = folder / f"random-{label.replace(' ', '-')}.bin"
    with path.open("wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"firth-j2k mutants {label} {block}".encode()).digest())
    return path


def git(*arguments):
    return subprocess.run(["git", "-C", str(ROOT), *arguments], capture_output=True, text=True,
                          check=True).stdout


def changed_lines(unit, since, at):
    """{file: set of line numbers at `at`} of the unit's RTL lines added or changed since `since`."""
    changed = {}
    file = None
    diff = git("diff", "-U0", "--no-color", "--no-renames", since, at, "--", f"rtl/{unit}/*.sv")
    for line in diff.splitlines():
        if line.startswith("+++ "):
            file = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and file:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, count = int(match.group(1)), int(match.group(2) or "1")
            changed.setdefault(file, set()).update(range(first, first + count))
    return changed


def read_table():
    if not TABLE.exists():
        sys.exit(f"{TABLE} is missing")
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("unit", help="unit folder under rtl/, for example csr")
    parser.add_argument("--count", type=int, required=True, help="rows to draw")
    parser.add_argument("--test", required=True, help="the test expected to catch them")
    parser.add_argument("--since", help="draw again among the lines changed since this commit")
    parser.add_argument("--at", default="HEAD", help="revision whose lines a --since draw takes")
    parser.add_argument("--scratch", type=Path, default=ROOT / "build/mutants",
                        help="folder for the random source (default: build/mutants)")
    args = parser.parse_args()

    rows = read_table()
    since = None
    if args.since:
        since = git("rev-parse", "--short=7", args.since).strip()
        marker = f"# {args.unit}: lines changed since {since}"
        if any(line.startswith(marker) for line in TABLE.read_text().splitlines()):
            sys.exit(f"{args.unit} was already drawn since {since}")
        at = git("rev-parse", "--short=7", args.at).strip()
        changed = changed_lines(args.unit, since, at)
        names = [name for name in git("ls-tree", "--name-only", at, f"rtl/{args.unit}/").split()
                 if name.endswith(".sv")]
        texts = {name: git("show", f"{at}:{name}") for name in sorted(names)}
    else:
        if any(row["unit"] == args.unit for row in rows):
            sys.exit(f"unit {args.unit} already has rows; draw again with --since")
        texts = {str(path.relative_to(ROOT)): path.read_text()
                 for path in sorted((ROOT / "rtl" / args.unit).glob("*.sv"))}
    if not texts:
        sys.exit(f"no RTL in rtl/{args.unit}")

    pool = {}
    for name, text in texts.items():
        for number, line, kind, new in candidates(text):
            pool[f"{name}:{number}"] = (line, kind, new)

    # every line of the unit (or every changed line) goes into the draw; lines without an
    # operator are passed over
    listing = []
    for name, text in texts.items():
        numbers = range(1, len(text.splitlines()) + 1)
        if since:
            numbers = [n for n in numbers if n in changed.get(name, ())]
        listing += [f"{name}:{n}" for n in numbers]

    scratch = args.scratch
    scratch.mkdir(parents=True, exist_ok=True)
    source = random_source(args.unit, scratch, since)
    shuffled = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(listing) + "\n",
                              capture_output=True, text=True, check=True).stdout.split()

    want = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    picked = []
    for key in shuffled:
        if key not in pool:
            continue
        text, kind, new = pool[key]
        if want[kind] > 0:
            want[kind] -= 1
            picked.append((key, text, kind, new))
    if any(want.values()):
        sys.exit(f"rtl/{args.unit} has too few lines for {args.count} rows (short: {want})")

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    # A dropped row keeps its number, so the highest number ever drawn is read from the text
    next_id = max([next_id] + [int(n) + 1 for n in re.findall(r"\bM(\d{3})\b", TABLE.read_text())])
    with TABLE.open("a") as table:
        if since:
            table.write(f"{marker}, as they stand at {at}\n")
        for offset, (key, text, kind, new) in enumerate(picked):
            file, line = key.rsplit(":", 1)
            table.write("\t".join([f"M{next_id + offset:03d}", args.unit, file, line, kind, text, new,
                                   args.test]) + "\n")
    print(f"added {len(picked)} rows for {args.unit}")


if __name__ == "__main__":
    main()
