#!/usr/bin/env python3
"""Job file of eqcheck for one routed unit."""

import argparse
import sys

# Findings of gatesyn ref after which an x of the reference may take any value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def quoted(names):
    return "[" + ", ".join(f"'{name}'" for name in names) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--clocks", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--findings", required=True)
    parser.add_argument("--seconds", type=int, required=True)
    args = parser.parse_args()

    clocks = args.clocks.split()
    if not clocks:
        sys.exit(f"pnr_eq_job: no clock found for {args.top}")
    try:
        with open(args.findings) as findings:
            kinds = {line.split()[0] for line in findings if line.strip()}
    except OSError as error:
        sys.exit(f"pnr_eq_job: {error}")
    if "stop" in kinds:
        sys.exit(f"pnr_eq_job: the reference of {args.top} was not written")

    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.libs.split())}",
        "mode: replace",
        f"golden_x: {'dont_care' if kinds & DONT_CARE_KINDS else 'free'}",
        "coarse_cells: true",
        f"clock: {quoted(clocks)}",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.seconds}",
        "report_json: 'report.json'",
    ]
    # The guard against pulses can't be kept with several clocks, so for the
    # link units glitches and crossings are not checked here
    if len(clocks) > 1:
        lines.append("control_rule: off")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
