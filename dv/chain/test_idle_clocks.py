"""Link clocks that a chip's role leaves idle, and a chain stop in the cycle of a readout start."""

import cocotb
from cocotb.triggers import Event
from cocotb.utils import get_sim_time

from chain_env import CHIPS, ROLE_NAMES, SLACK, chain_test, check_sent_frames, chip_settings, send_traffic
from ngp_ctrl_write import busy_phases, clear_tb, write_ctrl_at
from ngp_env import CORE_PERIOD_PS, IRQ_NAMES, REGS, check_stream, irq_bits, random_bank
from ngp_lanes import FrameSource, LaneDriver, classify
from ngp_model.chip import ROLE_HEAD, ROLE_MIDDLE
from ngp_model.frame import Frame, empty_rows
from ngp_model.link import pack_frame
from ngp_sk import Handshakes
from test_stop_restart import read_settled

IDLE_MODE = 2
IDLE_FRAMES = 16
STOP_MODE = 0

# The specification's READOUT_LAG, and the two cycles from a readout start to the
# frame's first row at the aligner output
READOUT_LAG = 35
FIRST_ROW_LAG = READOUT_LAG + 2

COUNTERS = ["CNT_IN_LATE", "CNT_IN_EARLY", "CNT_IN_TS", "CNT_UNDERRUN", "CNT_CLAMP", "CNT_RX_CRC", "CNT_RX_ALIGN",
            "CNT_RX_LANE_OVF", "CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL", "CNT_UP_MODE", "CNT_UP_MATCH",
            "CNT_TX_DROP", "CNT_PKT_DROP", "CNT_PKT_SENT", "CNT_FRAMES"]
UP_COUNTERS = ["CNT_UP_MISSING", "CNT_UP_STALE", "CNT_UP_FULL", "CNT_UP_MODE", "CNT_UP_MATCH", "CNT_FRAMES"]


def role_ctrl(role, position):
    return role << REGS.CTRL_ROLE_SHIFT | position << REGS.CTRL_POSITION_SHIFT


async def together(*coroutines):
    tasks = [cocotb.start_soon(coroutine) for coroutine in coroutines]
    return [await task for task in tasks]


# held link domains

async def leave_receiver_mid_frame(bench, source_sequence, columns=24):
    """Aligns the head's receiver in the middle role, then stops i_rx_clk for good inside a frame.

    The receive domain keeps its reset released, so it holds the aligned search state and a
    frame in progress, after one frame with a wrong CRC. A domain reset would clear all of it.
    """
    head = bench.head
    await head.write(REGS.CTRL, role_ctrl(ROLE_MIDDLE, 1))
    source = FrameSource(sequence=source_sequence)
    driver = LaneDriver(head.dut.rx_clk, head.dut.rx_data, head.dut.rx_ctrl, head.dut.rx_valid, source=source)
    driver.start()

    # aligned on the ALIGN columns alone
    for _ in range(20):
        await bench.cycles(32)
        if await head.read(REGS.STATUS) & REGS.STATUS_RX_ALIGNED:
            break
    else:
        raise AssertionError("stimulus: the head's receiver did not align in the middle role")

    # one frame with a wrong CRC, then one cut after its first columns
    frame = Frame(tick=64 * int(bench.rng.integers(1 << 20, 1 << 30)), rows=empty_rows())
    broken = pack_frame(frame)
    broken[-1] ^= 1 << 480
    source.send(broken, tag="crc")
    await bench.cycles(150)
    crc_errors = await head.read(REGS.CNT_RX_CRC)

    stopped = Event()

    def cut(cycle, entries):
        start = source.starts.get("cut")
        if start is not None and source.cycle - start == columns and not stopped.is_set():
            bench.clocks[(0, "rx_clk")].stop()
            stopped.set()

    driver.tap = cut
    frame.tick += 64
    source.send(pack_frame(frame), tag="cut")
    await stopped.wait()
    driver.stop()
    await bench.cycles(8)
    status = await head.read(REGS.STATUS)
    assert status & REGS.STATUS_RX_ALIGNED, \
        f"stimulus: head STATUS {status:#x} in the middle role after i_rx_clk stopped"
    bench.log.info("head i_rx_clk stopped %d columns into a frame, aligned, CNT_RX_CRC %d in the middle role",
                   columns, crc_errors)


