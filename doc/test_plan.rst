Test plan
#########

Every bench runs in the simulator and in Verilator on fixed seeds, from a
random start state, with the concurrent assertions of the RTL and of the
testbench tops switched on. Expected values come from the bit-accurate NumPy
model in ``dv/model``, which was written from the specification without the
RTL, or from the float64 reference beside it. ``make test`` runs every bench.

Top level
=========

The top-level bench drives one chip through its ports alone, with
cocotbext-axi on both slaves, register addresses taken from the software
header, and a cycle watchdog in every test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``test_registers``
     - reset values, read-write and W1C behaviour, SLVERR on unmapped and
       read-only addresses, role and position refused while enabled
   * - ``test_full_rate_bitexact``
     - mode 0, random delays, tables, gains, coefficients and flags, over
       20,000 cycles: every packet bit-exact, input ready never low
   * - ``test_flags_and_missing``
     - flags on single samples and gaps, count sums and underrun counts
   * - ``test_input_checks``
     - late, early and bad-timestamp frames among good ones, with counters
       and interrupts
   * - ``test_mac_backpressure``
     - random MAC ready with no loss
   * - ``test_long_stall_drop``
     - whole-packet drops during a long MAC stall
   * - ``test_core_reset_mid_traffic``
     - a core reset under traffic, an access in the first cycle after it and
       bit-exact output after the restart
   * - ``test_delay_probe``
     - offset, mu and weights of random pairs and ticks equal to the model
   * - ``test_table_switch_under_traffic``
     - a switch at a block edge that reverses the delay rate, and a late arm
   * - ``test_tail_role_local_only``
     - the tail role without upstream, every frame flagged and held exactly
       ``256 * P`` cycles longer
   * - ``test_tail_saturation``
     - a coherent full-scale source saturating the tail
   * - ``test_epoch_shadow_refused``
     - shadow writes and a second arm refused while an epoch is pending
   * - ``test_mode_change_epoch``
     - mode changes at epochs under traffic with input leads of 0, 64 and 255
       ticks
   * - ``test_fractional_delay_accuracy``
     - the fractional-delay error of a SciPy-designed set against float64
   * - ``test_beam_snr``
     - beam SNR of a noise-like point source against float64
   * - ``test_full_rate_mode1`` to ``test_full_rate_mode3``
     - modes 1 to 3 in the single role over 20,000 cycles, as
       ``test_full_rate_bitexact`` does for mode 0

Chain
=====

The chain bench (``dv/chain``) puts three chips under one top, on one core
clock and one sync, each with its own input stream, tables, settings and MAC
port. The lanes of each chip reach the next chip through the lane channel
model of ``dv/lib/ngp_lanes.py``, with a random skew of 0 to 32 link cycles
per lane, idle and bubble jitter, and link clocks one picosecond (about 390
ppm) off the nominal period either way. The chips sit at positions 0, 1 and
2, or at 13, 14 and 15, where the first chip is a middle chip with no
upstream (the head role needs position 0) and the tail holds its rows for
3,840 cycles.

