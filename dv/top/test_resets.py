"""Top-level resets of one domain: every port held off during the reset, and the first cycle after it."""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from ngp_env import ANTENNAS, OKAY, REGS, RESP_NAMES, Config, InBeat, _bit, check_stream, random_bank, random_coefs, \
    random_samples, random_scales, stream
from ngp_model import link
from ngp_model.chip import ROLE_HEAD, ROLE_TAIL
from test_link import READOUT_LAG, Link, check_after_tx_reset, check_columns, check_link_counters, expect, \
    link_model, local_config, send_input, send_tb, stop_in_readout, upstream_frame
from test_top import bench_test, bring_up, first_stamp, soft

# Core-domain handshakes as (valid, ready) on the bench wrapper. The chip drives the
# ready of the first group and the valid of the second.
CORE_TAKEN = [("in_tvalid", "in_tready"), ("s_axil_awvalid", "s_axil_awready"), ("s_axil_wvalid", "s_axil_wready"),
              ("s_axil_arvalid", "s_axil_arready"), ("s_axi_awvalid", "s_axi_awready"),
              ("s_axi_wvalid", "s_axi_wready"), ("s_axi_arvalid", "s_axi_arready")]
CORE_GIVEN = [("s_axil_bvalid", "s_axil_bready"), ("s_axil_rvalid", "s_axil_rready"),
              ("s_axi_bvalid", "s_axi_bready"), ("s_axi_rvalid", "s_axi_rready"), ("out_tvalid", "out_tready")]