async def leave_transmitter_mid_frame(bench, columns=24):
    """Runs the tail as a head until its transmitter is inside its first frame, then stops i_tx_clk for good."""
    tail = bench.tail
    await tail.write(REGS.CTRL, role_ctrl(ROLE_HEAD, 0))
    t_start = await tail.start_timebase(512 * int(bench.rng.integers(1 << 20, 1 << 30)) + 511)
    stopped = Event()
    seen = {"data": None}

    def cut(cycle, entries):
        if stopped.is_set() or None in entries:
            return
        kinds = {classify(*entry)[0] for entry in entries}
        if kinds == {"ALIGN"}:
            seen["data"] = 0
        elif kinds == {"DATA"} and seen["data"] is not None:
            seen["data"] += 1
            if seen["data"] == columns:
                bench.clocks[(2, "tx_clk")].stop()
                stopped.set()
        else:
            seen["data"] = None

    bench.monitors[2].sinks.append(cut)
    while not stopped.is_set():
        assert tail.tb < t_start + 600, f"stimulus: no frame on the tail's lanes by TB {tail.tb}"
        await tail.cycles(16)

    # stopped again before the core reset
    await tail.write(REGS.CTRL, role_ctrl(ROLE_HEAD, 0))
    bench.log.info("tail i_tx_clk stopped %d columns into frame %d", columns, t_start)


def chip_model(chip, run, end, stop, upstream=(), events=None):
    """A chip's model run alone, with the upstream frames committed and the link events, stopped at stop."""
    model = run.config.model()
    model.enable(run.load)
    for arm_tb, tick, bank in run.switches:
        model.arm_switch(arm_tb, tick, bank)
    model.add_beats(chip.model_beats())
    for frame in upstream:
        model.add_upstream(frame)
    if events:
        model.add_link_events(**events)
    model.stop(stop)
    model.run(end)
    return model


async def read_status(bench):
    """STATUS of every chip, with its TB and whether the receiver model upstream of it is aligned."""
    reads = []
    for index, chip in enumerate(bench.chips):
        status = await chip.read(REGS.STATUS)
        aligned = index > 0 and bench.links[index - 1].expected.aligned
        reads.append((status, chip.tb, aligned))
    return reads


def expected_status(model, tb, running, aligned):
    """STATUS of a chip with bank 1 switched in and no load armed."""
    status = REGS.STATUS_TB_RUNNING | REGS.STATUS_ACTIVE_BANK | REGS.STATUS_TABLE_VALID
    status |= REGS.STATUS_RUNNING * running | REGS.STATUS_RX_ALIGNED * aligned
    epoch, switch = model.pending_at(tb)
    return status | REGS.STATUS_EPOCH_PENDING * epoch | REGS.STATUS_SWITCH_PENDING * switch


