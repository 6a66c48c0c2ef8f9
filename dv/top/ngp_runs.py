"""Stops, restarts and MAC backpressure of the top-level tests, and their chip models."""

from ngp_ctrl_write import align_lag, window_clear, write_ctrl_at
from ngp_env import out_latency
from ngp_model.tail import output_fifo


def output_lags():
    """Row t leaves the aligner at TB t + H + align_lag, and OUT_LATENCY places the packet."""
    return {"align_lag": align_lag(), "out_lag": out_latency()}


def chip_model(run, beats, end, stop=None, ready=None, until=None, load=False):
    """The chip model of run, stopped at TB stop, with the MAC's TREADY by TB when given.

    With a stop, the model runs at least a frame past it, to hold the frame it cuts. With
    load, the stop is a timebase load.
    """
    model = run.config.model()
    for name, value in output_lags().items():
        setattr(model, name, value)
    model.enable(run.load)
    for arm_tb, tick, settings in run.epochs:
        assert model.arm_epoch(arm_tb, tick, **settings), f"model refused the epoch at {tick}"
    for arm_tb, tick, bank in run.switches:
        model.arm_switch(arm_tb, tick, bank)
    model.add_beats(beats)
    if stop is not None:
        model.stop(stop, load=load)
    if ready is not None:
        model.set_mac_ready(ready, until)
    model.run(end if stop is None else max(end, stop + 64))
    return model


class ReadyRecord:
    """A TREADY policy of the bench that keeps the value it drove at every TB."""

    def __init__(self, policy):
        self.policy = policy
        self.by_tb = {}

    def __call__(self, cycle, tb):
        ready = bool(self.policy(cycle, tb))
        if tb is not None:
            self.by_tb[tb] = ready
        return ready

    def at(self, tb):
        return self.by_tb.get(tb, True)


def fifo_drops_settled(model):
    """Whether the model's drops hold wherever the fit check sits, from the cycle a frame's first
    row leaves the aligner to the last one that OUT_LATENCY leaves for it."""
    outcomes = set()
    for lag in range(model.align_lag, model.out_lag - 64 + 1):
        arrivals = [(frame.tick, frame.tick + model.hold + lag) for frame in model.frames]
        times = output_fifo(arrivals, model.mac_ready, model.hold + model.out_lag, model.mac_until)
        outcomes.add(tuple(tick for tick, value in times.items() if value is None))
    return len(outcomes) == 1


async def write_ctrl_clear_of(bench, value, phases, boundary=None, phase=None):
    """Writes CTRL once the TB window of the write misses the given phases, and, with
    boundary, every multiple of it. With phase, the write starts at that TB phase.
    Returns the first and last TB of the write."""
    while not (window_clear(bench.tb, phases, boundary) and (phase is None or bench.tb % 64 == phase)):
        await bench.cycles(1)
    return await write_ctrl_at(bench, bench.tb, value)
