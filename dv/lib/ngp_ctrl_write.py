"""CTRL writes of the top-level and chain tests, placed clear of a chip's busy cycles."""

from ngp_env import LATENCIES, REGS, model_lags

# The register write that clears or sets ENABLE takes effect somewhere in the TB
# window of its AXI transfer. We place that window clear of the cycles in which a
# frame completes at the aligner output or a readout starts, so that any cycle of
# it gives the same outcome.
WRITE_WINDOW = 16


def align_lag():
    """Row t leaves the aligner at TB t + H + align_lag."""
    return model_lags()["readout_lag"] + LATENCIES.get("ALIGN_LAT", 0)


def busy_phases(hold, role_reads_upstream):
    """TB phases, modulo 64, of frame completions at the aligner output and of readout starts.

    A readout starts while its first row is inside the aligner, in a cycle that only the
    design fixes, so every phase from the row's arrival to its departure is avoided.
    """
    phases = {(63 + hold + align_lag()) % 64}
    if role_reads_upstream:
        phases |= {(hold + lag) % 64 for lag in range(model_lags()["readout_lag"], align_lag() + 1)}
    return phases


def window_clear(tb, phases, boundary=None):
    """Whether a write from TB tb misses the phases and, with boundary, its multiples."""
    window = range(tb, tb + WRITE_WINDOW + 1)
    return not any(t % 64 in phases for t in window) and (boundary is None or all(t % boundary for t in window[1:]))


def clear_tb(tb, phases, boundary=None):
    """First TB from tb whose write window misses the phases and, with boundary, its multiples."""
    while not window_clear(tb, phases, boundary):
        tb += 1
    return tb


async def write_ctrl_at(bench, tb, value):
    """Writes CTRL from TB tb and returns the TB window of the write."""
    await bench.until_tb(tb)
    first, last = await bench.write(REGS.CTRL, value)
    assert last - first < WRITE_WINDOW, f"CTRL write took TB {first} to {last}"
    return first, last