async def run_with_idle_clocks(bench):
    """A run in mode 2 from a core reset. Every chip's STATUS, counters and IRQ_STATUS equal the
    specification's, and the tail's packets the model's."""
    rng = bench.rng
    await bench.cycles(8)
    for index, chip in enumerate(bench.chips):
        status = await chip.read(REGS.STATUS)
        if status:
            bench.finding(f"{ROLE_NAMES[index]} STATUS {status:#x} after the core reset, expected 0")
    baseline = [dict(link.expected.counters) for link in bench.links]

    # a run in mode 2 on every chip
    configs = [chip_settings(bench, index, IDLE_MODE, rng) for index in range(CHIPS)]
    for config in configs:
        config.irq_enable = irq_bits(IRQ_NAMES)
    banks = [random_bank(rng) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    t_start = runs[0].t_start
    last = t_start + 64 * (IDLE_FRAMES - 1)
    send_traffic(bench, runs, last + 64 * 6 + SLACK, rng)
    await bench.wait_frames(last)
    running = await read_status(bench)

    # every chip stopped in one window clear of its readouts
    stop = clear_tb(bench.tb + 8, busy_phases(configs[-1].hold, True))
    windows = await together(*(write_ctrl_at(chip, stop, config.ctrl) for chip, config in zip(bench.chips, configs)))
    await bench.cycles(600)
    values = [await read_settled(chip, busy_phases(config.hold, True), COUNTERS + ["IRQ_STATUS"])
              for chip, config in zip(bench.chips, configs)]
    stopped = await read_status(bench)
    for index, chip in enumerate(bench.chips):
        try:
            await chip.check_irq_line()
        except AssertionError as error:
            bench.finding(f"{ROLE_NAMES[index]}: {error}")

    # expectation, each chip's model run alone and the frames summed
    end = windows[0][0] + 64 * 8
    models = []
    for index, (chip, run, window) in enumerate(zip(bench.chips, runs, windows)):
        upstream, events = [], None
        if index:
            link = bench.links[index - 1]
            upstream = [frame.to_model() for frame in link.expected.committed]
            moved = {name: value - baseline[index - 1][name] for name, value in link.expected.counters.items()}
            events = {"released": moved["CNT_RX_CRC"], "align_losses": moved["CNT_RX_ALIGN"],
                      "overflows": moved["CNT_RX_LANE_OVF"]}
        models.append(chip_model(chip, run, end, window[0] + 1, upstream, events))
    bench.last_models = models
    sent, expected = bench.expectation(models)
    bench.soft(check_stream, bench.tail.packets, expected, t_start, last)
    check_sent_frames(bench, sent, t_start, last)

    for index, model in enumerate(models):
        name = ROLE_NAMES[index]
        for (status, tb, aligned), when in ((running[index], "while running"), (stopped[index], "after the stop")):
            want = expected_status(model, tb, when == "while running", aligned)
            if status != want:
                bench.finding(f"{name} STATUS {status:#x} at TB {tb} {when}, expected {want:#x}")
        wrong = []
        for counter in COUNTERS:
            value, (first, final) = values[index][counter]
            want = {model.counters_at(tb)[counter] for tb in (first, final + 1)}
            assert len(want) == 1, f"stimulus: {name} {counter} moves in the model during its read"
            want = want.pop()
            if value != want:
                wrong.append(f"{counter} read {value}, model {want}")
        irq, _ = values[index]["IRQ_STATUS"]
        want = irq_bits(model.irq_status)
        if irq != want:
            wrong.append(f"IRQ_STATUS read {irq:#x}, model {want:#x}")
        if wrong:
            bench.finding(f"{name} after the stop: " + "; ".join(wrong))
        bench.log.info("%s STATUS %#x running, %#x stopped, counters %s", name, running[index][0], stopped[index][0],
                       {counter: value for counter, (value, _) in values[index].items() if value})


@chain_test(cycles=12000)
async def test_idle_link_clocks(bench):
    """The head's i_rx_clk and the tail's i_tx_clk stopped for good inside a frame, then a core reset and a run."""
    bench.probing = False
    await together(leave_receiver_mid_frame(bench, bench.random.randrange(256)), leave_transmitter_mid_frame(bench))
    await together(*(chip.reset_core(count=12) for chip in bench.chips))
    await run_with_idle_clocks(bench)


# a stop placed to the cycle

async def leads(chip, seen):
    """Cycles from a register read and a write, each called at a falling edge, to their handshakes on an idle bus."""
    await chip.until_tb(chip.tb + 4)
    start = chip.tb
    value = await chip.read(REGS.IRQ_ENABLE)
    read = seen.reads[-1][0] - start
    await chip.until_tb(chip.tb + 4)
    start = chip.tb
    await chip.write(REGS.IRQ_ENABLE, value)
    assert seen.address[-1] == seen.data[-1], \
        f"stimulus: aw handshake at TB {seen.address[-1]}, w handshake at {seen.data[-1]}"
    return read, seen.address[-1] - start


async def read_at(chip, seen, lead, address, tb):
    """Reads with the ar handshake aimed at TB tb; returns the value and the TB of the handshake."""
    assert chip.tb <= tb - lead, f"stimulus: TB {chip.tb} is too late for a read at {tb}"
    await chip.until_tb(tb - lead)
    count = len(seen.reads)
    value = await chip.read(address)
    return value, seen.read_since(count, address)


async def write_at(chip, seen, lead, address, value, tb):
    """Writes with the aw and w handshakes aimed at TB tb; returns the TB of each and the time of the aim."""
    assert chip.tb <= tb - lead, f"stimulus: TB {chip.tb} is too late for a handshake at {tb}"
    await chip.until_tb(tb - lead)
    count = len(seen.address)
    await chip.write(address, value)
    assert len(seen.address) == count + 1, f"stimulus: {len(seen.address) - count} aw handshakes for one write"
    return seen.address[-1], seen.data[-1], get_sim_time("ps") - (chip.tb - tb) * CORE_PERIOD_PS


async def start_every_chip(bench, configs, tb):
    """Sets ENABLE on every chip in one window clear of a 512 boundary; returns the common T_START."""
    tb = clear_tb(tb, set(), boundary=512)
    windows = await together(*(write_ctrl_at(chip, tb, config.ctrl | REGS.CTRL_ENABLE)
                               for chip, config in zip(bench.chips, configs)))
    blocks = {last // 512 for _, last in windows}
    assert len(blocks) == 1 and {first // 512 for first, _ in windows} == blocks, \
        f"stimulus: the chips start in different blocks of 512, {windows}"
    return 512 * (blocks.pop() + 3)


def frames_before(first, stop, lag):
    """Frames from first whose event at TB f + lag comes before the stop cycle."""
    return max(0, (stop - 1 - lag - first) // 64 + 1)


@chain_test(cycles=12000)
async def test_stop_at_readout_start(bench):
    """Every chip stopped by CTRL writes whose handshakes come one cycle before the tail's readout start of
    frame g, then started again and stopped with the handshakes in the cycle before it, so that the stop
    cycle of the tail is that readout start. The middle's stop lands the same way on frame g + 256.
    Either way frame g is not read out, and it is discarded as stale while stopped."""
    rng = bench.rng
    bench.probing = False
    configs = [chip_settings(bench, index, STOP_MODE, rng) for index in range(CHIPS)]
    banks = [random_bank(rng) for _ in range(CHIPS)]
    runs = await bench.bring_up(configs, banks, int(rng.integers(1 << 32, 1 << 40)))
    handshakes = [Handshakes(chip) for chip in bench.chips]
    read_leads, write_leads = zip(*await together(*(leads(chip, seen) for chip, seen in zip(bench.chips, handshakes))))
    holds = [config.hold for config in configs]
    totals = {index: dict.fromkeys(UP_COUNTERS, 0) for index in (1, 2)}
    first_tick = runs[0].t_start

    for case, (name, early) in enumerate((("one cycle before the readout start", 1), ("at the readout start", 0))):
        if case:
            first_tick = await start_every_chip(bench, configs, bench.tb + 16)
        frame = first_tick + 64 * 3
        aim = frame + holds[-1] + READOUT_LAG - 1 - early
        # A CTRL read of the head in the handshake cycle, then in the cycle after it, pins
        # the first cycle in which ENABLE reads 0.
        look = aim + 1 - early
        reading = cocotb.start_soon(read_at(bench.head, handshakes[0], read_leads[0], REGS.CTRL, look))
        results = await together(*(write_at(chip, seen, lead, REGS.CTRL, config.ctrl, aim) for chip, seen, lead, config
                                   in zip(bench.chips, handshakes, write_leads, configs)))
        for index in range(CHIPS):
            address, data, _ = results[index]
            assert address == data == aim, \
                f"stimulus: {ROLE_NAMES[index]} CTRL handshakes at TB {address} and {data}, aimed at {aim}"
        ctrl, seen_tb = await reading
        assert seen_tb == look and bool(ctrl & REGS.CTRL_ENABLE) == bool(early), \
            f"stimulus: head CTRL {ctrl:#x} read at TB {seen_tb}, the write's handshake at {aim}"
        stop = aim + 1
        stop_time = results[0][2]

        # the stopped schedule passes every upstream frame sent before the stops
        await bench.until_tb(stop + 700)
        for index in (1, 2):
            chip, hold, link = bench.chips[index], holds[index], bench.links[index - 1]
            committed = sorted(tick for tick in link.committed if tick >= first_tick)
            assert committed and committed[-1] + hold + READOUT_LAG + 16 < chip.tb, \
                f"stimulus: {ROLE_NAMES[index]} frame {committed[-1:]} not yet passed by the schedule at TB {chip.tb}"
            target = frame + holds[-1] - hold
            assert target + hold + READOUT_LAG == stop + early, f"stimulus: stop at TB {stop} for frame {target}"
            handled = frames_before(first_tick, stop, hold + READOUT_LAG)
            unread = [tick for tick in range(first_tick, first_tick + 64 * handled, 64) if tick not in committed]
            assert not unread, f"stimulus: {ROLE_NAMES[index]} frames {unread} were not committed before their readout"
            done = link.completions.get(target)
            assert target in committed and done is not None and done < stop_time - 32 * CORE_PERIOD_PS, \
                f"stimulus: {ROLE_NAMES[index]} upstream frame {target} not committed well before the stop"
            totals[index]["CNT_UP_MATCH"] += handled
            totals[index]["CNT_UP_STALE"] += sum(1 for tick in committed if tick + hold + READOUT_LAG >= stop)
            totals[index]["CNT_FRAMES"] += frames_before(first_tick, stop, hold + FIRST_ROW_LAG + 63)
            values = await read_settled(chip, busy_phases(hold, True), UP_COUNTERS)
            wrong = [f"{counter} read {value}, expected {totals[index][counter]}"
                     for counter, (value, _) in values.items() if value != totals[index][counter]]
            if wrong:
                bench.finding(f"{ROLE_NAMES[index]} stopped {name} (frame {(target - first_tick) // 64} of its run): "
                              + "; ".join(wrong))
            bench.log.info("%s stopped %s of frame %d, TB %d: %s", ROLE_NAMES[index], name, target, stop,
                           {counter: value for counter, (value, _) in values.items()})
