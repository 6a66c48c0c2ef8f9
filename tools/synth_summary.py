#!/usr/bin/env python3
"""Summary of a gatesyn run of tools/synth.tcl: size by unit and slack by clock."""

import argparse
import collections
import re
import sys
from pathlib import Path

MACRO = re.compile(r"^fake(ram|regfile)")
FLOP = re.compile(r"^(DFF|ASYNC_DFF|SDF)")
INDEX = re.compile(r"\[\d+\]")


class ParseError(Exception):
    pass


def base_module(name):
    """Variants of one module are written as m__hash, m$v1 or m$1."""
    return re.split(r"__[0-9a-f]+$|\$", name)[0]


def read_cells(path):
    modules = {}
    current = None
    in_submodules = False
    for line in path.read_text().splitlines():
        header = re.match(r"^=== (.+) ===$", line)
        if header:
            current = {"cells": 0, "area": 0.0, "flops": 0, "flop_area": 0.0,
                       "macros": 0, "macro_area": 0.0, "children": collections.Counter()}
            modules[header.group(1)] = current
            in_submodules = False
            continue
        if current is None:
            continue
        words = line.split()
        if len(words) == 3 and words[2] == "cells":
            current["cells"] = int(words[0])
            current["area"] = float(words[1])
        elif len(words) == 3 and words[1] == "-" and words[2] == "submodules":
            in_submodules = True
        elif in_submodules and len(words) == 3 and words[1] == "-":
            current["children"][words[2]] += int(words[0])
        elif len(words) == 3 and words[1] != "-":
            count, area, cell = int(words[0]), float(words[1]), words[2]
            if MACRO.match(cell):
                current["macros"] += count
                current["macro_area"] += area
            elif FLOP.match(cell):
                current["flops"] += count
                current["flop_area"] += area
    if not modules:
        raise ParseError(f"{path}: no module sections")
    return modules


