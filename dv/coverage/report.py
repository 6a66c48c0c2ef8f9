#!/usr/bin/env python3
"""Merge the Verilator coverage of every bench and judge the shipped RTL."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0
METRICS = ("lines", "branches")
# What opens and closes a block that an exclusion names by its first line
NESTING = (
    ("`if", (re.compile(r"^`if"), re.compile(r"^`endif"))),
    ("function", (re.compile(r"^function\b"), re.compile(r"^endfunction\b"))),
    ("", (re.compile(r"\bbegin\b"), re.compile(r"\bend\b"))),
)


class Failure(Exception):
    pass


def shipped_files(file_list):
    """The .sv files of a file list, the macro models left out."""
    names = []
    for line in (ROOT / file_list).read_text().splitlines():
        token = re.sub(r"//.*", "", line).strip()
        if token.endswith(".sv") and not token.startswith("rtl/asap7/"):
            names.append(token)
    return names


def merge(data, out):
    if not data:
        raise Failure("no coverage data")
    out.mkdir(parents=True, exist_ok=True)
    merged, info = out / "merged.dat", out / "merged.info"
    steps = (
        ["--write", str(merged), *map(str, data)],
        ["--write-info", str(info), str(merged)],
        ["--annotate", str(out / "annotated"), "--annotate-all", str(merged)],
    )
    for step in steps:
        try:
            result = subprocess.run(["verilator_coverage", *step], capture_output=True, text=True)
        except OSError as error:
            raise Failure(f"verilator_coverage did not start: {error}")
        if result.returncode:
            raise Failure(f"verilator_coverage {step[0]} exited {result.returncode}: {result.stderr.strip()[:400]}")
    return info


def read_info(info):
    """Hit counts by file, line and branch, summed over instances."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    source = None
    for number, text in enumerate(info.read_text().splitlines(), 1):
        try:
            source = read_record(text, source, lines, branches)
        except ValueError:
            raise Failure(f"{info.name}:{number}: cannot read '{text[:80]}'")
    return lines, defaultdict(dict, {source: decisions(arms) for source, arms in branches.items()})


def read_record(text, source, lines, branches):
    """Adds one line of the lcov file and returns the source it is in."""
    key, _, value = text.partition(":")
    fields = value.split(",")
    if key == "SF":
        # Sources are known by their path below rtl/, wherever the runs were
        parts = Path(value).parts
        top = len(parts) - 1 - parts[::-1].index("rtl") if "rtl" in parts else 0
        return "/".join(parts[top:])
    if key == "DA" and source and len(fields) >= 2:
        lines[source][int(fields[0])] += int(fields[1])
    elif key == "BRDA" and source and len(fields) == 4:
        taken = 0 if fields[3] == "-" else int(fields[3])
        branches[source][(int(fields[0]), fields[2])] += taken
    elif text == "end_of_record":
        return None
    elif key not in ("TN", "BRF", "BRH", "LF", "LH", "FNF", "FNH"):
        raise ValueError(text)
    return source


def decisions(arms):
    """The lcov writer turns every line with more than one coverage point into
    branches, so a line of a module placed twice shows up as one. We keep the
    lines with at least two different arms (if and else, or both arms of ?:)
    and count each arm once, summed over instances and runs."""
    names = defaultdict(set)
    for line, name in arms:
        names[line].add(name)
    return {key: value for key, value in arms.items() if len(names[key[0]]) > 1}


def excluded_lines(source, text):
    """Lines of one exclusion: every line reading exactly TEXT, and for a
    conditional, a function or a begin, the lines up to the one that closes it."""
    rows = [row.split("//")[0].strip() for row in (ROOT / source).read_text().splitlines()]
    found = set()
    for start, row in enumerate(rows):
        if row != text:
            continue
        opens, closes = next(pair for prefix, pair in NESTING if row.startswith(prefix))
        depth, stop = 0, start
        for stop in range(start, len(rows)):
            depth += len(opens.findall(rows[stop])) - len(closes.findall(rows[stop]))
            if depth <= 0:
                break
        found.update(range(start + 1, stop + 2))
    return found