class CoreHandshakes:
    """Every core handshake and i_rst_n as the next rising edge of the core clock sees them, by bench cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.cycles = {}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        edge = FallingEdge(dut.clk)
        names = [name for pair in CORE_TAKEN + CORE_GIVEN for name in pair] + ["rst_n"]
        while True:
            await edge
            await ReadOnly()
            self.cycles[self.bench.cycle] = {name: _bit(getattr(dut, name)) for name in names}

    def stop(self):
        self.task.cancel()

    def taken(self, valid, ready, start):
        """First cycle from start with valid and ready both high."""
        return next((cycle for cycle in sorted(self.cycles) if cycle >= start
                     and self.cycles[cycle][valid] == 1 and self.cycles[cycle][ready] == 1), None)

    def first_valid(self, valid, start):
        return next((cycle for cycle in sorted(self.cycles) if cycle >= start and self.cycles[cycle][valid] == 1), None)


def table_word(rng):
    return int(rng.integers(0, 1 << 63)) << 1 | int(rng.integers(0, 2))


def start_accesses(bench, mode, read_address, write_address, word):
    """A register write and read and a table write and read, all started in this cycle."""
    return {
        "write": cocotb.start_soon(bench.write_resp(REGS.MODE, mode)),
        "read": cocotb.start_soon(bench.read_resp(REGS.ID)),
        "table write": cocotb.start_soon(bench.write_table_raw(write_address, word.to_bytes(8, "little"))),
        "table read": cocotb.start_soon(bench.read_table(read_address, 1)),
    }


async def check_accesses(bench, tasks, mode, read_word, write_address, word, when):
    """Outcomes of start_accesses with the timebase stopped: a shadow write also sets the active value."""
    resp = await tasks["write"]
    assert resp == OKAY, f"{when}: MODE write answered {RESP_NAMES[resp]}"
    value, resp = await tasks["read"]
    assert resp == OKAY and value == REGS.ID_VALUE, f"{when}: ID read {value:#x}, {RESP_NAMES[resp]}"
    resp = await tasks["table write"]
    assert resp == OKAY, f"{when}: table write answered {RESP_NAMES[resp]}"
    words, resp = await tasks["table read"]
    assert resp == OKAY and words == [read_word], \
        f"{when}: table read {[hex(w) for w in words]}, {RESP_NAMES[resp]}, expected {read_word:#x}"
    await bench.expect(REGS.MODE_ACTIVE, mode, f"MODE_ACTIVE after the MODE write {when}")
    words, resp = await bench.read_table(write_address, 1)
    assert resp == OKAY and words == [word], f"{when}: table word written reads {[hex(w) for w in words]}"


@bench_test(cycles=30000)
async def test_core_reset_holds_every_port(bench):
    """A core reset under traffic, with every input channel of the core domain valid from its third cycle on:
    no ready and no response valid is high while i_rst_n is low, and o_out_tvalid is low from the first edge
    that samples it. Each channel takes its transfer in the first cycle after the reset as it does in an idle
    cycle later, and the register and table accesses give what the specification says."""
    rng = bench.rng
    config = Config(mode=0, coarse=rng.integers(0, 40, ANTENNAS), coefs=random_coefs(rng), scales=random_scales(rng))
    bank = random_bank(rng)
    run = await bring_up(bench, config, bank, int(rng.integers(0, 1 << 40)))
    lead = int(rng.integers(0, 256))
    stamps = np.arange(first_stamp(bench, lead, 1, run), run.t_start + 2500)
    bench.send(stream(rng, stamps, 1, lead, random_samples(rng, stamps.size), None, (1, 100)))

    # The reset returns ACTIVE_BANK to 0, so the slave addresses bank 1 again, which
    # holds the bank written before the start. Its contents must survive the reset.
    antennas = rng.choice(ANTENNAS, 3, replace=False)
    kept_address, reset_address, idle_address = (32 * (32 * int(a) + int(rng.integers(0, 4))) for a in antennas)
    kept_word = bank.words()[kept_address]

    await bench.until_tb(run.t_start + 64 * 10)
    while not 3 <= len(bench.partial) <= 12:
        await bench.cycles(1)
    handshakes = CoreHandshakes(bench)
    mode, reset_word = int(rng.integers(1, 4)), table_word(rng)
    marks = {}

    def watch(cycle):
        if not bench.core_reset:
            return
        marks.setdefault("low", cycle)
        # The bench drops its own input valid in the first reset cycle
        if cycle > marks["low"]:
            bench.dut.in_tvalid.value = 1
            bench.dut.in_tdata.value = int(rng.integers(0, 1 << 62))
            bench.dut.in_tuser.value = int(rng.integers(0, 1 << 62))
        if cycle == marks["low"] + 2:
            marks["tasks"] = start_accesses(bench, mode, kept_address, reset_address, reset_word)

    def last_reset_cycle():
        bench.send([InBeat(0, None, random_samples(rng, 1)[0], 0, cycle=bench.cycle + 1)])

    bench.watch.append(watch)
    await bench.reset_core(count=12, before_release=last_reset_cycle)
    bench.watch.remove(watch)
    release = bench.release_cycle
    await check_accesses(bench, marks["tasks"], mode, kept_word, reset_address, reset_word, "after the reset")
    assert bench.accepted_raw[-1][0] == release, "input beat of the first cycle after reset not accepted"

    # the same accesses in an idle cycle, for the cycles each channel takes
    await bench.cycles(20)
    idle_mode, idle_word = (mode % 3) + 1, table_word(rng)
    bench.send([InBeat(0, None, random_samples(rng, 1)[0], 0, cycle=bench.cycle + 2)])
    idle_start = bench.cycle
    tasks = start_accesses(bench, idle_mode, reset_address, idle_address, idle_word)
    await check_accesses(bench, tasks, idle_mode, reset_word, idle_address, idle_word, "in an idle cycle")
    handshakes.stop()

    cycles = handshakes.cycles
    low = [cycle for cycle in range(marks["low"], release) if cycles[cycle]["rst_n"] == 0]
    assert low == list(range(marks["low"], release)), f"stimulus: i_rst_n not low over cycles {marks['low']} to {release}"
    for valid, ready in CORE_TAKEN:
        held = [cycle for cycle in low if cycles[cycle][valid] == 1]
        assert len(held) >= len(low) - 3, f"stimulus: {valid} high in {len(held)} of {len(low)} reset cycles"
    wrong = []
    for cycle in low:
        values = cycles[cycle]
        wrong += [f"{ready} {values[ready]} in cycle {cycle}" for _, ready in CORE_TAKEN if values[ready] != 0]
        wrong += [f"{valid} {values[valid]} in cycle {cycle}" for valid, _ in CORE_GIVEN
                  if values[valid] != 0 and (valid != "out_tvalid" or cycle > low[0])]
    assert not wrong, f"core reset from cycle {low[0]} to {low[-1]}: " + ", ".join(wrong[:8])

    late = []
    waits = {}
    for valid, ready in CORE_TAKEN:
        after = handshakes.taken(valid, ready, release)
        rise = handshakes.first_valid(valid, idle_start)
        idle = handshakes.taken(valid, ready, rise)
        assert after is not None and rise is not None and idle is not None, f"no {valid} transfer seen"
        waits[valid] = (after - release, idle - rise)
        if after - release != idle - rise:
            late.append(f"{valid}: {after - release} cycles after the reset, {idle - rise} in an idle cycle")
    bench.log.info("core reset of %d cycles, o_out_tvalid %s in its first; cycles to each transfer after it and "
                   "when idle: %s", len(low), cycles[low[0]]["out_tvalid"], waits)
    assert not late, "first cycle after the core reset: " + "; ".join(late)


@bench_test(cycles=20000)
async def test_link_rx_reset_spans_frame(bench):
    """A receive reset that covers a whole upstream frame, from its ALIGN column to its trailer. The lanes are
    ignored, so that frame goes out local-only, and the frame whose ALIGN column comes in the first cycle after
    the reset is summed."""
    rng = bench.rng
    position = 2
    config = local_config(rng, ROLE_TAIL, position, 2, irq_enable=REGS.IRQ_UP_MISSING)
    side = Link(bench, position, channel=False).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 14
    upstream = [upstream_frame(rng, tick, 2, position - 1) for tick in range(run.t_start, last + 1, 64)]
    hidden, first = upstream[6], upstream[7]
    marks = {}
    due = {}

    def action(cycle):
        if "low" not in marks and due.get("hidden") and side.source.idle:
            side.set_rx_reset(True)
            side.source.send(link.pack_frame(hidden), tag=hidden.tick)
            marks["low"] = cycle
        elif "low" in marks and "high" not in marks and due.get("first") and side.source.idle:
            side.set_rx_reset(False)
            side.source.send(link.pack_frame(first), tag=first.tick)
            marks["high"] = cycle

    side.rx_action = action
    side.feed(upstream, config, skip=(hidden.tick, first.tick))
    send_input(bench, run, last)

    await bench.until_tb(send_tb(config, hidden.tick))
    due["hidden"] = True
    while "low" not in marks:
        await bench.cycles(1)
    await bench.cycles(20)
    in_reset = await bench.read(REGS.STATUS)
    await bench.until_tb(send_tb(config, first.tick))
    due["first"] = True
    while "high" not in marks:
        await bench.cycles(1)
    await bench.cycles(40)
    after_reset = await bench.read(REGS.STATUS)
    await stop_in_readout(bench, run, last)

    assert side.source.starts[hidden.tick] == marks["low"], "stimulus: frame hidden did not start with the reset"
    assert side.source.starts[first.tick] == marks["high"], "stimulus: frame first did not start with the reset's end"
    committed = {frame.tick for frame in side.expected.committed}
    assert first.tick in committed and hidden.tick not in committed, "stimulus: the reset did not fall as planned"
    model = link_model(run, bench, last + 64, side)
    missing = [frame.tick for frame in model.frames if frame.chips == 1]
    assert missing == [hidden.tick], f"model: local-only frames {missing}"
    soft(bench, check_stream, bench.take_packets(), model, run.t_start, last - 64)
    soft(bench, expect, in_reset & REGS.STATUS_RX_IN_RESET, f"STATUS {in_reset:#x} during the receive reset")
    soft(bench, expect, not after_reset & REGS.STATUS_RX_IN_RESET, f"STATUS {after_reset:#x} after the receive reset")
    await check_link_counters(bench, model)
    side.stop()


class TxValid:
    """i_tx_rst_n as the next rising edge of the transmit clock sees it, and o_tx_valid, per link cycle."""

    def __init__(self, bench):
        self.bench = bench
        self.samples = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.bench.dut
        edge = FallingEdge(dut.tx_clk)
        while True:
            await edge
            await ReadOnly()
            self.samples.append((_bit(dut.tx_rst_n), str(dut.tx_valid.value)))

    def stop(self):
        self.task.cancel()

    def check(self):
        """o_tx_valid is all ones after an edge that samples the reset high and all zeros after one that samples it low."""
        wrong = []
        for index in range(1, len(self.samples)):
            reset_high = self.samples[index - 1][0]
            want = "1111" if reset_high else "0000"
            if self.samples[index][1] != want:
                wrong.append(f"link cycle {index}: o_tx_valid {self.samples[index][1]} after i_tx_rst_n {reset_high}")
        assert not wrong, f"{len(wrong)} cycles: " + "; ".join(wrong[:6])


@bench_test(cycles=20000)
async def test_link_tx_reset_pulses(bench):
    """Transmit resets of 1, 2 and 7 link cycles in the middle of frames on the lanes. o_tx_valid follows
    i_tx_rst_n one edge late in every cycle, the lanes carry IDLE from the first cycle after each reset and
    ALIGN with sequence number 0 within five, and every frame read out away from the resets is sent as the
    model has it."""
    rng = bench.rng
    config = local_config(rng, ROLE_HEAD, 0, 1, irq_enable=REGS.IRQ_TX_DROP)
    side = Link(bench, 1).start()
    run = await bring_up(bench, config, random_bank(rng), int(rng.integers(0, 1 << 40)))
    last = run.t_start + 64 * 22
    send_input(bench, run, last)
    lengths = [1, 2, 7]
    pulses = []
    after = []

    def action(cycle, entries):
        frame = side.checker.frame
        if pulses and "high" not in pulses[-1]:
            if cycle - pulses[-1]["low"] == pulses[-1]["length"]:
                side.set_tx_reset(False)
                pulses[-1]["high"] = cycle
                pulses[-1]["high_tb"] = bench.tb
                after.append([])
            return
        if after and len(after[-1]) < 8:
            after[-1].append(entries)
        due = run.t_start + 64 * (4 + 6 * len(pulses))
        if len(pulses) < len(lengths) and bench.tb >= due and frame is not None and len(frame) == 12:
            side.set_tx_reset(True)
            pulses.append({"low": cycle, "low_tb": bench.tb, "length": lengths[len(pulses)]})

    valid = TxValid(bench)
    side.tx_action = action
    while len(after) < len(lengths) or len(after[-1]) < 8:
        assert bench.tb < last, f"only {len(pulses)} transmit resets placed by frame {last}"
        await bench.cycles(8)
    await stop_in_readout(bench, run, last)
    valid.stop()

    soft(bench, valid.check)
    for cycles in after:
        soft(bench, check_after_tx_reset, cycles)
    soft(bench, check_columns, side.checker)
    model = link_model(run, bench, last + 64, side)
    sent = {frame.tick: frame.columns for frame in side.checker.frames}
    expected = dict(zip(model.link_ticks, model.link_frames))
    differing = [tick for tick, columns in sent.items() if tick in expected and columns != expected[tick]]
    soft(bench, expect, not differing, f"frames {differing[:4]} differ from the model")

    # A frame can be lost from about a frame before a reset, when it enters the crossing FIFO,
    # to the FIFO's restart a few tens of cycles after it
    def near_reset(tick):
        readout = tick + READOUT_LAG
        return any(pulse["low_tb"] - 64 - 100 <= readout <= pulse["high_tb"] + 100 for pulse in pulses)

    gone = [tick for tick in range(run.t_start, last, 64) if tick not in sent]
    far = [tick for tick in gone if not near_reset(tick)]
    bench.log.info("transmit resets at TB %s: frames %s not sent", [p["low_tb"] for p in pulses],
                   [(tick - run.t_start) // 64 for tick in gone])
    soft(bench, expect, not far, f"frames {[(t - run.t_start) // 64 for t in far]} not sent, away from every reset")
    drops = await bench.read(REGS.CNT_TX_DROP)
    soft(bench, expect, drops <= len(gone), f"CNT_TX_DROP {drops} with {len(gone)} frames not sent")
    side.stop()
