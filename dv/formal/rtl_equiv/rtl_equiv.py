#!/usr/bin/env python3
"""Write the equivalence proof of a faulted copy of one RTL module against the product."""

import argparse
import filecmp
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# Each side is read, flattened, folded and renamed on its own. Registers and wires of
# the same name are then paired, structurally equal cells merged, and every
# pair proved equal by SAT and by induction over two steps. The proof holds
# for any start state in which the paired registers agree.
SIDE = """read_slang --ignore-assertions -D SYNTHESIS --top {top} {files}
hierarchy -top {top}
proc
flatten
memory_map
opt_expr
opt_clean
rename {top} {side}
design -stash {side}
"""

PROOF = """design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct -icells
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
"""


def file_list(rtl):
    """The files of rtl/ngp_top.f, taken from the folder rtl."""
    names = [Path(line.strip()).name for line in (ROOT / "rtl" / "ngp_top.f").read_text().splitlines()
             if line.strip() and not line.lstrip().startswith(("#", "//", "+", "-"))]
    return [rtl / name for name in names]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", type=Path, required=True, help="the product's rtl folder")
    parser.add_argument("--faulted", type=Path, required=True, help="the faulted copy of the rtl folder")
    parser.add_argument("--out", type=Path, required=True, help="folder of the proof, named as the proof")
    args = parser.parse_args()

    # The fault sits in exactly one file, and its module is the top of the proof
    changed = [path.name for path in file_list(args.rtl)
               if not filecmp.cmp(path, args.faulted / path.name, shallow=False)]
    if len(changed) != 1:
        sys.exit(f"expected one changed file of rtl/ngp_top.f, found {changed or 'none'}")
    modules = re.findall(r"^\s*module\s+(\w+)", (args.rtl / changed[0]).read_text(), flags=re.M)
    if len(modules) != 1:
        sys.exit(f"{changed[0]}: expected one module, found {modules}")

    script = "".join(SIDE.format(top=modules[0], side=side, files=" ".join(str(path.resolve()) for path in file_list(rtl)))
                     for side, rtl in (("gold", args.rtl), ("gate", args.faulted)))
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f"{args.out.name}.ys").write_text(script + PROOF)


if __name__ == "__main__":
    main()