def read_results(path):
    values = {}
    for line in path.read_text().splitlines():
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory)"
                         r"\s+(-?[\d.]+|none)", line)
        if match:
            values[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area"):
        if key not in values:
            raise ParseError(f"{path}: no '{key}' line")
    return values


def read_time(path):
    text = path.read_text()
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not wall or not peak:
        raise ParseError(f"{path}: no wall time or peak memory")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds, int(peak.group(1)) / 1e6


def read_log(path):
    text = path.read_text(errors="replace")
    notes = [line for line in text.splitlines() if line.startswith("Note: [FLOW-040]")]
    if not notes:
        raise ParseError(f"{path}: no FLOW-040 result")
    latest = [line for line in text.splitlines() if line.startswith("Note: [FLOW-046]")]
    return notes[-1], latest[-1] if latest else None


def estimate_slacks(note):
    """Slack by the estimate of the layout, per clock where the note names clocks."""
    slacks = {}
    pattern = r"(?:clock (\S+) of|clock of) (\d+) ps is (met with|missed by) (\d+) ps(?:(?: to spare)?, at (\S+?),)?"
    for match in re.finditer(pattern, note):
        name = match.group(1) or match.group(5) or "*"
        slack = int(match.group(4))
        slacks[name] = slack if match.group(3) == "met with" else -slack
    if not slacks:
        raise ParseError(f"FLOW-040 note not understood: {note}")
    return slacks


def read_ends(path):
    ends = []
    for line in path.read_text().splitlines():
        match = re.match(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?", line)
        if match:
            ends.append((float(match.group(2)), match.group(1), match.group(3)))
        elif line.strip() and line.strip() != "no path is found" and not line.startswith("#"):
            raise ParseError(f"{path}: line not understood: {line[:120]}")
    return ends


def read_netlist(netlist, modules):
    """Flops of each module by register name, indexes folded, and the names
    of the places of each module."""
    groups = collections.defaultdict(collections.Counter)
    places = collections.defaultdict(list)
    current = None
    cell = re.compile(r"^\s+(\S+)\s+\\?(\S+)\s+\($")
    with open(netlist, errors="replace") as lines:
        for line in lines:
            if line.startswith("module "):
                current = re.split(r"[\s(]", line[7:], maxsplit=1)[0]
                continue
            match = cell.match(line)
            if current is None or not match:
                continue
            kind, name = match.groups()
            if FLOP.match(kind):
                groups[current][INDEX.sub("[]", name.split("$")[0])] += 1
            elif kind in modules:
                places[base_module(kind)].append(name)
    return groups, places


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--groups", type=int, default=4, help="register groups listed per unit")
    args = parser.parse_args()
    folder = args.dir

    try:
        results = read_results(folder / "results.txt")
        modules = read_cells(folder / "cells.txt")
        seconds, peak = read_time(folder / "time.txt")
        note, latest = read_log(folder / "synth.log")
        estimate = estimate_slacks(note)
        clocks = {}
        for ends_file in sorted(folder.glob("ends.*.txt")):
            clocks[ends_file.name[5:-4]] = read_ends(ends_file)
        if not clocks:
            raise ParseError(f"{folder}: no slack reports")
        if args.top not in modules:
            raise ParseError(f"cells.txt: no section for {args.top}")
    except (OSError, ParseError, ValueError) as error:
        sys.exit(f"synth_summary: {error}")

    # Instances and totals of each module below the top
    placed = collections.Counter({args.top: 1})
    order = [args.top]
    for name in order:
        for child, count in modules[name]["children"].items():
            if child not in modules:
                sys.exit(f"synth_summary: cells.txt has no section for {child}")
            if child not in placed:
                order.append(child)
            placed[child] += placed[name] * count

    keys = ("cells", "area", "flops", "flop_area", "macros", "macro_area")

    def inclusive(name, memo={}):
        if name not in memo:
            total = {key: modules[name][key] for key in keys}
            for child, count in modules[name]["children"].items():
                below = inclusive(child)
                for key in keys:
                    total[key] += count * below[key]
            memo[name] = total
        return memo[name]

    whole = inclusive(args.top)
    if whole["flops"] != int(results["registers"]):
        sys.exit(f"synth_summary: {whole['flops']} flops by module, {results['registers']} in the results")

    # Units by base module, each variant and place added up
    units = collections.OrderedDict()
    parents = {}
    for name in order:
        unit = base_module(name)
        entry = units.setdefault(unit, {"instances": 0, **{key: 0 for key in keys},
                                        "own": {key: 0 for key in keys}, "variants": []})
        entry["instances"] += placed[name]
        entry["variants"].append(name)
        for key in keys:
            entry[key] += placed[name] * inclusive(name)[key]
            entry["own"][key] += placed[name] * modules[name][key]
        for child in modules[name]["children"]:
            parents.setdefault(base_module(child), unit)

    def depth(unit):
        return 0 if unit not in parents else 1 + depth(parents[unit])

    out = []
    out.append(f"Synthesis of {args.top}, slow corner")
    out.append(f"run time {seconds / 60:.1f} min, peak memory {peak:.1f} GB")
    out.append(f"total {whole['cells']:,} cells, {whole['flops']:,} flops, "
               f"area {whole['area']:,.0f} um2 ({whole['macro_area']:,.0f} um2 in {whole['macros']} macros)")
    out.append("")
    out.append(f"{'unit':38} {'places':>6} {'cells':>10} {'flops':>9} {'area um2':>10} {'macro um2':>10}")

    def row(label, figures, places):
        out.append(f"{label:38} {places:>6} {figures['cells']:>10,} {figures['flops']:>9,} "
                   f"{figures['area']:>10,.0f} {figures['macro_area']:>10,.0f}")

    groups, names = read_netlist(folder / f"{args.top}.v", modules)

    def visit(unit):
        entry = units[unit]
        indent = "  " * depth(unit)
        label = f"{names[unit][0]} ({unit})" if len(names[unit]) == 1 else unit
        row(indent + label, entry, entry["instances"])
        children = [name for name in units if parents.get(name) == unit]
        if children:
            row(indent + "  (own logic)", entry["own"], entry["instances"])
        for child in children:
            visit(child)

    visit(args.top)

    out.append("")
    out.append("Largest register groups, flops per place")
    for unit, entry in units.items():
        counter = collections.Counter()
        for variant in entry["variants"]:
            counter.update(groups.get(variant, {}))
        per_place = len(entry["variants"])
        listed = ", ".join(f"{name} {count // per_place:,}"
                           for name, count in counter.most_common(args.groups))
        out.append(f"  {unit}: {listed}")

    out.append("")
    out.append("Setup slack (ps)")
    estimated = ", ".join(f"{name if name != '*' else 'all clocks'} {slack}"
                          for name, slack in estimate.items())
    out.append(f"  by the estimate of the layout: {estimated}")
    if latest:
        out.append("  latest path of the estimate: "
                   + re.sub(r"^Note: \[FLOW-046\] the latest path runs ", "", latest).split(";")[0]
                   .split(", by a timing")[0])
    out.append(f"  on the netlist, ideal clocks, nets not yet buffered "
               f"(total negative slack {float(results.get('total negative slack', 0)):,.0f}):")
    for name, ends in clocks.items():
        if not ends:
            out.append(f"    {name}: no timed path")
            continue
        out.append(f"    {name}: worst {ends[0][0]:.0f}")
        for slack, end, start in ends[:3]:
            out.append(f"      {slack:8.0f}  {start or '(port)'} -> {end}")
    print("\n".join(out))


if __name__ == "__main__":
    main()