We run each chip's model alone and add the frames as the specification says,
so the expected tail packets are the sum of the three chips and the tail's own
scaling. A word-level model of the receiver is fed the very words each
receiver gets, and it tells which upstream frames can be committed. Every
test also checks the frames each transmitter sends against the same sums,
the column rules of the transmitters, input ready in every cycle, the delay
probe of every chip on random pairs and ticks against its model, and has a
cycle watchdog.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``test_full_rate_mode0`` to ``test_full_rate_mode3``
     - each mode at positions 0 to 2 over 20,000 cycles: every frame summed,
       tail packets bit-exact, nothing dropped or stale
   * - ``test_full_rate_far_mode0``, ``test_full_rate_far_mode3``
     - the same at positions 13 to 15
   * - ``test_crc_error``, ``test_slipped_word``,
       ``test_lane_alignment_loss``
     - bit flips, repeated, dropped and inserted words mid-frame on either
       link: the frame hit loses only its upstream part, the receive counters
       equal the receiver model's, and a control bit flipped on a data word
       costs nothing
   * - ``test_chain_beam_snr``,
       ``test_chain_fractional_delay_accuracy``
     - the accuracy targets through the chain, against float64
   * - ``test_mu_wrap_switch_mode0``, ``test_mu_wrap_switch_mode3``
     - mu wrapping just before a block edge where a switch reverses the
       delay rate, probed on both sides of the edge
   * - ``test_tail_saturation``
     - a coherent full-scale tone on all 48 antennas, with the saturation
       counters of the tail
   * - ``test_wrong_position``
     - the tail at the middle's position rejects every frame by its header
   * - ``test_stale_status``
     - the head's timebase loaded 256 ticks behind: every frame reaches the
       middle stale and ``STATUS.UP_STALE`` is set
   * - ``test_mode_changes_from_0``, ``test_mode_changes_from_3``,
       ``test_mode_changes_from_1``, ``test_mode_changes_back_to_0``
     - the twelve mode changes, three per test, under traffic at positions
       13 to 15, with the epoch pending and shadow writes refused for the
       tail's whole hold
   * - ``test_middle_rx_reset``, ``test_middle_tx_reset``,
       ``test_middle_core_reset``
     - a reset of one domain of the middle chip under traffic: each tail
       frame is the full sum or the sum without what the reset cut, only
       near the reset, and the chain recovers by itself (after a core reset,
       by the configuration and timebase load the specification asks for)
   * - ``test_skew_window_edge``
     - the middle-to-tail link delayed a little more on each frame, down to
       one link cycle: frames that arrive in time are added, later ones go
       out local-only and are discarded as stale, and no later arrival is
       added while an earlier one was refused

Units
=====

The units with their own benches are the wrappers, the ingest, the branch
filters, the beam lanes with the adder tree, the model engine, the phasor, the
aligner, the tail, the control unit and the two link units. Each bench checks
its unit against the model's functions for that step and carries the unit's
directed cases: the buffer limits and epochs of the ingest, mu wrapping and
rate reversal in the lanes, bursts, errors and switch edges of the table
slave, epochs that raise and lower the mode in the engine, every case that the
Murphi models of the aligner produced, and the crossing FIFO's resets of
either or both sides at seventeen clock ratios and phases.

The control unit's bench drives ``ngp_ctrl`` alone and checks every counter,
interrupt and register read against an event model in every cycle, with the
register map taken from the software header.

The link benches drive their unit through the lane channel model of
``dv/lib/ngp_lanes.py`` and check every CRC against ``zlib.crc32``.

* ``link_tx``: frames bit-exact in the head and middle roles in every mode,
  link clocks 390 ppm off, ALIGN spacing and IDLE fill, IDLE and ALIGN only in
  the other roles, 120 frames at full rate with no drop, and resets of either
  side mid-frame with a row in the first cycle after a core reset.
* ``link_rx``: a clean link, skew and jitter with either clock faster, a
  corrupted ALIGN sequence number with zero skew and with one lane 32 link
  cycles late or early, a flipped control bit, dropped, inserted and repeated
  data words, lanes coming up at different times, random bit errors, lane
  overflow, bad CRC and header, a full crossing FIFO, resets of either side
  mid-frame, the roles that ignore the lanes, every counterexample of the
  search model at full size, and four random fault campaigns compared with a
  word-level model of the search.

Top-level link tests
====================

``dv/top/test_link.py`` runs one chip with its lanes on the channel model.
The head and middle roles send frames that are checked column by column
against the model, and the middle and tail roles receive frames that the model
builds, with tail packets bit-exact. ``test_link_bad_frames`` puts sixteen
kinds of lane fault on received frames, and each costs only its frame's
upstream part. ``test_link_lane_dark``, ``test_link_rx_reset`` and
``test_link_tx_reset`` cover a dark lane and a reset of each link domain alone
under traffic. ``dv/top/test_start_stop.py`` compares a stop and restart, a
timebase load while running and random MAC stalls with the model.