def read_exclusions(path, lines):
    """FILE  TEXT  # reason, one a line. An entry that no longer meets a
    coverage point fails, so a moved or edited line cannot hide another."""
    excluded = defaultdict(set)
    for number, row in enumerate(path.read_text().splitlines(), 1):
        if not row.strip() or row.startswith("#"):
            continue
        entry, _, reason = row.partition(" # ")
        source, _, text = entry.strip().partition(" ")
        if not text.strip() or not reason.strip():
            raise Failure(f"{path.name}:{number}: expected 'file  text  # reason'")
        if not (ROOT / source).is_file():
            raise Failure(f"{path.name}:{number}: no file {source}")
        found = excluded_lines(source, text.strip())
        if not found & set(lines.get(source, ())):
            raise Failure(f"{path.name}:{number}: '{text.strip()}' meets no coverage point in {source}")
        excluded[source] |= found
    return excluded


def read_known(path):
    """FILE METRIC  # reason: a miss that is written down in the known issues."""
    known = {}
    if not path.exists():
        return known
    for number, row in enumerate(path.read_text().splitlines(), 1):
        entry, _, reason = row.partition("#")
        fields = entry.split()
        if not fields:
            continue
        if len(fields) != 2 or fields[1] not in METRICS or not reason.strip():
            raise Failure(f"{path.name}:{number}: expected 'file lines|branches  # reason'")
        known[tuple(fields)] = reason.strip()
    return known


def count(points, skip, line_of):
    hit = sum(1 for key, value in points.items() if value and line_of(key) not in skip)
    total = sum(1 for key in points if line_of(key) not in skip)
    return hit, total


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    return f" {hit:>6}/{total:<6}{percent(hit, total):6.1f}%" if total else f"{'-':>14}{'':>7}"


def judge(args):
    # A run without data fails, and the rest are still reported
    data = [Path(name) for name in args.data if Path(name).is_file() and Path(name).stat().st_size]
    missing = [name for name in args.data if Path(name) not in data]
    if not args.data:
        raise Failure("no coverage data files given")
    info = merge(data, Path(args.out))
    lines, branches = read_info(info)
    excluded = read_exclusions(Path(args.exclusions), lines)
    known = read_known(Path(args.known))

    header = f"{'file':<30}{'lines':>21}{'branches':>21}   {'lines, excl.':>21}{'branches, excl.':>21}"
    print(f"Line and branch coverage of {len(data)} of {len(args.data)} runs, merged in {args.out}")
    print(header)
    totals = defaultdict(lambda: [0, 0])
    misses = []
    for source in shipped_files(args.file_list):
        if source not in lines and source not in branches:
            misses.append((source, "lines", "no coverage points"))
            print(f"{source:<30}{'no coverage points':>21}")
            continue
        row = {}
        for name, points, line_of in (("lines", lines[source], lambda k: k),
                                      ("branches", branches[source], lambda k: k[0])):
            row[name] = count(points, set(), line_of)
            row[name + " excl"] = count(points, excluded[source], line_of)
            for key in (name, name + " excl"):
                totals[key][0] += row[key][0]
                totals[key][1] += row[key][1]
            if percent(*row[name + " excl"]) < TARGET:
                misses.append((source, name, f"{percent(*row[name + ' excl']):.1f}%"))
        print(f"{source:<30}{cell(*row['lines'])}{cell(*row['branches'])}   "
              f"{cell(*row['lines excl'])}{cell(*row['branches excl'])}")
    print(f"{'rtl/':<30}{cell(*totals['lines'])}{cell(*totals['branches'])}   "
          f"{cell(*totals['lines excl'])}{cell(*totals['branches excl'])}")
    for name in METRICS:
        if percent(*totals[name + " excl"]) < TARGET:
            misses.append(("rtl/", name, f"{percent(*totals[name + ' excl']):.1f}%"))

    failed, listed = len(missing), 0
    for name in missing:
        print(f"FAILED: no coverage data in {name}")
    for source, name, figure in misses:
        reason = known.pop((source, name), None)
        if reason is None:
            failed += 1
            print(f"FAILED: {source} {name} {figure}, target {TARGET:.0f}%")
        else:
            listed += 1
            print(f"known miss: {source} {name} {figure} ({reason})")
    for source, name in known:
        print(f"known miss now meets the target: {source} {name}")
    print(f"annotated sources in {Path(args.out) / 'annotated'}")
    print(f"{listed} known misses, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("data", nargs="*")
    args = parser.parse_args()
    try:
        return judge(args)
    except Failure as error:
        print(f"FAILED: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
