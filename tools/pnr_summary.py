#!/usr/bin/env python3
"""Table of the layout, equivalence and gate-level figures by unit."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Exit codes of eqcheck
EQ_RESULTS = {0: "proved", 1: "not equal", 2: "no answer", 3: "netlist refused",
              4: "job refused", 5: "could not run"}


class Missing(Exception):
    pass


def read_json(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise Missing(f"{path}: {error}")


def metric(metrics, key, path):
    if key not in metrics:
        raise Missing(f"{path}: no {key}")
    return metrics[key]


def worst_slack(path):
    # The timer's warnings share the file with the report
    try:
        text = path.read_text()
    except OSError as error:
        raise Missing(str(error))
    start = text.find('{"checks"')
    if start < 0:
        raise Missing(f"{path}: no report")
    try:
        report, _ = json.JSONDecoder().raw_decode(text, start)
    except ValueError as error:
        raise Missing(f"{path}: {error}")
    checks = report.get("checks")
    if not checks:
        raise Missing(f"{path}: no timing path")
    slacks = []
    for check in checks:
        if "slack" not in check:
            raise Missing(f"{path}: a path without slack")
        slacks.append(float(check["slack"]) * 1e12)
    return min(slacks)


def seconds(path):
    try:
        return int(path.read_text().split()[0])
    except (OSError, ValueError, IndexError):
        return None


def read_unit(folder, unit):
    base = f"asap7/{unit}/base"
    logs = folder / "flow/logs" / base
    reports = folder / "flow/reports" / base
    row = {"unit": unit, "faults": []}

    final = read_json(logs / "6_report.json")
    path = logs / "6_report.json"
    row["cells"] = metric(final, "finish__design__instance__count__stdcell", path)
    row["macros"] = metric(final, "finish__design__instance__count__macros", path)
    row["area"] = metric(final, "finish__design__instance__area", path)
    row["utilization"] = metric(final, "finish__design__instance__utilization", path)

    route = read_json(logs / "5_2_route.json")
    row["drc"] = metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")

    nets_path = reports / "7_signoff_nets.txt"
    try:
        found = re.search(r"^unrouted nets (\d+)$", nets_path.read_text(), re.M)
    except OSError as error:
        raise Missing(str(error))
    if not found:
        raise Missing(f"{nets_path}: no count of unrouted nets")
    row["unrouted"] = int(found.group(1))

    for corner in CORNERS:
        row[f"setup {corner}"] = worst_slack(reports / f"7_signoff_{corner}_max.json")
        row[f"hold {corner}"] = worst_slack(reports / f"7_signoff_{corner}_min.json")

    if row["unrouted"]:
        row["faults"].append(f"{row['unrouted']} unrouted nets")
    if row["drc"]:
        row["faults"].append(f"{row['drc']} DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if row[f"{kind} {corner}"] < 0:
                row["faults"].append(f"{kind} at {corner}")
    return row


def read_equivalence(folder, row):
    code = seconds(folder / "eq/exit")
    if code is None:
        row["equivalence"] = "not run"
    else:
        row["equivalence"] = EQ_RESULTS.get(code, f"exit {code}")
    if row["equivalence"] != "proved":
        row["faults"].append(f"equivalence {row['equivalence']}")


def read_gate_level(folder, row):
    path = folder / "gate/result.txt"
    try:
        row["gate level"] = path.read_text().strip() or "no result"
    except OSError:
        row["gate level"] = "not run"
    if not row["gate level"].startswith("pass"):
        row["faults"].append(f"gate level {row['gate level']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", action="append", required=True)
    parser.add_argument("--unit", action="append", required=True)
    args = parser.parse_args()
    if len(args.dir) != len(args.unit):
        sys.exit("pnr_summary: give one --unit for each --dir")

    rows = []
    for folder, unit in zip(args.dir, args.unit):
        folder = Path(folder)
        try:
            row = read_unit(folder, unit)
        except Missing as error:
            row = {"unit": unit, "faults": [f"missing: {error}"]}
        read_equivalence(folder, row)
        read_gate_level(folder, row)
        for step in ("synth", "flow", "eq", "gate"):
            row[f"{step} s"] = seconds(folder / f"{step}.seconds")
        rows.append(row)

    columns = ["unit", "cells", "macros", "area", "utilization",
               "setup WC", "hold WC", "setup BC", "hold BC", "drc", "unrouted",
               "equivalence", "gate level", "synth s", "flow s", "eq s", "gate s"]
    formats = {"area": "{:.0f}", "utilization": "{:.2f}", "setup WC": "{:.0f}",
               "hold WC": "{:.0f}", "setup BC": "{:.0f}", "hold BC": "{:.0f}"}
    table = [columns]
    for row in rows:
        cells = []
        for column in columns:
            value = row.get(column)
            if value is None:
                cells.append("-")
            else:
                cells.append(formats.get(column, "{}").format(value))
        table.append(cells)
    widths = [max(len(line[i]) for line in table) for i in range(len(columns))]
    for line in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
    print("slacks in ps, area in um2 with the macros, wall times in seconds")

    failed = 0
    for row in rows:
        if row["faults"]:
            failed += 1
            print(f"{row['unit']}: FAIL, {'; '.join(row['faults'])}")
        else:
            print(f"{row['unit']}: pass")
    print(f"{len(rows) - failed} units passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
