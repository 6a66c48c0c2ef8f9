#!/usr/bin/env python3
"""Write a netlist with every standard cell replaced by its Liberty function."""

import argparse
import gzip
import io
import os
import re
import subprocess
import sys
from pathlib import Path

CELL = re.compile(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)")
PIN = re.compile(r"^\s*pin\s*\(\s*\"?(\w+)\"?\s*\)")
FF = re.compile(r"^\s*ff\s*\(\s*\"?(\w+)\"?\s*,\s*\"?(\w+)\"?\s*\)")
ATTRIBUTE = re.compile(r"^\s*(function|clocked_on|next_state|clear|preset)\s*:\s*\"([^\"]*)\"")
DIRECTION = re.compile(r"^\s*direction\s*:\s*(\w+)")
INSTANCE = re.compile(r"^(\s*)(\w+)\s+(\S+)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\s*\((.*)\)\s*,?\s*$")
OPERATORS = {"!": "~", "*": "&", "+": "|", "^": "^", "(": "(", ")": ")", "1": "1'b1", "0": "1'b0"}


def read_liberty(paths):
    """Map cell name to {"pins": {output: function}, "ports": {pin: direction}, "ff": {...}}."""
    cells = {}
    for path in paths:
        opener = gzip.open if str(path).endswith(".gz") else open
        cell = pin = None
        with opener(path, "rt") as handle:
            for line in handle:
                match = CELL.match(line)
                if match:
                    cell = cells.setdefault(match.group(1), {"pins": {}, "ports": {}, "ff": None})
                    pin = None
                    continue
                match = PIN.match(line)
                if match and cell is not None:
                    pin = match.group(1)
                    continue
                match = FF.match(line)
                if match and cell is not None:
                    cell["ff"] = {"state": match.group(1), "inverted": match.group(2)}
                    pin = None
                    continue
                match = DIRECTION.match(line)
                if match and cell is not None and pin is not None:
                    cell["ports"][pin] = match.group(1)
                    continue
                match = ATTRIBUTE.match(line)
                if not match or cell is None:
                    continue
                key, value = match.groups()
                if key == "function" and pin is not None:
                    cell["pins"][pin] = value
                elif key != "function" and cell["ff"] is not None and pin is None:
                    cell["ff"][key] = value
    return cells


def expression(function, nets):
    """A Liberty function as a Verilog expression of the nets on the cell's pins."""
    out = []
    for token in re.findall(r"\w+|[!*+^()]|\S", function):
        if token in OPERATORS:
            out.append(OPERATORS[token])
        elif token in nets:
            out.append(f"({nets[token]})")
        else:
            raise KeyError(token)
    return " ".join(out)


def convert(netlist, cells, out):
    used, flops = {}, 0
    lines = iter(netlist)
    for line in lines:
        match = INSTANCE.match(line)
        if not match or match.group(2) not in cells:
            out.write(line)
            continue
        indent, kind, name = match.groups()
        nets = {}
        for body in lines:
            if body.strip() == ");":
                break
            connection = CONNECTION.match(body)
            if not connection:
                sys.exit(f"{name}: can't read the connection {body.strip()}")
            if connection.group(2).strip():
                nets[connection.group(1)] = connection.group(2).strip() + " "
        used[kind] = used.get(kind, 0) + 1
        cell = cells[kind]

        # A flop: its state is a register of its own
        ff = cell["ff"]
        if ff:
            if "clear" in ff or "preset" in ff or "clocked_on" not in ff:
                sys.exit(f"{kind}: only a plain edge-triggered flop is supported")
            flops += 1
            register = f"cell_state_{flops}"
            out.write(f"{indent}reg {register};\n")
            out.write(f"{indent}always @(posedge {expression(ff['clocked_on'], nets)}) "
                      f"{register} <= {expression(ff['next_state'], nets)};\n")
            nets = dict(nets, **{ff["state"]: register, ff["inverted"]: f"~{register}"})

        for pin, function in cell["pins"].items():
            if pin in nets and not (ff and pin in (ff["state"], ff["inverted"])):
                try:
                    out.write(f"{indent}assign {nets[pin]}= {expression(function, nets)};\n")
                except KeyError as error:
                    sys.exit(f"{name} ({kind}): pin {error} of {pin}'s function is not connected")
    return used, flops


def prove(kinds, cells, libs, folder):
    """Prove one instance of each kind, as written here, equal to Yosys's model of
    the same Liberty cell over three clock cycles from zero. Returns the log's
    verdict line, or None if the proof failed."""
    folder.mkdir(parents=True, exist_ok=True)
    ports, body = [], []
    for number, kind in enumerate(kinds):
        pins = [f".{pin}(k{number}_{pin})" for pin in cells[kind]["ports"]]
        ports += [(direction, f"k{number}_{pin}") for pin, direction in cells[kind]["ports"].items()]
        body.append(f"  {kind} u{number} (\n    " + ",\n    ".join(pins) + "\n  );\n")
    text = "module kinds(" + ", ".join(name for _, name in ports) + ");\n"
    text += "".join(f"  {direction} {name};\n" for direction, name in ports) + "".join(body) + "endmodule\n"
    (folder / "kinds.v").write_text(text)
    with (folder / "kinds_functions.v").open("w") as out:
        convert(io.StringIO(text), cells, out)
    script = [f"read_liberty -ignore_miss_func {' '.join(str(Path(lib).resolve()) for lib in libs)}",
              "read_verilog kinds.v", "hierarchy -top kinds", "flatten", "rename kinds gold", "design -stash gold",
              "read_verilog kinds_functions.v", "proc", "rename kinds gate", "design -stash gate",
              "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "miter -equiv -flatten -make_outputs gold gate miter", "hierarchy -top miter",
              "sat -verify -prove trigger 0 -set-init-zero -seq 3 miter"]
    (folder / "kinds.ys").write_text("\n".join(script) + "\n")
    subprocess.run(["yosys", "-q", "-l", "kinds.log", "kinds.ys"], cwd=folder, capture_output=True,
                   env=dict(os.environ, TMPDIR="/tmp"))
    log = (folder / "kinds.log").read_text() if (folder / "kinds.log").exists() else ""
    verdict = re.search(r"^SAT proof finished - no model found: SUCCESS!", log, re.M)
    return verdict.group(0) if verdict else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", nargs="+", required=True, help="Liberty files of the cells")
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--proof", type=Path, help="prove each kind used equal to Yosys's model, in this folder")
    args = parser.parse_args()

    cells = read_liberty(args.lib)
    with args.netlist.open() as netlist, args.out.open("w") as out:
        used, flops = convert(netlist, cells, out)
    functionless = sorted(kind for kind in used if not cells[kind]["pins"])
    if functionless:
        sys.exit(f"cells without a function: {' '.join(functionless)}")
    print(f"{sum(used.values())} cells of {len(used)} kinds replaced, {flops} of them flops")
    if args.proof:
        if not prove(sorted(used), cells, args.lib, args.proof):
            sys.exit(f"the functions of the {len(used)} kinds differ from Yosys's models, see {args.proof}/kinds.log")
        print(f"the functions of the {len(used)} kinds are proved equal to Yosys's models of the cells")


if __name__ == "__main__":
    main()
