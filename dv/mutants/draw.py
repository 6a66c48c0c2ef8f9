#!/usr/bin/env python3
"""Draw one-line RTL faults and add them to the mutant table."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TITLE = "# Deliberate test bugs. Each row is applied to a copy of rtl/ and never to the product."
FIELDS = ["id", "unit", "file", "line", "kind", "bench", "old", "new", "waiver", "anchor"]
MAX_REACH = 20

KEYWORDS = r"(?!(return|else|assign|if|for|case|unique|priority|begin|end|default)\b)"
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|byte|genvar|localparam|parameter|typedef|input|output"
    r"|inout|import|function|task|struct|enum|union|module)\b"
    r"|^" + KEYWORDS + r"\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(,|;|=[^=])")
ASSERTION = re.compile(r"^(\w+\s*:\s*)?(assert|assume|cover|property|sequence)\b|^\w+\s*:$|^\$")
ONE_BIT = re.compile(r"^((input|output|inout)\s+)?(logic|bit|wire|reg)\s+(signed\s+)?([\w\s,]+?)\s*[;,)]?$")
CONTROL_NAME = re.compile(r"(^|_)(state|valid|ready|ptr|pointer|count|cnt|flag|en|enable|pending)(_|$)")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
GENERATE = re.compile(r"\bbegin\s*:\s*g_\w+$")


# Row anchors
#
# A row's anchor is N:HASH, where HASH is the first 12 hex digits of the
# SHA-256 of its line and the N lines either side, each stripped and joined by
# newlines. N is the least reach at which no other line of the same text in
# the file has the same hash, so a row whose text repeats can't slip onto a
# twin after an edit above it.

def window_hash(lines, index, reach):
    window = [lines[n].strip() if 0 <= n < len(lines) else "" for n in range(index - reach, index + reach + 1)]
    return hashlib.sha256("\n".join(window).encode()).hexdigest()[:12]


def make_anchor(lines, index):
    """The anchor of line index (from 0), or None where no reach up to MAX_REACH pins it."""
    twins = [n for n, line in enumerate(lines) if n != index and line.strip() == lines[index].strip()]
    for reach in range(1, MAX_REACH + 1):
        own = window_hash(lines, index, reach)
        if all(window_hash(lines, twin, reach) != own for twin in twins):
            return f"{reach}:{own}"
    return None


def check_anchor(row, lines):
    """None when the row's old text and anchor hold at its line, else why not.
    Where the anchor is found on another line, that line is named."""
    index = int(row["line"]) - 1
    anchor = (row.get("anchor") or "").strip()
    if not re.fullmatch(r"\d+:[0-9a-f]{12}", anchor):
        return "no anchor"
    reach, own = anchor.split(":")
    if index < len(lines) and lines[index].strip() == row["old"] and window_hash(lines, index, int(reach)) == own:
        return None
    found = [n + 1 for n, line in enumerate(lines) if line.strip() == row["old"]
             and window_hash(lines, n, int(reach)) == own]
    return f"anchor at line {found[0]}" if found else "anchor gone"


def masked(code):
    """Blank out bracket contents and the assignment operator, where we never mutate."""
    out, depth = list(code), 0
    for index, char in enumerate(code):
        depth += char == "["
        if depth:
            out[index] = "\0"
        depth -= char == "]"
    assign = assignment(code)
    if assign:
        out[assign[0]:assign[1]] = "\0" * (assign[1] - assign[0])
    return "".join(out)


CONSTANT = re.compile(r"^(\d*'[sS]?[bodhBODH]?[0-9a-fA-F_xXzZ]+|'[01xXzZ]|\d+|'\{[^}]*\})\s*;$")


def assignment(code):
    """Span of the first = or <= outside parentheses and brackets."""
    depth = 0
    for index, char in enumerate(code):
        depth += (char in "([{") - (char in ")]}")
        if depth or char != "=" or code[index + 1:index + 2] == "=":
            continue
        before = code[index - 1] if index else ""
        if before == "<":
            return index - 1, index + 1
        if before not in "=!>":
            return index, index + 1
    return None


def substitute(code, pattern, replace):
    match = re.search(pattern, masked(code))
    if not match:
        return None
    return code[:match.start()] + replace(match.group(0)) + code[match.end():]


def swap_ternary(code):
    assign = assignment(code)
    if not assign or not code.endswith(";"):
        return None
    start = assign[1]
    depth, marks = 0, []
    for index in range(start, len(code) - 1):
        char = code[index]
        depth += (char in "([{") - (char in ")]}")
        if depth == 0 and (char == "?" or char == ":" and "::" not in code[index - 1:index + 2]):
            marks.append(index)
    if len(marks) != 2 or code[marks[0]] != "?" or code[marks[1]] != ":":
        return None
    first, second = code[marks[0] + 1:marks[1]].strip(), code[marks[1] + 1:-1].strip()
    return f"{code[:marks[0]]}? {second} : {first};"


def invert_condition(code):
    match = CONDITION.match(code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += (code[index] == "(") - (code[index] == ")")
        if depth == 0:
            return f"{code[:match.end()]}!({code[match.end():index]}){code[index:]}"
    return None


def bump_constant(text):
    if text in ("'0", "'1"):
        return "'1" if text == "'0" else "'0"
    if "'" not in text:
        return str(int(text) + 1)
    width, rest = text.split("'")
    prefix = rest[:2] if rest[0] in "sS" else rest[:1]
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[prefix[-1].lower()]
    value = int(rest[len(prefix):].replace("_", ""), base) + 1
    if width and value >= 1 << int(width):
        value = 0
    return f"{width}'{prefix}{format(value, {2: 'b', 8: 'o', 10: 'd', 16: 'x'}[base])}"


def stuck(code, one_bit):
    assign = assignment(code)
    target = re.match(r"^(assign\s+)?(\w+)\s*$", code[:assign[0]]) if assign else None
    if not target or target.group(2) not in one_bit or not code.endswith(";"):
        return None
    right = code[assign[1]:-1].strip()
    value = "1'b1" if right in ("1'b0", "'0", "0") else "1'b0"
    return f"{code[:assign[1]]} {value};"


# Fault operators, tried in turn from operator N mod 9 for row N
OPERATORS = [
    lambda code, bits: substitute(code, r"(?<![+\-])[+\-](?![+\-:>])", lambda op: "-" if op == "+" else "+"),
    lambda code, bits: substitute(code, r"(?<![=!<>])==(?!=)|!=(?!=)", lambda op: "!=" if op == "==" else "=="),
    lambda code, bits: substitute(code, r"(?<![<>=\-])[<>]=?(?![<>=])", lambda op: op[0] if op.endswith("=") else op + "="),
    lambda code, bits: substitute(code, r"&&|\|\|", lambda op: "||" if op == "&&" else "&&"),
    lambda code, bits: invert_condition(code),
    lambda code, bits: substitute(code, r"(?<![\w'$.])(\d+'[sS]?[bodhBODH][0-9a-fA-F_]+(?![\w?])|'[01](?!\w)|\d+(?![\w'.]))", bump_constant),
    lambda code, bits: swap_ternary(code),
    lambda code, bits: substitute(code, r"~|!(?!=)", lambda op: ""),
    lambda code, bits: stuck(code, bits),
]


def candidates(path):
    """Yield (line number, code, kind, one-bit names) for every line we may mutate."""
    lines = path.read_text().splitlines()
    one_bit = set()
    for line in lines:
        code = line.split("//")[0]
        match = ONE_BIT.match(code.strip())
        if match and "[" not in code:
            one_bit.update(name.strip() for name in match.group(5).split(",") if name.strip())

    conditional, assertion_indent = [], None
    header = skip_statement = block_comment = False
    kind, previous = "datapath", ";"
    for number, line in enumerate(lines, 1):
        code = line.split("//")[0].rstrip()
        text = code.strip()
        indent = len(line) - len(line.lstrip())
        if line.strip() == "// Assertions":
            assertion_indent = indent
            continue
        if block_comment or text.startswith("/*"):
            block_comment = "*/" not in text
            continue

        # Simulation-only and synthesis-only code
        if text.startswith("`"):
            if text.startswith(("`ifdef", "`ifndef")):
                conditional.append(text.split()[1] == "SYNTHESIS")
            elif text.startswith("`endif"):
                conditional.pop()
            continue
        if not text or any(conditional):
            continue
        if assertion_indent is not None and indent < assertion_indent and not skip_statement:
            assertion_indent = None

        # Headers, declarations and assertions
        header = header or re.match(r"module\b", text) is not None
        if header or skip_statement:
            header = header and ";" not in text
            skip_statement = skip_statement and ";" not in text
            continue
        if DECLARATION.match(text) or ASSERTION.match(text):
            skip_statement = ";" not in text
            continue
        if assertion_indent is not None:
            continue

        # Control lines assign a control-named or one-bit signal, or test a condition
        if GENERATE.search(text) or re.match(r"\.[A-Z][A-Z0-9_]*\s*\(", text):
            continue
        assign = assignment(text)
        target = re.match(r"^(assign\s+)?([\w.]+)", text[:assign[0]]) if assign else None
        target = target or re.match(r"^(\.)(\w+)", text)
        if target and target.group(2).startswith("unused"):
            continue
        # Reset values: a constant on the right is almost always an equivalent mutant
        if assign and CONSTANT.match(text[assign[1]:].strip()):
            continue
        if CONDITION.match(text) or re.match(r"(unique\s+|priority\s+)?(case|for)\b", text):
            kind = "control"
        elif target:
            name = target.group(2)
            control = CONTROL_NAME.search(name.replace(".", "_")) or name in one_bit
            kind = "control" if control else "datapath"
        elif re.search(r"(;|\bbegin|\bend)$", previous):
            kind = "datapath"
        previous = text
        if any(operator(text, one_bit) for operator in OPERATORS):
            yield number, text, kind, one_bit


def added_lines(revision, name):
    """Numbers of the lines of a file that git diff against a revision shows as added."""
    result = subprocess.run(["git", "-C", str(ROOT), "diff", "--no-color", "--unified=0", revision, "--", name],
                            capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def seed_stream(seed, size=1 << 20):
    stream = tempfile.NamedTemporaryFile(prefix="mutant-seed-")
    for block in range(size // 32):
        stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    stream.flush()
    return stream


def shuffled(keys, seed):
    with seed_stream(seed) as stream:
        result = subprocess.run(["shuf", f"--random-source={stream.name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def fill_anchors(table, rows, ids):
    """Write the anchor of every row that has none, or of the rows named, and
    name the rows whose anchor no longer holds. The table is written whole."""
    unknown = set(ids) - {row["id"] for row in rows}
    if unknown:
        return f"no such row: {' '.join(sorted(unknown))}"
    problems, filled = [], []
    for row in rows:
        lines = (ROOT / row["file"]).read_text().splitlines() if (ROOT / row["file"]).exists() else []
        index = int(row["line"]) - 1
        if row["id"] in ids or not (row.get("anchor") or "").strip():
            if index >= len(lines) or lines[index].strip() != row["old"]:
                problems.append(f"row {row['id']}: {row['file']}:{row['line']} does not hold its old text")
                continue
            row["anchor"] = make_anchor(lines, index)
            if row["anchor"] is None:
                problems.append(f"row {row['id']}: no anchor pins {row['file']}:{row['line']} among its twins")
                row["anchor"] = ""
                continue
            filled.append(row["id"])
        else:
            reason = check_anchor(row, lines)
            if reason:
                problems.append(f"row {row['id']}: {reason}, {row['file']}:{row['line']} left as it was")

    with table.open("w", newline="") as handle:
        handle.write(TITLE + "\n")
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows({key: row.get(key) or "" for key in FIELDS} for row in rows)
    print(f"anchored {len(filled)} rows" + (f": {' '.join(filled)}" if filled else ""))
    return "\n".join(problems) or None


def check_table(rows):
    """Check every row's anchor at its line, then set the row on each other line
    of its text and on the lines either side of its own, where it must be refused."""
    problems, twinned, placements, on_twins = [], [], 0, 0
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        reason = check_anchor(row, lines)
        if reason:
            problems.append(f"row {row['id']}: {reason}")
            continue
        own = int(row["line"])
        twins = [n + 1 for n, line in enumerate(lines) if line.strip() == row["old"] and n + 1 != own]
        if twins:
            twinned.append(f"{row['id']} ({len(twins) + 1} lines)")
            on_twins += len(twins)
        for number in [*twins, own - 1, own + 1]:
            placements += 1
            if check_anchor(dict(row, line=str(number)), lines) is None:
                problems.append(f"row {row['id']}: accepted on line {number}")
    print(f"{len(rows)} rows, {len(rows) - len({p.split(':')[0] for p in problems})} hold their anchor")
    print(f"rows whose text repeats in their file: {len(twinned)}: {', '.join(twinned)}")
    print(f"{placements} moved placements tried ({on_twins} on a twin line), "
          f"{sum('accepted on' in p for p in problems)} accepted")
    return "\n".join(problems) or None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=HERE / "table.csv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="nagpur-bf")
    parser.add_argument("--add", action="store_true", help="add rows to a table that already has some")
    parser.add_argument("--units", nargs="+", help="draw from these units of units.txt only")
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only from lines that git diff against this revision shows as added")
    parser.add_argument("--anchor", action="store_true",
                        help="draw nothing, fill the anchors of rows that have none (or of --ids) from the RTL")
    parser.add_argument("--ids", nargs="+", default=[], help="with --anchor: anchor these rows afresh")
    parser.add_argument("--check", action="store_true",
                        help="draw nothing, check that every anchor holds and refuses the row's twins and neighbours")
    args = parser.parse_args()

    # Existing rows are kept as they are
    rows = []
    if args.table.exists():
        lines = args.table.read_text().splitlines()
        if lines[:1] != [TITLE] or lines[1:2] not in ([",".join(FIELDS)], [",".join(FIELDS[:-1])]) \
                or lines[1] != ",".join(FIELDS) and not args.anchor:
            sys.exit(f"{args.table}: title or header line is not the expected one")
        rows = list(csv.DictReader(lines[1:]))
    if args.anchor:
        sys.exit(fill_anchors(args.table, rows, args.ids))
    if args.check:
        sys.exit(check_table(rows))
    if rows and not args.add:
        sys.exit(f"{args.table} already has {len(rows)} rows, use --add to draw more")
    taken = {(row["file"], row["line"]) for row in rows}
    # Rows written by hand have ids of their own, such as cdc1
    next_id = max((int(row["id"]) for row in rows if row["id"].isdigit()), default=0) + 1

    # Candidate lines per kind
    pool = {"control": [], "datapath": []}
    found, missing = {}, []
    for entry in (HERE / "units.txt").read_text().splitlines():
        if not entry.strip() or entry.startswith("#"):
            continue
        unit, bench, *patterns = entry.split()
        if args.units and unit not in args.units:
            continue
        files = sorted({path for pattern in patterns for path in ROOT.glob(pattern)})
        if not files:
            missing.append(unit)
            continue
        found[unit] = [str(path.relative_to(ROOT)) for path in files]
        for path in files:
            name = str(path.relative_to(ROOT))
            added = added_lines(args.since, name) if args.since else None
            for number, text, kind, one_bit in candidates(path):
                if (name, str(number)) not in taken and (added is None or number in added):
                    pool[kind].append(f"{unit}:{bench}:{name}:{number}")
    for unit, files in found.items():
        print(f"{unit}: {' '.join(files)}")
    if missing:
        print(f"no RTL yet for: {' '.join(missing)}")
    print(f"{len(pool['control'])} control and {len(pool['datapath'])} datapath lines")

    # Half control, half datapath, at most a quarter of the draw from one unit
    # A draw for named units shares the rows out evenly between them
    limit = -(-args.count // len(args.units)) if args.units else max(1, args.count // 4)
    per_unit, drawn = {}, []
    for kind, wanted in (("control", args.count // 2), ("datapath", args.count - args.count // 2)):
        picked = 0
        for key in shuffled(sorted(pool[kind]), f"{args.seed}:{kind}:{next_id}"):
            unit = key.split(":")[0]
            if picked == wanted:
                break
            if per_unit.get(unit, 0) < limit:
                per_unit[unit] = per_unit.get(unit, 0) + 1
                drawn.append((kind, key))
                picked += 1
        if picked < wanted:
            print(f"only {picked} of {wanted} {kind} lines could be drawn")

    # One fault per line, first operator that applies from the row's own start
    new_rows = []
    for offset, (kind, key) in enumerate(drawn):
        unit, bench, name, number = key.split(":")
        identity = next_id + offset
        text, one_bit = next((text, bits) for line, text, _, bits in candidates(ROOT / name) if line == int(number))
        for step in range(len(OPERATORS)):
            mutated = OPERATORS[(identity + step) % len(OPERATORS)](text, one_bit)
            if mutated and mutated != text:
                break
        lines = (ROOT / name).read_text().splitlines()
        old = lines[int(number) - 1].strip()
        anchor = make_anchor(lines, int(number) - 1)
        if anchor is None:
            sys.exit(f"{name}:{number}: no anchor pins this line among its twins")
        new_rows.append(dict(id=identity, unit=unit, file=name, line=number, kind=kind, bench=bench,
                             old=old, new=mutated + old[len(text):], waiver="", anchor=anchor))

    fresh = not args.table.exists()
    args.table.parent.mkdir(parents=True, exist_ok=True)
    with args.table.open("a", newline="") as handle:
        if fresh:
            handle.write(TITLE + "\n")
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        if fresh:
            writer.writeheader()
        writer.writerows(new_rows)
    print(f"added {len(new_rows)} rows to {args.table}, ids {next_id} to {next_id + len(new_rows) - 1}")


if __name__ == "__main__":
    main()