Simulators and CI
=================

Every bench is built and run in both simulators. The long runs of the
top-level and chain benches are the exception, because the simulator takes
five to ten times as long as Verilator over them, and in the simulator they
were most of the CPU time of ``make ci``. They run on Verilator only, and the
simulator still builds both benches and runs their other tests. ``make test
ALL_SIMS=1`` runs them in both simulators.

.. list-table::
   :header-rows: 1

   * - Bench
     - Tests run on Verilator only
   * - top level
     - ``test_full_rate_bitexact``, ``test_full_rate_mode1`` to
       ``test_full_rate_mode3`` (20,000 cycles each), ``test_mode_change_epoch``,
       ``test_stop_and_restart``, ``test_timebase_load_while_running``
   * - chain
     - every test but ``test_tail_saturation``, ``test_wrong_position``,
       ``test_stale_status``, ``test_crc_error``, ``test_slipped_word`` and
       ``test_lane_alignment_loss``, which run in both

The chain bench holds three chips. Built flat, Verilator verilated and
compiled the chip three times, which took about 5,500 CPU seconds. We now
build ``ngp_top`` as a hierarchical block (``dv/tb/ngp_top_hier.vlt``), which
is compiled once into a library and instantiated three times.

Such a block keeps its own copies of its ports, and they start from random
values like every other register. Its first evaluation at time 0 can therefore
see a clock edge while its reset copy is high, and the chip's assertions fired
on the random state. The bench wrapper holds the chip's three resets low for
the first nanosecond to avoid this. Every test resets the chip for many cycles
after that anyway.

Every Verilator build of ``make test`` also counts lines and branches, so the
models that pass or fail the tests are the ones that give the coverage
figures. There are two exceptions. The mutants are built without it, and so is
the chain, because the hierarchical model crashed while writing its coverage
data at the end of a run in which all 24 tests had passed. The top-level bench
is still built flat, with coverage, and it covers the chip. Building it as the
same hierarchical block would let the compiler cache serve the chain's build,
but we expect it to meet the same crash, and that was not tried to the end.

The figures below were measured on a shared 8-core machine with a load
average of 20 to 30 from other work, so the wall times are long and noisy. The
CPU times are user plus system time. Each build and run is the command that
``make test`` gives ``tools/cocotb_bench.py`` for it, run alone, except where
the table says ``make test``.

.. list-table::
   :header-rows: 1

   * - Step
     - CPU time
     - Wall time
   * - Chain, Verilator build, flat, before
     - about 5,500 s
     -
   * - Chain, Verilator build, hierarchical, with coverage, empty cache
     - 1,648 s
     - 1,740 s on 2 cores
   * - Chain, Verilator build, hierarchical, chip from the cache
     - 85 s
     - 82 s on 2 cores
   * - Chain, all 24 tests on Verilator, in two parts
     - 1,110 s and 1,198 s
     - 1,253 s and 1,353 s, one core each
   * - Chain, ``test_wrong_position`` alone, Verilator and simulator
     - 
     - 38 s and 234 s
   * - Top level, Verilator build, flat, without coverage
     - 1,180 s
     - 1,273 s on 2 to 3 cores
   * - Verilator run library and cocotb's main file, in every build before the cache
     - 27.5 s
     - 
   * - Control bench, Verilator build and run, without and with coverage (``make test``)
     - 49 s and 56 s
     - 54 s and 64 s on one core
   * - Chain, Verilator build, hierarchical, without coverage, empty cache (``make ci``)
     - 1,807 s
     - 1,972 s on 2 cores
   * - Chain, the six short tests in the simulator, in two parts (``make ci``)
     - 373 s and 372 s
     - 1,317 s and 844 s on 2 cores
   * - Unit benches, both simulators (``make test`` of the eleven unit benches)
     - 1,025 s
     - 739 s on 3 cores
   * - Mutants, 38 of 38 killed (the command of ``make mutants-ci``, with the product passes of the run above)
     - 238 s
     - 512 s on 3 cores
