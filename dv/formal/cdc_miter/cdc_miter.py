#!/usr/bin/env python3
"""Write the miter proof of the crossing FIFO against a faulted copy of it."""

import argparse
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent

SBY = """[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top ngp_cdc_fifo_miter ngp_regfile_pkg.sv ngp_sync.sv ngp_cdc_fifo.sv ngp_cdc_fifo_faulted.sv ngp_cdc_fifo_miter.sv
hierarchy -top ngp_cdc_fifo_miter
proc
formalff -clk2ff ngp_cdc_fifo_miter/w:global_clk %co:+[CLK]
setattr -unset replaced_by_gclk w:*
prep -top ngp_cdc_fifo_miter
memory_map
opt -fast

[files]
{rtl}/ngp_regfile_pkg.sv
{rtl}/ngp_sync.sv
{rtl}/ngp_cdc_fifo.sv
ngp_cdc_fifo_faulted.sv
{harness}
"""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", type=Path, required=True, help="the product's rtl folder")
    parser.add_argument("--faulted", type=Path, required=True, help="the faulted copy of the rtl folder")
    parser.add_argument("--out", type=Path, required=True, help="folder of the proof, named as the proof")
    args = parser.parse_args()

    # The faulted copy's module is renamed, so both load side by side
    faulted = args.faulted / "ngp_cdc_fifo.sv"
    text, count = re.subn(r"^module ngp_cdc_fifo\b", "module ngp_cdc_fifo_faulted", faulted.read_text(), flags=re.M)
    if count != 1:
        sys.exit(f"{faulted}: no module ngp_cdc_fifo")
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "ngp_cdc_fifo_faulted.sv").write_text(text)
    (args.out / f"{args.out.name}.sby").write_text(
        SBY.format(rtl=args.rtl.resolve(), harness=HERE / "ngp_cdc_fifo_miter.sv"))


if __name__ == "__main__":
    main()
