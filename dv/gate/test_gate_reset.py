"""Reset of a routed unit from unknown values, in the unit's own bench."""

import os
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

# Outputs that carry samples or read data, which may stay unknown until the
# first frame or read. Every other output of the unit must be known.
DATA_OUTPUTS = {
    "ngp_ctrl": {"o_regs_rdata"},
    "ngp_model_engine": {"o_tbl_rdata"},
    "ngp_aligner": {"o_row"},
    "ngp_ingest": {"o_data"},
    "ngp_branch_filter": {"o_window"},
    "ngp_tail": {"o_out_tdata"},
    "ngp_link_rx": {"o_up_word"},
    "ngp_link_tx": {"o_tx_data"},
    "ngp_adder_tree": {"o_sum"},
    "ngp_top": {"o_out_tdata", "o_tx_data", "o_regs_rdata", "o_tbl_rdata"},
    "ngp_phasor": set(),
    "ngp_beam_lane": set(),
    "ngp_sk": {"o_capture"},
}

CORE_PERIOD_PS = 2778
LINK_PERIOD_PS = 2560
RESET_CYCLES = 20
CHECK_CYCLES = 8
UNKNOWN = set("xXzZuUwW-")


def module_ports(module):
    """Directions of a module's ports, from the sources of this run."""
    sources = Path("sources.f").read_text().split()
    header = re.compile(rf"^\s*module\s+{re.escape(module)}\b", re.M)
    for source in sources:
        if source.startswith(("-", "+")) or not Path(source).is_file():
            continue
        text = Path(source).read_text(errors="replace")
        found = header.search(text)
        if not found:
            continue
        body = text[found.start():text.find("endmodule", found.start())]
        body = re.sub(r"//.*|/\*.*?\*/", "", body, flags=re.S)
        ports = {}
        for line in body.splitlines():
            declared = re.match(r"\s*(input|output)\b(.*)", line)
            if not declared:
                continue
            rest = re.sub(r"\[[^\]]*\]", " ", declared.group(2))
            for part in rest.split(","):
                words = re.findall(r"[A-Za-z_]\w*", part)
                if words:
                    ports[words[-1]] = declared.group(1)
        return ports
    raise AssertionError(f"module {module} not found in sources.f")


def period_of(clock):
    return LINK_PERIOD_PS if re.search(r"(rx|tx)_clk$", clock) else CORE_PERIOD_PS


def unknown(handle):
    return bool(UNKNOWN & set(str(handle.value)))


@cocotb.test()
async def test_reset_from_x(dut):
    """Every control output of the unit is known after reset from X"""
    unit = os.environ["NGP_GATE_UNIT"]
    top_ports = module_ports(os.environ["COCOTB_TOPLEVEL"])
    inputs = [name for name, kind in top_ports.items() if kind == "input"]
    clocks = [name for name in inputs if name.endswith("clk")]
    resets = [name for name in inputs if name.endswith("rst_n")]
    assert clocks and resets, f"no clock or reset among {inputs}"

    for name in inputs:
        if name not in clocks:
            getattr(dut, name).value = 0
    for name in clocks:
        cocotb.start_soon(Clock(getattr(dut, name), period_of(name), unit="ps").start())
    slowest = max(clocks, key=period_of)
    await ClockCycles(getattr(dut, slowest), RESET_CYCLES)
    for name in resets:
        getattr(dut, name).value = 1

    instance = dut
    for step in filter(None, os.environ.get("NGP_GATE_INSTANCE", "").split(".")):
        instance = getattr(instance, step)
    outputs = [name for name, kind in module_ports(unit).items()
               if kind == "output" and name not in DATA_OUTPUTS[unit]]
    assert outputs, f"{unit} has no control output"

    unknown_outputs = {}
    for cycle in range(CHECK_CYCLES):
        await RisingEdge(getattr(dut, slowest))
        await Timer(100, unit="ps")
        for name in outputs:
            if unknown(getattr(instance, name)):
                unknown_outputs.setdefault(name, cycle)
    dut._log.info("%s: %d control outputs checked over %d cycles after reset",
                  unit, len(outputs), CHECK_CYCLES)
    assert not unknown_outputs, (
        "unknown after reset (output: first cycle): "
        + ", ".join(f"{name}: {cycle}" for name, cycle in sorted(unknown_outputs.items())))
