Test plan
#########

Every bench runs on fixed seeds, from a random start state, with the
concurrent assertions of the RTL and of the testbench tops switched on.
Expected values come from the bit-accurate NumPy model in ``dv/model``, which
was written from the specification without the RTL, or from the float64
reference beside it. ``make test`` runs every bench.

Every assertion must hold in every cycle after a reset of any length of any
domain, one edge included. A register that the reset leaves loads at every
reset edge, so in the first cycles after a short reset it can still hold a
value formed before it, while the registers that the reset clears are already
at their reset values. An assertion that reads both is stated over the
registers that its value is formed from (the beam lane's output against the
contribution bit of the cycle before), or it is qualified by the reset's own
past over exactly the cycles it reaches, with ``$past(i_rst_n)`` for one cycle
and ``i_rst_n [* D] ##1`` for ``D``. Assertions that look back with ``$past``
or ``$changed`` are qualified the same way. Every unit bench, the top level
and the chain reset each domain for one to a few edges in traffic and just
after a stop.

Simulators and CI
=================

Every test of every bench is written for both simulators, and ``make
regress`` runs them all in both. It is due before each release and after any
change to the datapath. CI runs ``make test``, which must fit in an hour on
two cores, so it leaves out runs that repeat what it already checks:

.. list-table::
   :header-rows: 1

   * - Bench
     - ``make test`` (CI)
     - ``make regress`` adds
   * - units
     - every test in both simulators
     -
   * - top level
     - every test on Verilator, and ``test_table_end_decerr`` in the simulator
     - every other test in the simulator
   * - chain
     - every test on Verilator but the full-rate runs in modes 1 and 2 of
       either input width (``test_full_rate_mode1``,
       ``test_full_rate_mode2``, ``test_width4_full_rate_mode1`` and
       ``test_width4_full_rate_mode2``), and ``test_wrong_position`` in the
       simulator
     - the chain's modes 1 and 2 on Verilator, every other test in the
       simulator

The top-level and chain tests take five to ten times as long in the
simulator as on Verilator, and in the simulator they were a fifth of the CPU
time of ``make ci``. The one short test that each runs there still compiles
the chip, or the chain's three chips, in the simulator, so a construct that
only the simulator refuses fails CI. The chain's full-rate runs in modes 1 and
2 are left to ``make regress`` because the single-role runs check those modes
at full rate, the chain's runs in modes 0 and 3 check the sums over the
links, and the chain's mode-change tests pass through modes 1 and 2. The same
holds for the 4-bit runs, whose single-role twins in modes 1 and 2 run in CI.
The Makefile holds these lists
(``NAME.SIM.ci`` and ``NAME.regress``), so a new test of either bench runs on
Verilator in CI without further change. The test tables below give, for each
test, where CI runs it.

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

Build and run times
-------------------

The figures below were measured on a shared 8-core machine with a load
average of 20 to 30 from other work, so the wall times are long and noisy. The
CPU times are user plus system time. Each build and run is the command that
``make test`` gives ``tools/cocotb_bench.py`` for it, except where the table
says ``make test``.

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
   * - SK bench, Verilator run on a built model with coverage, and the
       simulator (``make test BENCH=sk JOBS=2``)
     - 73 s and 113 s
     - 136 s and 177 s on 2 cores
   * - SK bench, ``test_random_long`` on Verilator and in the simulator
       (``make test BENCH=sk JOBS=2 COCOTB_TEST_FILTER=test_random_long``)
     - 63 s and 110 s
     - 131 s and 179 s on 2 cores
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
   * - Mutants, 45 of 47 killed and 2 waived, 4-bit RTL (``dv/mutants/run.py --jobs 3``, product runs included)
     -
     - 840 s on 3 cores
   * - Top level, Verilator build with coverage, empty cache, per-cycle code at
       -Os (the default), -O1 and -O0, beside other builds on 4 cores
     - 2,004 s, 478 s and 293 s
     -
   * - Top level, ``test_full_rate_bitexact`` and ``test_full_rate_mode3`` on
       Verilator, on each of those three models
     - 72 s, 41 s and 252 s
     -
   * - Chain, Verilator build, hierarchical, without coverage, empty cache,
       per-cycle code at -O1
     - 524 s
     - 774 s on 4 cores
   * - Chain, ``test_full_rate_mode0`` on Verilator at -O1, before and after the
       lane monitors read each reset once a cycle and the chips keep their
       port handles
     - 162 s and 155 s
     - 775 s and 753 s on 4 shared cores
   * - Top level, ``test_table_end_decerr`` in the simulator (compile included)
     - 17 s
     - 167 s
   * - Chain, ``test_wrong_position`` in the simulator (compile included)
     - 139 s
     - 1,283 s
   * - Chain, ``test_width4_chain_beam_snr``,
       ``test_width4_chain_fractional_delay_accuracy``,
       ``test_width4_link_faults`` and ``test_width4_middle_of_other_width``,
       each alone on Verilator (``make test`` with a test filter)
     - 118 s, 164 s, 83 s and 107 s
     - 120 s, 164 s, 88 s and 116 s on 2 cores
   * - Chain, ``test_width4_full_rate_mode1`` and
       ``test_width4_full_rate_mode2`` on Verilator, in one run with three
       other tests (``make test`` with a test filter)
     -
     - 408 s and 459 s
   * - Chain, ``test_width4_link_faults`` in the simulator, compile included
       (``make test`` with a test filter)
     - 106 s
     - 104 s on 2 cores
   * - Chain, ``test_full_rate_mode0`` on Verilator, with the chip's units
       visible (``--public-depth 1``), with the toplevel's signals alone, then
       with the model's buffer reads a segment at a time and its rows packed
       through bytes, and on the commit before the 4-bit input
     - 460 s, 156 s, 113 s and 153 s
     - one core each
   * - Chain, Verilator build, hierarchical, toplevel's signals alone, empty
       cache (``make test BENCH=chain SIM=verilator``)
     - 559 s
     - 515 s on 2 cores
   * - Chain, the 26 tests of CI on Verilator in four parts (``make test
       BENCH=chain SIM=verilator``), toplevel's signals alone, then with the
       model's buffer reads a segment at a time, then with its rows packed
       through bytes
     - 1,903 s, 1,801 s and 1,513 s in all
     - about 760 s on 2 cores at the end, two parts at a time
   * - Top level, Verilator build with coverage, toplevel's signals alone,
       empty cache
     - 765 s
     - 508 s on 2 cores
   * - Top level, the 60 tests on Verilator in four parts (``make test
       BENCH=top SIM=verilator``), with the chip visible, with the toplevel's
       signals alone, and then with the model's faster buffer reads and row
       packing
     - 661 s, 567 s and 489 s in all
     - 246 s on 2 cores at the end, two parts at a time
   * - Eight unit benches on Verilator, build and run (``make test``), with
       every signal visible and with ``--ports-only``
     - 612 s and 482 s
     -
   * - Aligner, receiver and wrapper benches on Verilator, build and run
       (``make test``)
     - 269 s
     -
   * - The eleven unit benches on Verilator, build and run (``make test``),
       per-cycle code at -Os and at -O1
     - 751 s and 373 s
     - 191 s on 2 cores at -O1
   * - Every bench in the simulator, with the short top-level and chain tests
       (``make test`` with ``SIM`` set to the simulator)
     - 926 s
     -
   * - ``make lint``, ``make elab`` and ``make coverage``
     - 34 s, 2 s and 4 s
     -
   * - ``make mutants-ci``, 45 of 47 killed and the two equivalent rows
       waived, every bench at -O1, with the product passes of ``make test``
     - 603 s
     - 737 s on 2 cores
   * - ``make mutants-ci``, the whole table of 55 rows (50 killed, 3 proved
       equal, 2 waived), in ``.ci/run`` on 2 cores, by the rows' own times
     - 1,392 s in all
     -
   * - Chain, Verilator build, hierarchical, toplevel's signals alone, empty
       cache, beside the top-level build, without and with the alias limits
       below (``make test BENCH="chain top" SIM=verilator`` on 2 cores)
     - 680 s and 479 s
     - 713 s and 481 s
   * - Top level, Verilator build with coverage, toplevel's signals alone,
       empty cache, beside the chain's build, without and with the alias
       limits (the same command)
     - 810 s and 574 s
     - 794 s and 543 s
   * - Chain, the 26 tests of CI on Verilator in four parts, with the model's
       rows packed through bytes, on the model built without the alias limits,
       and in two runs on the model built with them (the same command, then
       ``make test SIM=verilator``)
     - 1,456 s, then 1,464 s and 1,372 s in all
     -
   * - Top level, the 65 tests of CI on Verilator in four parts, on the same
       models and in the same runs
     - 396 s, then 418 s and 389 s in all
     -
   * - Every bench on Verilator in the new order, the top-level and chain
       models from the cache (``make test SIM=verilator`` on 2 cores)
     - 2,319 s
     - 1,164 s, both cores busy until the last 6 s
   * - The eleven unit benches on Verilator, build and run, empty cache,
       without and with the alias limits (``make test SIM=verilator`` with
       ``BENCH`` set to the eleven units, on 2 cores)
     - 686 s and 635 s
     - 348 s and 322 s
   * - Top level, Verilator build with coverage and the 27 SK tests of CI
       there were then, in one run (``make test BENCH=top SIM=verilator``
       with a filter for them), beside other work at a load average of 25 to
       38
     - 796 s
     - 1,369 s on one core
   * - Top level, the same for the 29 SK tests of CI, the build mostly from
       the compiler cache, at a load average of 11 to 15. The tests took 66 s
       (``test_sk_full_scale_m16``), 52 s and 42 s (the two epoch tests),
       47 s and 32 s (the full-rate tests in mode 3), 24 s and 28 s (the rate
       tests), and 19 s or less each for the other 22
     - 426 s
     - 551 s on one core
   * - Chain, Verilator build and ``test_sk_chain_flags`` and
       ``test_sk_width4_chain_flags`` (``make test BENCH=chain SIM=verilator``
       with a filter for them), at the same time. The two tests took 73 s and
       36 s of the wall time
     - 441 s
     - 1,042 s on one core
   * - Top level, ``test_sk_registers`` and ``test_sk_faults`` in the
       simulator, compile included (``make test`` with a filter)
     - 96 s
     - 221 s on one core
   * - Top level, ``test_sk_largest_m_mode3`` of ``make regress`` on
       Verilator, on the model built for the 27 SK tests
     - 370 s
     - 413 s on one core

The C++ compiler takes most of a large Verilator build, and the model's
per-cycle code (Verilator's fast files) takes most of the compiler's time. At
-O0 the top-level build took a seventh of its time at -Os, but its long runs
took three and a half times as long, which loses over the bench's runs. At
-O1 the build took a quarter of its time at -Os, and the long runs were no
slower. Every bench therefore builds its per-cycle code at -O1
(``NAME.cxx_opt`` in the Makefile), and the code that runs once stays
unoptimized, as Verilator builds it by default. The unit benches then took
half their CPU time on Verilator, builds and runs together. The three top-level builds
and their runs shared four cores with other work whose load changed, so only
the large ratios count.

At -O1 about a third of the compile time of a large per-cycle file still
went to GCC's alias walks in value numbering and dead-store removal over the
model's long functions. We cap those queries in the per-cycle code
(``--param=sccvn-max-alias-queries-per-access=100`` and
``--param=dse-max-alias-queries-per-store=32``). A walk that reaches the cap
gives up an optimization and changes nothing else. The largest per-cycle file
of the top-level model (9.2 MB) then compiled in 22 s instead of 37 s, and the
chain and top-level builds took 30% less CPU time. Their runs took the same
time within the 7% by which two runs of one model differed. The unit benches
gained 7%, builds and runs together. These rows were
measured on two cores of their own, beside other work on the other six.

``make test`` starts the shared builds of the top-level and chain benches
first, then the parts of each as soon as its build ends, and every other run
after both builds, slowest bench first. Make gives a freed job slot to the
run it reached first in its list, so before this the unit benches and the
simulator's runs took the slots when the chain's build ended, the eight long
parts ran last, and one
core stood idle for 85 s at the end of the two-core CI run. In ``make ci`` the
proofs run beside the other steps from the start and fill the core that lint,
elaboration, coverage and the last runs of each step leave idle.

The 4-bit input made the chain bench about three times as slow. The Python
side of the bench took about the same time as before, and the extra time went
to how we built the models. Verilator evaluates every combinational block that reads a signal
visible to VPI once more at the start of each evaluation, because a test may
have written that signal. The top-level and chain models were built with
``--public-depth 1``, which opens the toplevel and the modules just below it.
In the chain's hierarchical block those are the chip's own units. The branch
filters and beam lanes, whose combinational logic grew with the 4-bit input,
read the chip's width, coefficient and window nets, so they ran once more at
every clock edge of every chip, and this took 59% of the run. Before the
4-bit input the same code took 18%. Only the toplevel's own signals are
visible now, and ``test_full_rate_mode0`` takes as long as it did before the
4-bit input. The unit benches whose tests touch only their ports are built
the same way (``--ports-only`` in their rows of the Makefile).

Top level
=========

The top-level bench drives one chip through its ports alone, with
cocotbext-axi on both slaves, register addresses taken from the software
header, and a cycle watchdog in every test.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - In CI
   * - ``test_registers``
     - reset values, read-write and W1C behaviour, SLVERR on unmapped and
       read-only addresses, role, position and width refused while enabled
     - Verilator
   * - ``test_full_rate_bitexact``
     - mode 0, random delays, tables, gains, coefficients and flags, over
       20,000 cycles: every packet bit-exact, input ready never low
     - Verilator
   * - ``test_flags_and_missing``
     - flags on single samples and gaps, count sums and underrun counts
     - Verilator
   * - ``test_input_checks``
     - late, early and bad-timestamp frames among good ones, with counters
       and interrupts
     - Verilator
   * - ``test_mac_backpressure``
     - random MAC ready with no loss
     - Verilator
   * - ``test_long_stall_drop``
     - whole-packet drops during a long MAC stall
     - Verilator
   * - ``test_core_reset_mid_traffic``
     - a core reset under traffic, an access in the first cycle after it and
       bit-exact output after the restart
     - Verilator
   * - ``test_core_reset_holds_every_port``
     - a core reset under traffic with every input channel of the core held
       valid: no ready or response valid high during it, ``o_out_tvalid`` low
       from the first edge, and each transfer taken after it as in an idle
       cycle
     - Verilator
   * - ``test_delay_probe``
     - offset, mu and weights of random pairs and ticks equal to the model
     - Verilator
   * - ``test_table_switch_under_traffic``
     - a switch at a block edge that reverses the delay rate, and a late arm
     - Verilator
   * - ``test_tail_role_local_only``
     - the tail role without upstream, every frame flagged and held exactly
       ``256 * P`` cycles longer
     - Verilator
   * - ``test_tail_saturation``
     - a coherent full-scale source saturating the tail
     - Verilator
   * - ``test_epoch_shadow_refused``
     - shadow writes and a second arm refused while an epoch is pending
     - Verilator
   * - ``test_epoch_end_status``
     - ``STATUS`` read back to back across the end of an epoch, against the
       model's end in the cycle after the row tagged ``E`` leaves the aligner
     - Verilator
   * - ``test_mode_change_epoch``
     - mode changes at epochs under traffic with input leads of 0, 64 and 255
       ticks
     - Verilator
   * - ``test_epoch_armed_at_previous_end``
     - a change from mode 0 to 3 and a second epoch back to mode 0, armed
       as soon as ``STATUS`` shows the first has ended, with every packet,
       counter and ``SAT_CNT`` against the model
     - Verilator
   * - ``test_fractional_delay_accuracy``
     - the fractional-delay error of a SciPy-designed set against float64
     - Verilator
   * - ``test_beam_snr``
     - beam SNR of a noise-like point source against float64
     - Verilator
   * - ``test_full_rate_mode1`` to ``test_full_rate_mode3``
     - modes 1 to 3 in the single role over 20,000 cycles, as
       ``test_full_rate_bitexact`` does for mode 0
     - Verilator
   * - ``test_power_across_stop``
     - ``POWER`` read while stopped and again once the integration that
       spans the stop has completed, with beats presented while stopped left
       out of it
     - Verilator
   * - ``test_restart_reads_buffered_beats``
     - mode 3 with an input lead near 2,000 ticks, started again less than
       800 ticks after a stop: beats written before the stop and stamped
       ``T_START`` or later are read, and the packets on both sides of the
       stop are bit-exact
     - Verilator
   * - ``test_stop_counts_no_later_underrun``
     - a stop while every sample read is missing: ``CNT_UNDERRUN`` stops
       with the datapath
     - Verilator
   * - ``test_stop_with_epoch_pending``
     - a stop before the tick of a pending epoch and a start once it has
       ended: shadow writes refused while it is pending, the epoch ending
       while stopped between its row reaching the aligner and a frame after
       the model's end, the new ``MODE_ACTIVE`` and shadow writes taken
       again before the start, and the run after the start in the new mode
     - Verilator
   * - ``test_stop_with_switch_pending``
     - a stop before the engine starts on the block of a pending switch and
       a start after that block: table writes refused while it is pending,
       ``SWITCH_PENDING`` and ``ACTIVE_BANK`` polled while stopped and
       compared with the model outside the window from the block's arm
       deadline to the block, ``SWITCH_LATE`` clear, table writes taken once
       it has landed, and the run after the start with the new bank rebased
       to ``T_START``
     - Verilator

Link tests
----------

``dv/top/test_link.py`` runs one chip with its lanes on the channel model.
The head and middle roles send frames that are checked column by column
against the model, and the middle and tail roles receive frames that the model
builds, with tail packets bit-exact. ``test_link_bad_frames`` puts sixteen
kinds of lane fault on received frames, and each costs only its frame's
upstream part. ``test_link_lane_dark``, ``test_link_rx_reset`` and
``test_link_tx_reset`` cover a dark lane and a reset of each link domain alone
under traffic. ``test_link_rx_reset_spans_frame`` holds the receive reset
over a whole upstream frame, which goes out local-only, and
``test_link_tx_reset_pulses`` checks ``o_tx_valid`` in every link cycle
around transmit resets of 1, 2 and 7 link cycles.

``test_link_tx_reset`` starts the transmit reset 16 to 30 rows into a frame's
readout at the aligner and ends it 4 to 27 rows into the readout two or three
frames later, drawn from the test's seed. No frame's last row then leaves the
aligner from 16 core cycles before to 32 after the first edge, and no frame's
first row within 32 core cycles after the last edge, so the rule of the
specification (Resets of one domain) gives one value of ``CNT_TX_DROP``. The test computes it from the reset's two edges in TB
cycles, each row's TB taken from the model's latency to the aligner output,
and checks the counter for exactly that value. Every counted frame must be
missing from the lanes, every frame that leaves the aligner after the
restart bound must be sent, and the frames not sent must be one run.

The table below gives the tests of each reset input of the top. The AXI4-Lite
and table slaves have no reset of their own and go with the core reset, and
one receive reset serves all four lanes.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Reset
     - Alone under traffic
     - No transfer taken in reset
     - Access in the first cycle after
   * - ``i_rst_n``
     - ``test_core_reset_mid_traffic``, ``test_core_reset_holds_every_port``
     - ``test_core_reset_holds_every_port``, every handshake signal in every
       cycle
     - ``test_core_reset_mid_traffic`` (an ID read and an input beat),
       ``test_core_reset_holds_every_port`` (a register write and read, a
       table write and read, an input beat)
   * - ``i_rx_rst_n``
     - ``test_link_rx_reset`` (column 25 of a frame)
     - ``test_link_rx_reset_spans_frame`` (the lanes have no ready)
     - ``test_link_rx_reset``, ``test_link_rx_reset_spans_frame``
   * - ``i_tx_rst_n``
     - ``test_link_tx_reset`` (from row 16 to 30 of a frame to row 4 to 27
       two or three frames later, ``CNT_TX_DROP`` exact),
       ``test_link_tx_reset_pulses``
     - ``test_link_tx_reset_pulses`` and the twin ``a_no_valid_in_reset``
     - both, IDLE from the first cycle and ALIGN with sequence number 0
       within five

The chain's ``test_middle_core_reset``, ``test_middle_rx_reset`` and
``test_middle_tx_reset`` reset one chip of three under traffic.

Two tests of ``dv/top/test_stop_restart.py`` load the upstream buffer of a
tail at position 1. Its ``test_link_upstream_full_after_stall`` sends four frames on
time, stalls the link, and then sends a stale frame and seven frames from
frame 12 on back to back, ahead of their readouts. The stale frame is
discarded and the seventh frame finds all six slots held. We record when the
lane-level receiver takes each frame's ALIGN column and trailer, and the test
requires the model of the upstream buffer to give the same outcome for every
crossing latency from 0 to 48 cycles. The packets and the upstream counters,
with one ``CNT_UP_FULL`` and one ``CNT_UP_STALE``, are then compared with the
model.

``test_link_upstream_discards_while_stopped`` stops the tail after the
readout of frame 4 while frames go on arriving on time, with a far-future
frame sent behind frame 9. The upstream counters are read twice while
stopped, four and eight frames after the stop, and compared with the model,
whose stale and far-future discards follow the schedule. The model must give
the same counts for every cycle of the stop write and of the reads and for
crossing latencies from 0 to 48 cycles, and a buffer that stopped discarding
at the stop must read fewer.

Idle link clocks
----------------

The interface specification (section Clocks, resets and ports) lets a link
clock that the role does not use stay idle from power-up.
``dv/top/test_idle_link_clock.py`` holds such a clock low with its reset
released and runs the role that leaves it idle: head without ``i_rx_clk``,
single without either link clock and tail without ``i_tx_clk``. Each test
resets the core and then runs mode 2 with a bank written and switched in, the
timebase loaded, ``ENABLE`` set and input flowing. ``STATUS`` must read 0
after the core reset, ``0x63`` at four reads while running and ``0x61`` after
the stop, with ``RX_ALIGNED`` added in the tail while the lane-level receiver
is aligned. The counters fed by the link domains (``CNT_RX_CRC``,
``CNT_RX_ALIGN``, ``CNT_RX_LANE_OVF``, the five upstream counters and
``CNT_TX_DROP``), ``IRQ_STATUS`` and ``o_irq`` must read 0 after the reset and
equal the model after the run. The head's frames are checked on the lanes, and
the single and tail packets bit-exact.

A clock that is idle from power-up leaves its domain in the random state of
the simulator's seed, and only the first test of a process sees it. To see the
state of one seed, run a power-up test alone, for example
``make test BENCH=top SIM=verilator SEED=6
COCOTB_TEST_FILTER=test_head_rx_clock_idle_from_power_up``. The other tests
make the adverse state themselves. They run the clock, bring its domain into a
state that a reset would clear and then stop the clock for good, and we treat
that domain as one that powered up in that state. The specification says
nothing of a clock that stops.

.. list-table::
   :header-rows: 1

   * - Test
     - Idle clock and the state of its domain
     - In CI
   * - ``test_head_rx_clock_idle_from_power_up``
     - ``i_rx_clk`` from the start of the test
     - Verilator
   * - ``test_single_link_clocks_idle_from_power_up``
     - both link clocks from the start of the test
     - Verilator
   * - ``test_tail_tx_clock_idle_from_power_up``
     - ``i_tx_clk`` from the start of the test
     - Verilator
   * - ``test_tail_tx_clock_stopped_mid_frame``
     - ``i_tx_clk`` stopped 10 to 24 data columns into a frame of a running
       head, while the next frame's rows go into the crossing FIFO
     - Verilator
   * - ``test_head_rx_clock_stopped_aligned``
     - ``i_rx_clk`` stopped in a middle chip at position 1, aligned on a
       clean stream after an alignment loss, lane overflows and a CRC error,
       3 to 6 link cycles after that error's verdict and a few data columns
       into the next frame
     - Verilator
   * - ``test_single_link_clocks_stopped``
     - both, in a running middle chip at position 1, the receive domain as
       above and then the transmit domain as in the tail test
     - Verilator

A transmitter that a running head or middle chip still feeds is below the
rated link clock, so the tests reset the core before the next frame's last row
leaves the aligner.

Stops and limits
----------------

``dv/top/test_start_stop.py`` compares a stop and restart, a timebase load
while running and random MAC stalls with the model.

Its ``test_stop_cycle_counts`` and ``test_stop_cycle_after_frame`` clear
``ENABLE`` in mode 0 with a late beat in every cycle around the write, so
that ``CNT_IN_LATE`` gives the stop cycle. The samples read around the stop
are missing, and the tail gain saturates nearly every output sample. The
packets, the counters and ``SAT_CNT`` must equal the model's for that cycle,
and the model's ``SAT_CNT`` sum and ``CNT_UNDERRUN`` must change for a stop a
cycle earlier or later, so that a stage placed a cycle off fails. The first
test stops in the middle of a frame at the aligner output. The second stops
in the cycle after a frame's last row left the aligner, and that frame must
go out. Its write is placed two cycles ahead of that stop, which is where a
``CTRL`` write of this bench takes effect, and a stop elsewhere fails the test
as a stimulus error.

``test_clamp_count_across_stop`` stops the chip in the same way under a bank
in which beam 0 of five antennas leaves the offset range 300 ticks after
``T_START`` and beam 2 of three antennas enters it 1,300 ticks after, so
that three lane pairs clamp in every cycle around the stop. ``CNT_CLAMP`` is
read twice while running between the two ramps, where the model's count
stands still for at least 200 cycles before each read, and three times while
stopped, at ``T_START + 1700`` and ``T_START + 1900`` after a stop from
``T_START + 1600`` to ``T_START + 1680``, and with the other counters 600
cycles later.
Each read must equal the model, which counts the clamps of every tick whose
offset the lanes checked before the stop cycle. The model's count must change
for a stop a cycle earlier or later, and for a cut where the rows reach the
aligner.

``test_timebase_load_stop_cycle`` loads the timebase while running, with the
``i_sync`` cycle driven by the bench and clear of frame completions at the
aligner output. The cycle after the load is the stop cycle of the old run and
the first cycle of the new one. A late beat is presented in every cycle around
the load, stamped late under either timebase, and the samples read around the
stop are missing. The packets, the counters and ``SAT_CNT`` must equal the
model of the old run stopped in that cycle, with the input counters of the new
run added, before the new ``T_START``. The model's ``CNT_UNDERRUN`` and
``SAT_CNT`` sum must change for a stop a cycle earlier or later, and the test
logs which stops from two cycles before to three after fit each of them.

``test_timebase_load_with_staged_ticks_in_flight`` runs a tail at position 4
with no upstream and the tables of all 32 beams written. An epoch changes the
mode from 0 to 1 and every other staged setting. As soon as ``STATUS`` shows
it ended, new shadows for mode 2 are written and a second epoch is armed, and
the timebase is loaded while rows tagged from the first epoch on are still in
the hold (more than 64 cycles before the last of them leaves it). After the
load ``EPOCH_PENDING`` must read clear and ``MODE_ACTIVE`` must read 2, and
the counters and ``SAT_CNT`` read before the new ``T_START`` must equal the
model of the old run. The packets of both runs must equal the model, which
ends the second epoch at the load and starts the new run with its settings.
The input runs on past a last stop, so the counters and ``SAT_CNT`` after it
must fit the model of one stop cycle within the ``CTRL`` write. On RTL
that did not end a pending epoch at a load, the same stimulus fired the
guard's assertion ``a_stale_run_before_restart``.

``test_epoch_end_status`` reads ``STATUS`` back to back from 24 cycles before
to 24 cycles after the model's end of an epoch. A read must show
``EPOCH_PENDING`` as the model does unless the model changes within the TB
window of the read.

``test_epoch_armed_at_previous_end`` reads ``STATUS`` back to back from the
epoch tick and writes ``MODE``, ``EPOCH`` and ``EPOCH_ARM`` in the cycles
after the first read that shows ``EPOCH_PENDING`` clear, which is the
earliest arm the specification allows. The reads are held to the model as in
``test_epoch_end_status``. The frames between the two epochs must be those of
the first epoch's settings, whatever the arm time. Counters and ``SAT_CNT``
move with every row while running, so the test stops the chip once the input
has run out and compares them with the model of each stop cycle within the
``CTRL`` write, and one cycle must fit all of them.

Four assertions of the top level check the same rule at every stop of the
top and chain benches. A frame that the aligner counts in ``CNT_FRAMES`` must
reach the tail's packet writer whole, where it is closed or was refused a slot
at its first row, or must be ended by the link transmitter in the head and
middle roles. Neither may take a frame that the aligner did not count.

``dv/top/test_stop_boundaries.py`` places a stop on the cycle at which the
work of one stage is cut, and a cycle either side, for the stages that the
tests above do not pin to the cycle. Each test stops and starts the chip several times in one run
and reads the counters, ``SAT_CNT`` and the packets or link frames while it
is stopped. The bench watches the register bus, and the ``CTRL`` write that
clears ``ENABLE`` is placed by its ``aw`` and ``w`` handshake, so the stop
cycle is the cycle after it. A handshake in any other cycle fails the test as
a stimulus error. ``ENABLE`` is set again at once, and its handshake gives the
next ``T_START``. The model of each run starts from the model of the run
before, with the cycles that the specification gives (the readout of frame
``f`` at ``TB = f + H + 35``, the coarse delay read of tick ``t`` at
``t + 6`` and its lane check at ``t + 15``), and each read is compared with
what the model counts since the read before.

Except in the 4-bit test the input of a run ends 40 ticks before its stop,
so the samples read around the stop are missing. Lane pair (0, 0) has an
offset of 20 samples and is clamped in every cycle, and in the tail the gains
saturate nearly every output sample. ``CNT_UNDERRUN``, ``CNT_CLAMP`` and, in
the tail, ``SAT_CNT`` then move in every cycle, and the model must give other
values for a stop a cycle earlier or later. In the middle and tail roles the lane-level link sends an
upstream frame on the chain's schedule for every frame from the first
``T_START`` on, while stopped too, so each commits about 100 cycles before
its readout and the frames that arrive while stopped are discarded as stale.
The model must give the same counts for crossing latencies of 0 and 48
cycles. Frame ``g`` below is the third frame of a run, ``T_START + 128``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stops
     - In CI
   * - ``test_stop_at_readout_start_tail``
     - a tail at position 1 in mode 0, stopped from four cycles before to two
       after the readout start of ``g``. Up to the stop in that cycle, ``g``
       must stay at the head of the queue and be discarded as stale while
       stopped, and at the two later stops it must be added. Frame ``g - 64``,
       whose last row leaves the aligner a cycle after the readout start of
       ``g``, goes out only at the last stop
     - Verilator
   * - ``test_stop_at_readout_start_tail_position4``
     - the same at position 4, a cycle either side of the readout start
     - Verilator
   * - ``test_stop_at_readout_start_middle``
     - a middle chip at position 2, from a cycle before to two after the
       readout start, with ``g - 64`` on the lanes only at the last stop and
       never counted in ``CNT_TX_DROP``
     - Verilator
   * - ``test_load_at_readout_start_tail``
     - a tail at position 3, stopped by timebase loads whose stop cycle falls
       from a cycle before to two after the readout start. Each new run is
       stopped by ``ENABLE`` soon after the load, long before its
       ``T_START``, and read while stopped
     - Verilator
   * - ``test_stop_at_frame_end_head``
     - a head chip, stopped in the cycle in which the last row of frame
       ``T_START + 64`` leaves the aligner and one and two cycles after. Only
       the last two stops send that frame on the lanes
     - Verilator
   * - ``test_stop_cuts_bf_sat_width4``
     - 4-bit input in mode 0 under a coefficient set that saturates every
       4-bit output of branch 1, with the input running on past each stop.
       Three stops a cycle apart must each give the model's ``CNT_BF_SAT``,
       which counts the outputs of every tick whose coarse delay read came
       before the stop
     - Verilator
   * - ``test_stop_at_sk_landing``
     - SK flagging with ``m = 8`` and one antenna stuck, stopped a cycle
       before, in and after the cycle in which the decision of the run's
       first block reaches its landing read. Only the last stop lands it, and
       ``SK_CNT`` and ``SK_FLAGGED`` must equal the model's
     - Verilator

The seven tests take about three CPU minutes on Verilator.

``dv/top/test_limits.py`` holds four short tests. ``test_link_lane_skew_steps``
steps the skew of each lane through seven settings between frames, so that
every lane sits in every skew bin of the cover points below while frames are
summed bit-exact. ``test_link_upstream_burst_at_window_edge`` sends seven upstream
frames in one burst while the upstream buffer is empty, the first stamped 384
ticks after the frame being read out, so it stays at the head of the queue and
holds the six behind it. The seventh finds the buffer full, and
``CNT_UP_FULL`` and the packets equal the model's.
``test_link_upstream_burst_before_readout`` sends ten frames stamped from
``T_START`` on before the first readout of the run. The buffer keeps six of
them, counts four in ``CNT_UP_FULL`` and adds the one stamped ``T_START`` at
the first readout, as the model does. ``test_table_end_decerr`` reads
and writes at and above the end of the table space.

4-bit input
-----------

``dv/top/test_width4.py`` runs the chip with ``CTRL.WIDTH`` set, so that it
beams 32 antennas of 4-bit samples. The bench drives 64 APs per beat and the
96-bit ``TUSER``, and it reads the port's width, so it also runs on a bench
whose port is still 80 bits wide. With 8-bit input every bench drives
``TUSER[95:80]`` with junk, which the chip must ignore. Expected packets,
counters and probe captures come from the same model, which runs the 4-bit
branch filters in the split form of the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - In CI
   * - ``test_width4_full_rate_mode0`` to ``test_width4_full_rate_mode3``
     - each mode in the single role over 20,000 cycles with random delays of
       all 32 antennas, tables, gains, coefficients and flags: every 10-beat
       packet bit-exact and on time, input counters and ``CNT_BF_SAT`` equal
       to the model's, nothing dropped. The coefficient sets cannot saturate
       on any input, and ``CNT_BF_SAT`` is read again after the stop and must
       still equal the model's zero
     - Verilator
   * - ``test_width4_halves_at_coarse_extremes``
     - antennas ``a`` and ``a + 16`` at coarse delays 0 and 255 and the
       reverse, at full rate, from a start with no history
     - Verilator
   * - ``test_width4_filter_saturation``
     - a coefficient set and input runs of -8 and 7 that drive 4-bit branch
       outputs past 64 steps, and exactly to -64 steps, with ``CNT_BF_SAT``
     - Verilator
   * - ``test_width4_filter_saturation_stop``
     - the same set with outputs saturating through a clear of ``ENABLE``.
       Late beats in every cycle around the write make ``CNT_IN_LATE`` give
       the stop cycle, and ``CNT_BF_SAT`` must equal the model's count for
       that cycle, which differs from its count a sample earlier or later.
       It is read again 1,500 cycles later, with input still arriving, and
       must not have moved
     - Verilator
   * - ``test_width4_power_and_flags``
     - ``POWER`` of 64 APs and ``FLAGCNT`` of 32 antennas
     - Verilator
   * - ``test_width4_fractional_delay_accuracy``, ``test_width4_beam_snr``
     - the accuracy targets with 4-bit input, against float64 on the same
       4-bit samples
     - Verilator
   * - ``test_width4_write_while_running``
     - ``CTRL`` writes that change the width refused while enabled, then a
       stop, the change to 8-bit input and a start in which none of the
       4-bit buffer entries is read
     - Verilator
   * - ``test_width4_delay_probe``
     - captures of lane pairs of both halves equal to the model, and offset
       and mu equal to the counter of table pair ``(a + 16*(s div 2),
       2j + (s mod 2))``
     - Verilator
   * - ``test_width4_mu_wrap_switch``
     - the 4-bit twin of ``test_table_switch_under_traffic``: every pair's
       delay wraps mu in the last samples before a block edge, where a switch
       reverses its rate, and a second switch reverses it again. Packets are
       bit-exact, and one probe at each edge (a sample just before the first,
       the first samples after the second, one in each half) equals the
       model, with offset and mu equal to the counter of the table pair of
       the bank live at the tick
     - Verilator
   * - ``test_width4_mode_change_epoch``
     - mode changes at epochs under 4-bit traffic, from mode 0 to 3 and back,
       then after a core reset from mode 2 to 1 and back, with every packet
       bit-exact and the input counters equal to the model's
     - Verilator
   * - ``test_width4_epoch_armed_at_previous_end``
     - the 4-bit twin of ``test_epoch_armed_at_previous_end``
     - Verilator
   * - ``test_width4_tail_saturation``
     - one full-scale 4-bit tone on all 32 antennas in mode 1, with tail
       scales that saturate some of the four beams and not others, and every
       ``SAT_CNT[2*beta + pol]`` equal to the model's
     - Verilator

``dv/chain/test_width4.py`` runs the chain with 4-bit input on every chip,
or with chips of both widths. Its accuracy and link fault tests are the 8-bit
chain tests' own procedures called with the width, and they are described in
the chain's table below.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - In CI
   * - ``test_width4_full_rate_mode0``, ``test_width4_full_rate_mode3``
     - the mode at positions 0 to 2 over 20,000 cycles with 4-bit input on
       every chip: every frame summed, tail packets bit-exact, nothing
       dropped, input ready never low
     - Verilator
   * - ``test_width4_full_rate_mode1``, ``test_width4_full_rate_mode2``
     - the same in modes 1 and 2
     - none (``make regress``)
   * - ``test_width4_chain_beam_snr``,
       ``test_width4_chain_fractional_delay_accuracy``
     - the accuracy targets through the chain of 96 antennas, against
       float64 on the same 4-bit samples
     - Verilator
   * - ``test_width4_link_faults``
     - a CRC error on the head's link in frame 2 and three words dropped
       from one lane of the middle's link in frame 5, in one run of eight
       frames: each frame hit loses only its upstream part, the receive
       counters equal the receiver model's, and every packet is bit-exact
     - Verilator
   * - ``test_width4_upstream_of_other_width``
     - a 4-bit head ahead of an 8-bit middle and tail: the middle drops every
       head frame as a mode mismatch and the tail still adds the middle's
       frames
     - Verilator
   * - ``test_width4_middle_of_other_width``
     - an 8-bit head and tail around a 4-bit middle, so that frames are
       dropped in both directions (see below)
     - Verilator

In ``test_width4_middle_of_other_width`` every frame reaches the next chip
and is committed, so only the width can drop it. The middle drops each head
frame at its readout and sends its own frame local-only with the
upstream-missing flag, and the tail does the same with every frame of the
middle. The frames on both links and the tail's packets are compared frame by
frame with the chain rule. To read exact counters the chips are stopped in
turn: the head once frame ``f`` has left its aligner, the middle in its
readout of frame ``f`` and the tail in its readout of ``f - 64``, so every
upstream buffer is empty at its stop. With ten frames from ``T_START`` this
gives, for example:

.. list-table::
   :header-rows: 1

   * - Chip
     - ``CNT_UP_MODE``
     - ``CNT_UP_MISSING``, ``CNT_FRAMES``
     - ``CNT_UP_MATCH``
   * - middle (4-bit)
     - 10
     - 9
     - 0
   * - tail (8-bit)
     - 9
     - 8
     - 0

The last readout of each is cut by the stop, so it is dropped and counted in
``CNT_UP_MODE`` but never sent. The counters are also compared with each
chip's model run with its committed upstream frames up to its stop, and
``IRQ_STATUS.UP_MISSING`` must be set. The test arms no delay probe, because
the stops would cut a capture short.

The model's own tests in ``dv/model/test_model.py`` (run with ``pytest``)
check the split filter against a direct sum with exact fractions, the 8-bit
split ``16*xh + xl`` against the formula of the first release, saturation at
exactly 64 steps, the lane map, halves with their own delays, the tail's
25-bit sums, the window entry and packets of both widths, and a scalar
restatement of the 4-bit lanes against the vector model. Directed cases check
the upstream buffer carried across a start and a timebase load, the end of a
pending epoch at a load, and the clamps that a stop keeps.

The model's SK unit is checked against float64 statistics taken straight
from the samples with numpy. At every ``m`` from 8 to 16 its ``S1`` and ``S2``
must equal the float sums, and its compares must agree with ``R = M S2 / S1^2``
in float64 wherever ``R`` is more than ``1e-6`` (relative) from a bound. Further
cases are the flag rate of Gaussian noise at bounds of one and three standard
deviations, a tone and a stuck input (low), pulsed noise (high), zeros (floor
only), full scale at ``m = 16`` (``S1 = 2^31``, ``S2 = 2^46``), the compare
edges one LSB either side of the exact ratio, and the example bounds of the
specification. Through the chip model, an SK flag must give the same frames
as an input flag on the same samples, with both widths, and SK disabled or
bounds that are never crossed must leave every frame and counter as they
were. Epochs on a block end with and without a change of ``SK_CTRL``, a block
cut by an epoch and by a stop, a restart that keeps the flags and one with a
new width that clears them are checked too. The SK cases take about 10 s
(``python3 -m pytest dv/model/test_model.py -k sk``). ``make ci`` runs every
model test through ``make model-test``.

Restarts, epochs and short resets
---------------------------------

These tests hold cases where the chip once lost good data or counted events
that never happened. Each compares the packets bit-exact with the model and
reads its counters exactly.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - In CI
   * - ``test_quick_restart_adds_upstream``,
       ``test_timebase_load_adds_upstream``
     - a tail at position 2 with upstream frames on the chain's schedule,
       stopped and started again 30 cycles later, or loaded forward while
       running: the new run's frames ``T_START`` and ``T_START + 64`` are
       added, with ``CNT_UP_MISSING`` and ``CNT_UP_STALE`` at 0
     - Verilator
   * - ``test_far_future_burst_after_load``
     - a tail at position 7 that gets ten good frames stamped about 10^8
       ticks ahead right after its start: each is discarded as it commits,
       long before the first readout, so ``CNT_UP_STALE`` reads 10 and
       ``CNT_UP_FULL`` 0
     - Verilator
   * - ``test_far_beats_mode_3_to_0``, ``test_far_beats_other_lowerings``
     - beats stamped from the epoch ``E`` of a change to a smaller ``N``,
       presented with leads that only the epoch form of the lead rule keeps
       under 256 entries (3 to 0, 3 to 1, 3 to 2 and 2 to 0): none is early,
       and every sample is read at its tick
     - Verilator
   * - ``test_one_edge_core_reset_after_switch``
     - a core reset of one ``i_clk`` edge with bank 1 active after a run and
       a stop: no assertion fires and the next run is as specified
     - Verilator
   * - ``test_status_after_short_core_resets``
     - core resets of 2 to 20 cycles with both link domains running: a
       ``STATUS`` read in the first cycle after each returns 0
     - Verilator
   * - ``test_one_edge_rx_resets_count_nothing``
     - ten receive resets of one ``i_rx_clk`` edge at drifting phases, each
       after a frame with a corrupted data word: ``CNT_RX_CRC`` reads 10 and
       nothing else is counted
     - Verilator
   * - ``test_one_edge_core_reset_after_stop``,
       ``test_one_edge_core_resets_across_stop``,
       ``test_short_core_resets_across_stop``
     - single role, mode 0: a core reset of one edge 61 cycles after the stop
       cycle, then one each at 1, 8, 30, 61, 80 and 120 cycles, and resets of
       2, 3 and 4 edges at the same offsets. The packets before the reset
       match the stopped run, every register reads its reset value after it,
       and the next run is bit-exact with its counters, ``SAT_CNT`` and
       ``IRQ_STATUS``
     - Verilator
   * - ``test_one_edge_core_resets_in_run``, ``test_short_core_resets_in_run``
     - core resets of one to four edges on a row of frame 6 at the aligner
       output, single role, modes 0 to 3 (modes 0 and 3 also with 4-bit
       input), each followed by a bring-up and a checked run
     - Verilator
   * - ``test_one_edge_core_resets_head``, ``_middle``, ``_tail`` and
       ``test_short_core_resets_head``, ``_middle``, ``_tail``
     - the same in the head, middle and tail roles with the link running,
       modes 0 to 3, with the frames on the lanes or the packets checked
       before and after each reset
     - Verilator
   * - ``test_one_edge_rx_resets_middle``, ``test_one_edge_rx_resets_tail``,
       ``test_one_edge_tx_resets_head``, ``test_one_edge_tx_resets_middle``
     - receive resets of one edge inside a frame, on its trailer, in a gap 50
       link cycles after a trailer and just before an ALIGN column (that
       frame is received), and transmit resets of one edge 16 to 30 rows into
       a frame with ``CNT_TX_DROP`` by the specification's rule
     - Verilator

Spectral-kurtosis flagging
--------------------------

``dv/top/test_sk.py`` runs the chip with ``SK_CTRL.ENABLE`` set. The input of
each antenna is built by read tick from a few kinds of signal in
``dv/lib/ngp_sk.py``: rounded Gaussian noise of a given level, a tone, quiet
noise with loud bursts, a stuck value and zeros. Stamp ``s`` of antenna ``a``
is read at tick ``s + N*d_a``, so a fault placed from a block's first tick
reaches that block whatever the antenna's coarse delay. Expected packets,
``SK_FLAGGED``, ``SK_CNT``, ``IRQ_STATUS.SK_FLAG``, ``SK_CTRL_ACTIVE`` and the
capture registers come from the chip model with its SK unit.

The bench records the TB of every register handshake. Each SK read is
compared with what the model says a read sees when its ``ar`` handshake comes
in that cycle, and every write of the bounds, the floor or ``SK_CAP_ARM``
reaches the model at the TB of its own handshake. A read or write meant for
one exact cycle is started a measured number of cycles ahead, and the test
fails as a stimulus error if its handshake misses that cycle. One read cannot
follow another in the next cycle, so a test that checks both edges of a
report reads one cycle before the report of one decision and in the report
cycle of another. Beside the model, the tests of chosen faults check what the
stimulus alone decides: a tone and a stuck value are low, bursts are high,
zeros fall below the floor, and each flag shows from exactly ``TB = B +
SK_DECISION_LAT + SK_REPORT_LAG``.

Most tests use ``m = 8``, so that a block takes 256 samples and a test sees
ten or more decisions in a few thousand cycles. The false-flag rate of
Gaussian noise is measured at ``m = 8`` in mode 0 over the 74 blocks whose
decisions land before the stop, with bounds two standard deviations either
side. The 8-bit antennas run at 4, 10 and 24 steps RMS, where bounds from
Gaussian theory hold as they are. The 4-bit antennas run at 2.5 steps RMS,
where rounding and clipping move the expected ``R`` to 1.9587, so the bounds
are centred on the ``R`` of the quantized input as the specification asks.
The expected rate comes from a float64 Monte Carlo of 40,000 blocks of the
same rounded and clipped noise for each level, tested from ``R = M*S2/S1^2``
without the design's integer compares. The count of out-of-band antenna
blocks that the chip reports in ``SK_CNT`` must lie within five standard
deviations of the expected count, taking the binomial spread and the Monte
Carlo error together. A correct design leaves that band with a probability of
about one in a million, and the seed is fixed. ``make test BENCH=top
SIM=verilator`` with a filter for the two tests gave:

.. list-table::
   :header-rows: 1

   * - Input
     - Antenna blocks tested
     - Out of band
     - Expected
     - Band
   * - 8-bit, 4, 10 and 24 steps RMS
     - 1,184
     - 88
     - 100.3
     - 51 to 149
   * - 4-bit, 2.5 steps RMS
     - 2,368
     - 93
     - 92.6
     - 42 to 143

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - In CI
   * - ``test_sk_registers``
     - ``SK_CTRL`` with every ``m`` from 0 to 31, refused outside 8 to 16,
       in force at once while the timebase is stopped, a shadow write while
       running, a write refused while an epoch is pending, the new value in
       force after it, and the capture arm
     - Verilator
   * - ``test_sk_noise_rate``, ``test_sk_noise_rate_width4``
     - the false-flag rate above, with every packet, the SK reads and the
       input counters equal to the model's. The 4-bit test is also the
       smallest ``m`` at full rate with 64 APs
     - Verilator
   * - ``test_sk_faults``, ``test_sk_width4_faults``
     - a tone, bursts, a stuck value and zeros on four antennas from blocks
       2, 3, 4 and 5 in mode 1, the tone ending after block 7: each antenna
       low, high, low and below the floor in the model, its decision landing
       at ``B + 128``, ``SK_FLAGGED`` clear one cycle before the report of
       blocks 2 and 4 and set in the report cycle of blocks 3 and 5, and the
       tone's flag cleared by the first clean block
     - Verilator
   * - ``test_sk_width4_halves_at_coarse_delays``
     - antenna ``a`` clean at coarse delay 3 beside a stuck ``a + 16`` at
       211, and bursts on ``b`` at 187 beside a clean ``b + 16`` at 0: only
       the bad half is flagged
     - Verilator
   * - ``test_sk_full_scale_m16``
     - an antenna stuck at (-128, -128) for a block of 65,536 samples:
       ``SK_CAP_S1`` is ``2^31`` and ``SK_CAP_S2`` is ``2^46``, tested and
       low
     - Verilator
   * - ``test_sk_largest_m_mode3``
     - the same with 4-bit input at (-8, -8), ``m = 16`` in mode 3, a block
       of 524,288 ticks
     - none (``make regress``)
   * - ``test_sk_untested_blocks``, ``test_sk_width4_untested_blocks``
     - a flagged sample of a stuck antenna and of a clean one, and a missing
       beat, each inside a block: that block is not tested, the flags are
       held, and the first tested clean block clears the stuck antenna
     - Verilator
   * - ``test_sk_bounds_written_at_copy``,
       ``test_sk_width4_bounds_written_at_copy``
     - ``SK_R_LOW``, ``SK_R_HIGH`` and ``SK_FLOOR`` written while running
       with the handshake at ``TB = B + SK_COPY_LAG - 1`` (used by the block
       ending at ``B``) and at ``B + SK_COPY_LAG`` (used by the next), on a
       stuck antenna (``R`` of exactly 1), one that is on for 3 samples in
       every 8 (``R`` of exactly 8/3) and a zero one, with every block tested
       and ``SK_CNT`` of each equal to the blocks its bound was in force
     - Verilator
   * - ``test_sk_epochs_stop_and_start``,
       ``test_sk_width4_epochs_stop_and_start``
     - an epoch on a block end that changes ``m``: every flag clear at
       ``E + SK_REPORT_LAG`` and the decision of the block ending on it
       dropped. Then an epoch that changes the mode and keeps ``SK_CTRL``:
       the stuck antenna stays flagged and out of the beams. Then a stop and
       a start: the flag held while stopped and after the start until the
       first tested block after it, with the packets after the start
       against the restarted model
     - Verilator
   * - ``test_sk_capture``, ``test_sk_width4_capture``
     - five captures of random APs from random ticks, each against the model
       and against numpy sums of the samples sent, and with 8-bit input zero
       sums for APs 32 to 63
     - Verilator
   * - ``test_sk_capture_arm_at_report``
     - a capture pending for a block and ``SK_CAP_ARM`` written again with
       its handshake at ``B + 137``, ``B + 136`` and ``B + 135``: an arm
       that takes effect in the report cycle lets the capture complete,
       keeps ``done`` set and arms it again, and an earlier one leaves the
       block out. It fails against the model (see the known issues)
     - Verilator
   * - ``test_sk_core_reset_mid_traffic``
     - a core reset with an antenna flagged under traffic, an ``SK_FLAGGED``
       read in the first cycle after it (zero), every SK register at its
       reset value, and a new run flagging from a clear state
     - Verilator
   * - ``test_sk_full_rate_mode0`` to ``test_sk_full_rate_mode3``,
       ``test_sk_width4_full_rate_mode0`` to ``test_sk_width4_full_rate_mode3``
     - each mode and width at full rate over ten blocks of ``m = 8``, with
       bounds 2.5 standard deviations out, twelve faults on random antennas
       and blocks, and sparse input flags: every packet bit-exact and on
       time, input ready never low, nothing dropped, and the SK reads equal
       to the model's after the stop
     - Verilator
   * - ``test_sk_fractional_delay_accuracy``, ``test_sk_beam_snr`` and their
       4-bit twins
     - the accuracy targets with SK on and bounds and floor that flag
       nothing, against the model without flagging and float64, with the
       first block captured as tested and no flag or count
     - Verilator

Chain
=====

The chain bench (``dv/chain``) puts three chips under one top, on one core
clock and one sync, each with its own input stream, tables, settings and MAC
port. The lanes of each chip reach the next chip through the lane channel
model of ``dv/lib/ngp_lanes.py``, with a random skew of 0 to 32 link cycles
per lane, idle and bubble jitter, and link clocks one picosecond (about 390
ppm) off the nominal period either way. A test can stop a link clock for
good, as the specification allows for a clock that the role does not use.
The chips sit at positions 0, 1 and 2, or at 13, 14 and 15, where the first chip is a middle chip with no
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
     - In CI
   * - ``test_full_rate_mode0``, ``test_full_rate_mode3``
     - the mode at positions 0 to 2 over 20,000 cycles: every frame summed,
       tail packets bit-exact, nothing dropped or stale
     - Verilator
   * - ``test_full_rate_mode1``, ``test_full_rate_mode2``
     - the same in modes 1 and 2
     - none (``make regress``)
   * - ``test_full_rate_far_mode0``, ``test_full_rate_far_mode3``
     - the same at positions 13 to 15
     - Verilator
   * - ``test_crc_error``, ``test_slipped_word``,
       ``test_lane_alignment_loss``
     - bit flips, repeated, dropped and inserted words mid-frame on either
       link: the frame hit loses only its upstream part, the receive counters
       equal the receiver model's, and a control bit flipped on a data word
       costs nothing. ``test_width4_link_faults`` runs the same procedure with
       4-bit input
     - Verilator
   * - ``test_chain_beam_snr``,
       ``test_chain_fractional_delay_accuracy``
     - the accuracy targets through the chain, against float64. The 4-bit
       twins run the same procedures with each chip's 32 antennas of 4-bit
       samples, beam ``beta = 0`` being the sum of slots 0 and 2
     - Verilator
   * - ``test_mu_wrap_switch_mode0``, ``test_mu_wrap_switch_mode3``
     - mu wrapping just before a block edge where a switch reverses the
       delay rate, probed on both sides of the edge
     - Verilator
   * - ``test_tail_saturation``
     - a coherent full-scale tone on all 48 antennas, with the saturation
       counters of the tail
     - Verilator
   * - ``test_wrong_position``
     - the tail at the middle's position rejects every frame by its header
     - Verilator and the simulator
   * - ``test_stale_status``
     - the head's timebase loaded 256 ticks behind: every frame reaches the
       middle stale and ``STATUS.UP_STALE`` is set
     - Verilator
   * - ``test_mode_changes_from_0``, ``test_mode_changes_from_3``,
       ``test_mode_changes_from_1``, ``test_mode_changes_back_to_0``
     - the twelve mode changes, three per test, under traffic at positions
       13 to 15, with the epoch pending and shadow writes refused for the
       tail's whole hold
     - Verilator
   * - ``test_middle_rx_reset``, ``test_middle_tx_reset``,
       ``test_middle_core_reset``
     - a reset of one domain of the middle chip under traffic: each tail
       frame is the full sum or the sum without what the reset cut, only
       near the reset, and the chain recovers by itself (after a core reset,
       by the configuration and timebase load the specification asks for).
       The transmit reset runs from row 16 to 30 of a frame at the middle's
       aligner output to row 4 to 27 three or four frames later, and the
       middle's ``CNT_TX_DROP`` must equal the count of the specification's
       rule
     - Verilator
   * - ``test_one_edge_core_reset_in_run_mode0``, ``_mode3``
     - the core of the head, the middle and the tail reset in turn for one
       edge in a run, each brought up again while the others go on, with the
       same frame matching as the middle's reset test and the input counters
       against the model
     - Verilator
   * - ``test_one_edge_core_reset_after_stop``,
       ``test_short_core_resets_after_stop``
     - every chip stopped, then one chip's core reset for one edge 4, 30, 61
       or 80 cycles after its stop cycle, or for 2 and 3 edges 61 cycles
       after it, and a new run of the chain bit-exact
     - Verilator
   * - ``test_one_edge_link_resets``
     - receive resets of one edge of the middle and the tail and transmit
       resets of the head and the middle in traffic, with the frames lost as
       the receiver models and the transmit reset rule say, and
       ``CNT_TX_DROP`` and the receive counters exact
     - Verilator
   * - ``test_skew_window_edge``
     - the middle-to-tail link delayed a little more on each frame, down to
       one link cycle: frames that arrive in time are added, later ones go
       out local-only and are discarded as stale, and no later arrival is
       added while an earlier one was refused
     - Verilator
   * - ``test_head_then_middle_stop_and_start``
     - the head and then the middle stopped and started again under
       traffic: each chip's counters while stopped, the middle's again after
       its last stop, every frame sent on the links, the tail's counters, and
       tail packets bit-exact. The middle's model carries its upstream buffer
       across the start, and its frames after the start are compared with it.
       Each counter is read in a window clear of readouts, so that the
       buffer's discards while stopped cannot move it during the read
     - Verilator
   * - ``test_sk_chain_flags``, ``test_sk_width4_chain_flags``
     - SK on in every chip at ``m = 8`` in mode 1, each chip with two
       antennas of its own stuck from blocks 2 and 3: on all three chips
       ``SK_FLAGGED`` read in the same cycles shows its own antennas clear one
       cycle before the report of block 2 and set in the report cycle of
       block 3, and the other chips' antennas clear. The tail's packets and
       the frames on both links equal the sum of each chip's model run alone,
       and every SK read equals its chip's model
     - Verilator
   * - ``test_long_cable_align_fault``
     - tail at position 2, lane delays of 29, 21, 3 and 0 link cycles and a
       cable of 58 ticks on the middle-to-tail link, and the ALIGN word of one
       frame on lane 2 failing its form: twelve clean frames first, all
       added, then only the frame hit goes out local-only. The frames after
       it are added, the tail's packets and both links' frames equal the sum
       of each chip run alone, and the receive and upstream counters of the
       middle and the tail are exact
     - Verilator
   * - ``test_quick_restart_every_chip``, ``test_timebase_load_while_running``
     - every chip stopped and started again 30 cycles later with one
       ``T_START``, or every chip loading the timebase at one sync while
       running: the new run's first two frames are added at the middle and
       the tail, and the packets, frames and counters (``CNT_UP_MISSING``,
       ``CNT_UP_STALE``, ``CNT_UP_MATCH`` and ``IRQ_STATUS.UP_MISSING``) equal
       the models
     - Verilator
   * - ``test_idle_link_clocks``
     - the head's ``i_rx_clk`` and the tail's ``i_tx_clk`` stopped for good
       with their resets released. Before that the head's receiver is
       aligned in the middle role and taken into a frame, and the tail runs
       as a head until its transmitter is inside its first frame. After a
       core reset the chain runs in mode 2 with input. Every chip's
       ``STATUS`` after the reset, while running and after the stop, and its
       counters, ``IRQ_STATUS`` and ``o_irq`` after the stop equal the
       models, with ``RX_ALIGNED`` 0 on the head. The links' frames and the
       tail's packets are bit-exact
     - Verilator
   * - ``test_stop_at_readout_start``
     - every chip stopped in mode 0 by a ``CTRL`` write whose handshake comes
       one cycle before the tail's readout start of frame ``g``, then started
       again and stopped with the handshake in the cycle before it, so that
       the tail's stop cycle is that readout start and the middle's is its
       own for ``g + 256``. Each handshake is aimed by a measured lead and
       seen on the ports, and a read of the head's ``CTRL`` in the handshake
       cycle and in the next one shows the stop cycle. In both cases frame
       ``g`` is not read out and is counted in ``CNT_UP_STALE`` as the
       stopped schedule passes it. ``CNT_UP_MATCH``, ``CNT_UP_STALE`` and
       ``CNT_FRAMES`` of the middle and the tail are checked by the rules of
       the specification
     - Verilator

Units
=====

The units with their own benches are the wrappers, the ingest, the branch
filters, the beam lanes with the adder tree, the model engine, the phasor, the
aligner, the tail, the control unit, the SK unit and the two link units. Each bench checks
its unit against the model's functions for that step and carries the unit's
directed cases: the buffer limits and epochs of the ingest, mu wrapping and
rate reversal in the lanes, bursts, errors and switch edges of the table
slave, epochs that raise and lower the mode in the engine, every case that the
Murphi models of the aligner produced, and the crossing FIFO's resets of
either or both sides at seventeen clock ratios and phases. Three traces of the
crossing FIFO's proofs are replayed step by step. The first is a stale
acknowledge after a reset, and the second an acknowledge cut short by a write
reset, after which both sides must run again within 32 cycles of each clock.
The third is a stop flag taken late after a stale acknowledge
(``test_cdc_late_stop_after_stale_acknowledge``), with the simulator's
synchronizer jitter forced at the nine edges where the proof
``cdc_metastable`` took a bit late. It failed on the one-bit handshake and
passes on the handshake of tags (the design review, V14), where the trace is
no longer a failure but still a stress of resets. The wrappers bench also
keeps
the enables of four of its RAMs busy through short resets, in which no word
may be written or read and the last word read must hold at the output. The
aligner bench
also sends frames whose run flag rises, falls, or drops and returns partway,
in every role, and checks that only whole frames leave
(``test_partial_run_frames``), and a partial frame right after a matched one
(``test_partial_frame_after_match``).

Each unit bench also resets its unit for one edge, and for a few more where
registers without reset lie deeper, at random cycles in traffic and just after
a stop, and checks the traffic that follows against its reference. These are
``test_one_edge_resets`` and ``test_two_edge_resets`` of the beam lanes (the
adder tree fed by the lanes, and at least one reset meeting a non-zero output
in the last lane stage), ``test_one_edge_resets``,
``test_4bit_one_edge_resets`` and ``test_short_resets`` (2 to 4 edges) of the
branch filters, ``test_one_edge_resets``, ``test_4bit_one_edge_resets`` and
``test_two_edge_resets`` of the tail, ``test_short_resets`` of the phasor,
the ingest (1 to 5 edges) and the SK unit (1 to 10 edges in each phase of a
decision), ``test_short_resets_in_traffic`` of the model engine,
``test_short_reset_in_traffic`` and ``test_short_reset_after_stop`` of the
aligner (1 to 3 edges, eight one-edge resets around a readout start),
``test_one_edge_core_resets_in_run_and_stop`` and
``test_two_edge_core_resets_in_run_and_stop`` of the control unit, and
``test_fifo_flops_short_resets``, ``test_fifo_ram_short_resets`` and
``test_sync_short_resets`` of the wrappers. The link units reset each of
their domains: ``test_short_core_resets``, ``test_short_tx_resets`` and
``test_one_edge_core_reset_row_sweep`` (a one-edge reset at each of rows 36
to 52 of a frame) of the transmitter, and
``test_short_core_resets_in_traffic``, ``test_short_core_resets_after_stop``,
``test_short_rx_resets_in_traffic``, ``test_short_rx_resets_after_stop`` and
``test_idle_rx_clock_one_edge_core_reset`` of the receiver, where the core is
not ready for 4 to 12 cycles around each reset.

The crossing FIFO's stress tests (``test_cdc_flops_reset_stress`` and
``test_cdc_ram_reset_stress``) run random reset episodes at each of four clock
pairs, the link and core clocks both ways and 2:1 both ways, with the
synchronizer jitter on. Verilator runs 500 episodes at each pair and the
simulator 200, because with 500 the simulator's run of the whole bench
(``make test BENCH=wrappers``) took 558 s of its 600 s time limit on a loaded
machine. An episode is a reset of one side, of both sides in the same cycle or
a few cycles apart, a reset of one side in the other's restart, a second reset
of the same side back to back or in its own restart, or a chain of three to
six resets of one to three cycles. About half the resets last one cycle, and
the next episode may start in the same cycle. Each word carries its sequence
number and a check pattern made from it. A word read must have been written
while the write side was out of reset, in order, and never twice. A word may
be missing only if a reset of either side was on at some time from its write
to the read of a later word, or had ended less than 32 cycles of the slower
clock before its write, because the other side can learn of a reset that late.
Every 25 episodes, and at the end of each clock pair, traffic runs for 104
cycles of the slower clock with no reset and the FIFO is then drained. A word
must have been written after the restart bound, and every word that the loss
rule keeps must come out. The write side must also show ready before each
clock has had 32 edges after the last reset. The flush checks of the
seventeen-ratio tests run as well. With ``SEED=1`` each test gives about 3,250
resets and 33,000 words read on Verilator, and about 1,300 resets and 13,000
words read in the simulator.

``make test BENCH=wrappers JOBS=1`` with the two tests as the filter took 65 s
of CPU time on Verilator and 51 s in the simulator, the two tests together,
with the Verilator model already built and the simulator's compile included.

On the handshake of tags both tests pass in both simulators with ``SEED=1``,
and on Verilator with ``SEED`` 2 and 3.
On the one-bit handshake before it, both tests passed with
``SEED`` 1 to 3 (up to 4,600 resets each at 700 episodes a pair), so they
did not reach the case that ``test_cdc_late_stop_after_stale_acknowledge``
replays. On faulted copies of that FIFO they failed with mutants cdc2 and
cdc5, which the restart check and the twin ``a_both_sides_restart`` both
caught. cdc5 had been caught before only by the replay of the miter's trace.

The aligner bench's reference is the model's upstream buffer. Each upstream
frame takes its slot at its first column and holds it until its verdict, also
when the verdict releases it, and a frame cut short without a verdict holds it
until the flush. The random runs (``test_random_outcomes`` and its 4-bit twin)
mix matching, stale, far-future, mismatched, bad and wrongly sequenced frames.
``test_random_outcomes_slot_at_header`` is a draw of the same mix (seed 108)
in which the upstream frame for local frame 21 finds the buffer full at its
first column, although a slot is free again by its verdict. The design drops
it and frame 21 goes out local-only, as the reference says. A reference that
took the slot at the verdict would have added it, and the test fails if the
draw stops telling the two rules apart.

The control unit's bench drives ``ngp_ctrl`` alone and checks every counter,
interrupt and register read against an event model in every cycle, with the
register map taken from the software header.
It also sets ``CTRL.WIDTH`` while stopped, sees it refused while running,
and stages all 32 coarse delays through an epoch. A timebase load ends a
pending epoch there, and an arm in the cycle of the load is refused. The SK
registers are checked for their reset values, the range of ``m`` and the
staging of ``SK_CTRL``, the bounds written while an epoch is pending, the
report counts and the interrupt, and the capture with an arm in the cycle of
a completed capture, with the report and capture inputs driven by the bench.

The tail bench runs its packet, latency, backpressure and drop cases with
4-bit input too, against its own computation of the halves' sum and of the
10-beat packet. A coherent full-scale source there saturates every sample of
every 4-bit beam, and the FIFO is filled with packets of both widths.

The link benches drive their unit through the lane channel model of
``dv/lib/ngp_lanes.py`` and check every CRC against ``zlib.crc32``.

The SK bench (``dv/unit/sk``) drives ``ngp_sk`` at its ports as the control
unit and the ingest do: a read tag every cycle, the ingest's output for it
``INGEST_LAT`` cycles later with the flags as they are before the SK flag,
the active and shadow ``SK_CTRL``, the bounds a cycle after each register
write, the capture arm, ``i_running`` and the width. Its reference is the
model's SK unit, fed the very samples and flags the bench drove. The bench
compares ``o_flag`` in every cycle, and every report and capture strobe with
its cycle and fields, against the model. The flag for read tick ``t`` is
expected in the cycle ``TB = t + INGEST_READ_LAG + INGEST_LAT - 1``, a report
in ``TB = B + SK_DECISION_LAT + SK_REPORT_LAG - 1``, and the clear by a width
change three cycles after ``i_width`` changes. Bound values for the edge cases
are taken from the exact sums of the samples the bench is about to send.

.. list-table:: SK unit tests
   :header-rows: 1

   * - Test
     - Cases
   * - ``test_random_noise``
     - Gaussian noise in modes 0 to 3 with both widths, at ``m`` 8 and 9, with
       stuck, loud, flagged and missing antennas, and bounds written one cycle
       before the copy and in its cycle
   * - ``test_bound_edges``
     - per block, ``R`` exactly on both bounds (1.75 and 1 from built sample
       sets), one LSB inside and one LSB outside both, and the floor at
       ``S1 = SK_FLOOR * 2^m`` and one step above, with both widths
   * - ``test_every_m_at_full_scale``
     - one block at every ``m`` from 8 to 16, with an antenna at (-128, -128)
       or (-8, -8) captured, so ``S1 = 2^31`` and ``S2 = 2^46`` at ``m = 16``
   * - ``test_floor_edge``
     - ``S1 = SK_FLOOR * 2^m``, 7 less, and a block of zeros that passes both
       bounds
   * - ``test_untested_blocks``
     - one flagged and one missing sample in a block, a block cut by an epoch
       and one cut by a stop
   * - ``test_epochs``
     - an epoch on a block end that keeps ``SK_CTRL``, one that changes ``m``
       (flags cleared, decision dropped), one that changes the mode and cuts a
       block, and a new shadow written right after an epoch ends
   * - ``test_stop_start_and_width``
     - a stop with a decision in flight, a start that keeps the flags and a
       width change that clears them
   * - ``test_capture_timing``
     - arm strobes in ``TB = B + SK_COPY_LAG`` (block ``B`` taken) and a cycle
       later (the next block), an arm that cancels a pending one and one with
       a capture's done strobe (the capture completes first), the tick, an
       8-bit AP of 32 or more (zero sums, untested), and ``ENABLE`` at 0
   * - ``test_reset_clears``
     - a core reset with a flag set and decisions pending
   * - ``test_random_long`` (``make regress`` only)
     - 200,000 cycles of random epochs, stops, starts, width changes, bound
       writes around the copy and capture arms

* ``link_tx``: frames bit-exact in the head and middle roles in every mode,
  link clocks 390 ppm off, ALIGN spacing and IDLE fill, IDLE and ALIGN only in
  the other roles, 120 frames at full rate with no drop, resets of either
  side mid-frame with a row in the first cycle after a core reset, and core
  resets that flush the crossing FIFOs while the framer drops the columns of a
  frame stopped at the aligner. ``test_idle_tx_clock_tail`` stops the transmit
  clock for good while one frame is on the lanes and the next is written, with
  no reset of its domain. Core resets into the tail and then the single role
  must count no drop under traffic, and once the clock runs and its domain is
  reset the head role must send frames whole again.
* ``link_rx``: a clean link, skew and jitter with either clock faster, a
  corrupted ALIGN sequence number with zero skew and with one lane 32 link
  cycles late or early, a flipped control bit, dropped, inserted and repeated
  data words, lanes coming up at different times, random bit errors, lane
  overflow, bad CRC and header, a full crossing FIFO, resets of either side
  mid-frame, the roles that ignore the lanes, every counterexample of the
  search model at full size, and four random fault campaigns compared with a
  word-level model of the search. The ``test_lag_*`` tests send the same
  frames twice at lane delays of 29, 21, 3 and 0, clean and with one word
  fault on the third frame (an ALIGN word that fails its form on the middle,
  latest and earliest lane, a dropped ALIGN word, and a dropped, inserted and
  repeated data word), and require every later frame's verdict within
  ``RX_FAULT_LAG`` of its clean twin. The ``test_link_rx_events`` tests reset
  the receive domain for one link cycle sixteen times, with the reset's phase
  stepped across the core period, after a frame that counts one CRC error or
  one alignment loss, and require one event per frame and none per reset.
  The ``test_idle_rx_clock`` tests leave the receive clock idle with no reset
  of its domain: from the start of the simulation (the first test of the
  bench, so it sees the random start state), after the clock stopped while
  aligned on a quiet link, and after it stopped in a frame with words waiting
  in the crossing and a CRC event not yet counted. Through a core reset into
  the head role and another into the single role, no word, flush, event or
  ``aligned`` may show in the core. The middle role must then work once the
  clock runs and its domain is reset.
* ``aligner``: ``test_quick_restart`` (stops of 20, 30 and 60 cycles with
  rows of the old run arriving for 80 cycles), ``test_load_while_running``
  (loads forward and backward) and ``test_far_future_in_hold`` (ten frames
  about 10^8 ticks ahead after a start and after a load) check that the new
  run's frames are added and that far-future frames are discarded as they
  commit. ``test_stop_at_readout_start`` stops a tail at position 3 with the
  stop cycle 4, 3, 2 and 1 cycles before the readout start of frame ``g``,
  in that cycle and one cycle after it, and a middle at position 1 in that
  cycle. Frames ``g`` and the two after it are committed by then, and every
  frame of the run is sent 150 cycles ahead of its readout. No readout may
  start in the stop cycle or later, and the counters read after the last
  frame sent has been discarded must equal the model's. So ``g`` is counted
  in ``CNT_UP_STALE`` for the stop in its readout cycle and every earlier
  one, and in ``CNT_UP_MATCH`` for the stop a cycle later.
* ``ingest``: ``test_lead_after_epoch_lowering_n`` (mode 3 to 0, 101 beats
  sent 800 ticks ahead, all written and read) and
  ``test_lead_across_epoch_all_modes`` (every pair of modes, leads of 255 and
  256 entries and nearby, stamps before, at and after the epoch) check the
  early limit across a pending epoch. ``test_one_edge_reset_mid_traffic``
  resets the unit for one edge in traffic.
* ``model_engine``: ``test_one_cycle_reset_after_landing`` resets the unit for
  one edge with bank 1 landed and checks the reset values, the kept table and
  the next run. ``ctrl``: ``test_one_edge_core_reset_mid_traffic`` does the
  same for the control unit in traffic.

Functional cover points
=======================

The top-level and chain benches sample the cover points below with
cocotb-coverage, from what the testbench drives and sees at the ports: the
packet monitor, the frames decoded from the transmit lanes, the register and
table accesses with their responses, the lane channel settings, the
word-level receiver model fed the very words each receiver gets, and the
reset inputs. Nothing is read from inside the design. The role, position and
enable of a chip are those of its last accepted ``CTRL`` write, and a counter
has stepped when a read returns a value other than the last one read since
the core reset (zero after it).

Each run of either bench writes its database to ``cover_points.yml`` in its
own run folder when the simulation ends. The checker merges the files of every
run under a build folder and prints the hits of every bin::

   python3 dv/lib/check_cover.py build

``make coverage`` runs the same check after the line and branch figures. The
checker exits 1 when a bin has no hit, when a run of the top-level, chain or
SK bench has no file or one older than the run, or when a file cannot be read
or does not hold exactly the bins of ``dv/lib/ngp_cover.py``.

The SK bench samples the three ``ngp.sk_unit`` points from the model's blocks,
once the unit's flags, reports and captures have matched the model in that
run.

.. list-table:: Cover points
   :header-rows: 1

   * - Point
     - Bins
     - Sampled when
   * - ``ngp.mode_role``
     - the 16 pairs of mode 0 to 3 and role single, head, middle, tail
     - a whole packet is taken (single, tail) or a frame is decoded from the
       transmit lanes (head, middle), with the mode of its header
   * - ``ngp.mode_change``
     - the 12 ordered pairs of different modes
     - two packets or link frames of one chip, 64 ticks apart in one run,
       differ in mode, which only an epoch under traffic can do
   * - ``ngp.position``
     - positions 0, 1, 2, 13, 14 and 15
     - a packet or link frame carries that position in the head, middle or
       tail role
   * - ``ngp.mu_wrap_switch``
     - modes 0 and 3
     - a probe capture equal to the model, at a block edge where a switch
       landed, for a pair whose delay rate changes sign at the switch and whose
       whole delay changes in the last eight samples before the edge, both
       from the banks written
   * - ``ngp.skew_window``
     - just inside, just outside
     - the latest upstream frame added and the earliest refused arrived within
       2.5 ticks of each other, in ``test_skew_window_edge``
   * - ``ngp.alignment_loss_mid_frame``
     - one bin
     - the receiver model loses alignment after the header of a frame
   * - ``ngp.lane_skew``
     - lanes 0 to 3 crossed with a skew behind the earliest lane of 0, 1-8,
       9-16, 17-24, 25-31 and 32 link cycles
     - a lane channel first carries words after its skews were set
   * - ``ngp.receiver_event``
     - CRC, header, alignment loss, lane overflow
     - the receiver model rejects a frame by its CRC or its header, loses
       alignment or overflows a lane FIFO
   * - ``ngp.counter_step``
     - the 17 counters of the counter table, any ``SAT_CNT`` and any
       ``FLAGCNT``
     - a read of the counter has stepped
   * - ``ngp.reset``
     - core, link receive and link transmit, each crossed with alone under
       traffic and an access in the first cycle
     - the reset starts while the other two domains are out of reset and
       traffic runs (queued input for the core, lane words in the middle or
       tail role for the receiver, the head or middle role for the
       transmitter); and, after such a reset of one domain alone, an AXI
       handshake on either slave in the first core cycle, a non-IDLE lane word
       driven in the first receive cycle, or a whole column on the transmit
       lanes in the first transmit cycle (seen one register later)
   * - ``ngp.packet_drop``
     - one bin
     - a whole packet is missing between two packets of one run
   * - ``ngp.tail_saturation``
     - tail
     - a ``SAT_CNT`` read has stepped in the tail role
   * - ``ngp.table_write_other_bank_active``
     - one bin
     - a table write is answered OKAY 512 ticks or more after the tick of an
       accepted switch arm, so the bank written is the inactive one
   * - ``ngp.axi_response``
     - register write and read OKAY and SLVERR, table write OKAY, SLVERR and
       DECERR, table read OKAY and DECERR
     - the register or table slave answers an access of the testbench
   * - ``ngp.width_mode``
     - 8-bit and 4-bit input crossed with modes 0 to 3
     - a whole packet is taken, with the input width and mode of its header
   * - ``ngp.half``
     - halves 0 and 1
     - a done probe capture is read with a valid table and an offset that was
       not clamped, for a lane pair of slot ``s`` (half ``s div 2``) armed
       while ``CTRL.WIDTH`` was set
   * - ``ngp.branch_saturation``
     - one bin
     - a read of ``CNT_BF_SAT`` has stepped
   * - ``ngp.width_mismatch``
     - 8-bit and 4-bit input of the chip that drops
     - a read of ``CNT_UP_MODE`` has stepped in the chain while the chip
       upstream was last set to the other input width
   * - ``ngp.sk_unit.outcome``
     - low, high, floor, untested by flags, untested by a cut
     - a reported decision has a tested AP that is low, high or below the
       floor, or an antenna left untested by a flagged or missing sample with
       ``ENABLE`` set, or a block is cut short by an epoch or a stop
   * - ``ngp.sk_unit.width_mode``
     - 8-bit and 4-bit input crossed with modes 0 to 3
     - a decision is reported with that width and mode
   * - ``ngp.sk_unit.m``
     - ``m`` from 8 to 16
     - a decision is reported with that ``m``
   * - ``ngp.sk``
     - low, high, floor, untested by flags and untested by a cut, crossed
       with 8-bit and 4-bit input and modes 0 to 3
     - a run of an SK test has ended with its packets and every SK read
       equal to the model: each compare that found an AP of a tested antenna
       out of band in a decision that landed, each antenna left untested by a
       flagged or missing sample, and each block cut by an epoch or the stop,
       with the block's width and mode, from the model's decisions of that
       run

The last four points are hit on Verilator in CI. The 4-bit bins of
``ngp.width_mode`` come from ``test_width4_full_rate_mode0`` to
``test_width4_full_rate_mode3`` of the top level and the 8-bit bins from the
top level's full-rate tests. ``ngp.half`` comes from
``test_width4_delay_probe`` and ``test_width4_mu_wrap_switch``,
``ngp.branch_saturation`` from ``test_width4_filter_saturation``, and
``ngp.width_mismatch`` from the chain's ``test_width4_upstream_of_other_width``
(8-bit) and ``test_width4_middle_of_other_width`` (both bins).
The bins of ``ngp.sk`` come from the SK tests of the top level and the chain,
every mode of both widths from the full-rate SK tests, which flag by all three
compares, take sparse input flags and end with a stop.

Line and branch coverage
========================

``make coverage`` measures the line and branch coverage of the shipped RTL,
which is every file of ``rtl/ngp_top.f`` except the ASAP7 macro models. Every
Verilator build of ``make test`` but the chain's is instrumented, and each run
leaves its own data file, so the target only merges what the last ``make test`` left and runs
no bench again. It prints the lines and branches reached in each file and in
the whole of ``rtl/``, with and without the exclusions, and writes annotated
sources to ``build/coverage/annotated``, where a line never reached is marked
``%000000``. A branch is one arm of an if (the else too, written or not) or of
a ``?:``, counted once over every instance of its module. A case item counts
as a line.

The target is 90% of the lines and of the branches, in each file and in the
whole, counted with the exclusions. Every run of every bench but the chain
must have left data. A missing data file, a line of
the merged data that cannot be read or a shipped file without any coverage
point fails the target.

An exclusion is for code that is not logic or cannot be reached.
``dv/coverage/exclusions.txt`` names each one by the text of its line, with a
reason, and a line that opens a conditional, a function or a ``begin`` takes
its whole block along. We exclude:

* the ``ifndef SYNTHESIS`` blocks of assertions and their check enables, and
  the input jitter of the synchronizer, which exist in simulation only,
* functions that set a parameter and so run only at elaboration,
* branches that cannot be reached, with the reason,
* branches that do run but that Verilator does not count because they end in
  a ``return`` inside a function, each with the test that reaches them.

Reachable logic gets a test instead. A miss that stays is written in the
known issues and listed in ``dv/coverage/known_misses.txt`` as
``file lines|branches  # reason``, so that it is printed and does not fail the
target, in the way ``dv/known_failures.txt`` works for tests.

Formal proofs
=============

``make formal`` runs every proof ``dv/formal/NAME/NAME.sby`` with SymbiYosys
in ``build/formal/NAME``, as many side by side as ``JOBS`` allows, and prints
one line per proof with its result, its depth (a bounded proof) or its engine
(an unbounded one), and its wall and CPU seconds. Yosys reads the RTL
unchanged through ``read_slang`` with ``SYNTHESIS`` defined, so the RTL's own
concurrent assertions are left out and the harness states every property as
an immediate assertion. A failed or undecided proof, an error, a missing tool
or a run past ``FORMAL_SECONDS`` (1,200 s by default) fails the target. A proof
listed in ``dv/known_failures.txt`` as ``formal sby NAME`` is reported and not
counted.
In ``make ci`` the proofs run beside the other steps, and their report comes
after the mutants'.

Each harness starts the unit in reset, drives its inputs freely and lets
either reset rise again in any cycle, except ``link_rx_relock``, which keeps
``i_rst_n`` high after the start. The assumptions each one makes are
listed in the table of proofs, and each is a rule of the unit's interface.
Every property also has a concurrent twin in a checker of ``dv/sva/``, bound
into every instance of the unit, so it runs under every bench that holds the
unit, in both simulators. The twins compare against a full reference queue
where the proofs use a watched word. The crossing FIFO's twin has no tags to
go by, so it matches the word shown against the record of words written, from
the first one still allowed, and its first assertion covers three properties
of the proof.

The SK proof cuts the sums and the comparator, so it holds whatever they
decide, and it holds the unit's framing and decision registers to a
reference count of ticks since the last restart through helper invariants in
the harness, which let it close by induction over 6 steps. A first landing
comes about 640 cycles after a restart at ``m = 8``, out of reach of a
bounded proof.

A watched word (or beat) is any one write that the proof picks. The harness
keeps its data and counts the words ahead of it, and checks that it leaves at
exactly its place with that data. Because the write and its data are free,
this holds for every word, so nothing is lost, duplicated or reordered.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 14 26 16 44

   * - Proof
     - Unit and parameters
     - Depth
     - Assumptions
   * - ``fifo``
     - ``ngp_fifo``, 3 words of 2 bits in flops
     - unbounded (PDR)
     - none besides the reset at the start
   * - ``packet_fifo``
     - ``ngp_packet_fifo``, 2 slots of 2 beats of 1 bit, with short packets
       of 1 beat
     - unbounded (PDR)
     - a close ends the oldest open packet and an abandon the newest, never
       with an open in the same cycle; writes go to open packets and beats
       below the packet length
   * - ``packet_fifo_four_slots``
     - the same harness with 4 slots, short packets as long as full ones
     - unbounded (PDR)
     - as ``packet_fifo``
   * - ``packet_fifo_four_slots_short``
     - the same harness with 4 slots and short packets of 1 beat
     - bounded, 12 steps
     - as ``packet_fifo``
   * - ``cdc_fifo``
     - ``ngp_cdc_fifo``, 4 words of 5 bits in flops, two clocks
     - bounded, 40 steps
     - each clock level lasts one or two steps, so the clocks run at any
       ratio from 1:2 to 2:1 and any phase; both resets are held at power-up
       until each side has taken a reset edge; the writer writes its count of
       accepted words
   * - ``cdc_metastable``
     - the ``cdc_fifo`` harness with 2 words of 6 bits, on a model of
       ``ngp_sync`` whose first stage may take a bit that has changed a cycle
       late, every step a possible clock edge
     - bounded, 40 steps
     - each clock has an edge in every step or every other step, so the
       ratio runs from 1:2 to 2:1; both resets are held until each side has
       taken three reset edges; the writer writes at most 63 words
   * - ``cdc_metastable_1to1``, ``cdc_metastable_1to2``,
       ``cdc_metastable_2to1``
     - as ``cdc_metastable``, at a fixed clock ratio
     - bounded, 56, 64 and 88 steps
     - as ``cdc_metastable``, with each clock's edges at a fixed rate
   * - ``cdc_restart``, ``cdc_restart_1to2``, ``cdc_restart_2to1``
     - the ``cdc_metastable`` harness with the restart check alone, at the
       fixed ratios 1:1, 1:2 and 2:1
     - bounded, 80, 100 and 100 steps
     - as ``cdc_metastable_1to1`` and its twins
   * - ``table_axi``
     - ``ngp_table_axi``, as in the product
     - bounded, 14 cycles
     - none besides the reset at the start
   * - ``ctrl_axil``
     - ``ngp_ctrl`` whole, with ``ngp_ctrl_time``, as in the product
     - unbounded (PDR)
     - none besides the reset at the start
   * - ``link_tx``
     - ``ngp_link_tx_framer``, full size, free RAM and CRC
     - unbounded (PDR)
     - the descriptor at the head of a crossing FIFO stays unchanged until
       it is taken; when a crossing FIFO stops, its valid falls and stays low
       through the flush that follows a cycle later
   * - ``link_tx_align``
     - the same harness, with the ALIGN helpers
     - unbounded (induction, depth 12)
     - as ``link_tx``
   * - ``link_rx_search``
     - ``ngp_link_rx_search``, full size, free heads
     - unbounded (PDR)
     - none besides the reset at the start
   * - ``link_rx_frame``
     - ``ngp_link_rx_frame``, full size, free CRC
     - unbounded (PDR)
     - columns come as the search passes them on; the position stays
       unchanged
   * - ``link_rx_frame_crc``
     - the ``link_rx_frame`` harness with ``CRC_HALF``, free CRC
     - unbounded (induction, depth 5)
     - as ``link_rx_frame``
   * - ``crc32``
     - ``ngp_crc32``, whole columns, against a bitwise reference
     - unbounded (PDR)
     - none besides the reset at the start
   * - ``link_rx_relock``
     - four ``ngp_link_rx_lane`` and ``ngp_link_rx_search``, frame of an
       ALIGN column and 2 data columns, lane FIFOs of 8 words
     - bounded, 25 steps
     - a transmitter model, a fixed skew of up to one cycle, the crossing
       never full, a clean link from the first cycle after reset
   * - ``aligner_slots``
     - ``ngp_upstream_buffer``, full size, free RAM and head classes
     - unbounded (induction, depth 3)
     - readout starts at least 64 cycles apart
   * - ``aligner_stamp``
     - ``ngp_upstream_buffer``, full size, free RAM
     - unbounded (induction, depth 3)
     - as ``aligner_slots``; a readout start two cycles after a valid base
       tick whose low six bits are zero
   * - ``aligner_frames``
     - ``ngp_aligner`` whole, full size, free rows out of the skew buffer's
       RAM, free upstream RAM
     - unbounded (induction, depth 8)
     - local ticks rise from one valid row to the next within a reset and
       never reach the top of the range; role and position change only
       while the datapath is stopped
   * - ``sk_flags``
     - ``ngp_sk`` with its sums and comparator cut to free values, at the
       smallest block (``m = 8``), in every mode
     - unbounded (induction, depth 6)
     - tags are valid and advance one tick per cycle; restarts fall on
       512-tick boundaries; the mode changes only at a restart; run stays set
       from a restart until the datapath stops

Buffers and bus slaves
----------------------

In ``packet_fifo``, two slots are the fewest in which an abandon meets a close
or the last read of an older packet in the same cycle (the case V4 of the
design review), and with four slots all three fall in one cycle. The slot
count must be a power of two, as in the product.

Packets of 4-bit input are shorter than their slot, and the FIFO keeps the
length of each slot. With two slots the proof mixes both lengths. With four
slots and both lengths PDR did not finish within the 20 minutes that
``make formal`` gives a proof, so the unbounded proof there uses one length
and the mix is checked to 12 steps.

In ``cdc_fifo``, 40 steps hold 10 to 20 cycles of each clock, enough for a
reset of one side while the other is still in its own handshake. The writer's
data is its count of accepted words, so each word shown carries its place in
the write order, and the FIFO never looks at its data. A word counts as
written before a flush if it was accepted before a reset of the read side, or
before the last write reset that the read side's flush answers.

``cdc_metastable`` runs the checks of ``cdc_fifo`` on a model of the
synchronizer that stands in for ``ngp_sync`` in the proofs named after it and
in ``cdc_restart`` and its twins. At each edge the model's first stage takes its input as
it stood at a free step since the step its last edge took, and each bit that
changed in the step before that one may still be old. A flag can so arrive a
whole cycle late, as a bit can in silicon when its first flop resolves to the
old value, and a tag or pointer that jumps at a reset can be taken as a mix of
old and new bits. Within one word a bit is taken late only together with
every bit that changed after it, because a bit that settled well before the
edge is not metastable. Without that rule a gray pointer that a faster writer
steps twice in one read cycle could be taken as a value it never held. The
simulator's jitter takes a whole word a cycle late, which the model includes.
Both resets are held until each side has taken three reset edges, so no
failure rests on state from before a side's first reset, and the writer
writes at most 63 words, so its tags never wrap.

These proofs treat every step in which a clock is high as an edge of that
clock, and each clock has an edge in every step or every other step. The
ratio is then free from 1:2 to 2:1 and may drift within that range, in half
the steps that clock levels take. ``cdc_metastable`` runs 40 steps with the
ratio free. The proofs at a fixed ratio run further, 56 steps at 1:1, 64 at
1:2 and 88 at 2:1. The shortest traces in which both sides restart twice
after the power-up resets take 35, 48 and 50 steps there, which a cover
statement of two restarts found in a copy of the harness. Two restarts that each took the whole bound of 32 cycles of the
slower clock would need about 134 steps at 1:2, which these proofs do not
reach (see the known issues).

In ``cdc_restart`` both sides must run again once each clock has had 32
edges since the last step with either reset low, with late captures. At 1:1
its 80 steps hold 32 edges of each clock after a last reset up to step 48,
and ``cdc_restart_1to2`` and ``cdc_restart_2to1`` reach a last reset at
step 36 in 100 steps. With the ratio free, BMC had reached only step 40 of 56
after eight minutes, so that form is not run. The twin
``a_both_sides_restart`` checks the same bound in every bench, and so does
the assertion ``a_restart_bound`` at the end of ``ngp_cdc_fifo``.

Before the restart handshake of tags (the design review, V14) the product
failed ``cdc_metastable`` at step 37, on a model that took bits late only from
the step before an edge. On the present model the one-bit handshake fails
at step 21, where the read side offers a word it has already passed.

The table slave's master is free, so bursts of any length, size and type
come at any time with any write strobes, and the slave counts the beats of a
write burst by its length. 14 cycles hold a write and a read burst of a few
beats each with back-pressure on both response channels, but not a burst of
the full 256 beats.

The register slave is proved on the whole control unit, timebase, staged
settings and counters included, because the proof fits in about 12 s of CPU.
Every input is free, so the master may drop or change a request before it is
taken and the event, probe and status inputs move at random. The slave
answers a request in the cycle after its handshake and we prove exactly that.
With the hold rule and the rule that no response comes without an open
request, this means each request is answered once. A request still open when
a core reset comes gets no response, because the reset drops it.

Link units
----------

The link units take their sizes from the package, so their proofs run at full
size. The framer's local FIFO keeps its columns in a RAM, and the CRC unit
sits beside the column path. The framer's harness replaces both with
stand-ins whose outputs are free in every cycle, so a proof holds for any
column data and any CRC. None of its properties reads the data of a data
column, and the column classes are taken from the control bits and the low
byte of lane 0 (the twin checks every lane word in full). The header fields of
the descriptors are zero, as only the cancel flag and the word count steer
the framer.

The ALIGN proof is by induction. We add helper assertions that tie the lane
watch to the framer's ALIGN counter and number four cycles back, and the
counter to the column index during a frame. They are proved with the rest.

The search harness gives the lane heads, the overflow, the hold and the
enable free values in every cycle and makes no assumption, and the head data
is zero, as it only passes through. It also checks that a lane skips only
while searching, only with a pop, and never on the column that aligns.

The deframer's harness takes its columns as the search passes them on, which
the search proof shows: data columns only inside a frame opened by an ALIGN
column, the header first and the trailer 50th, a release only between a
header and the trailer and never with a data column, and an ALIGN column
there only with a release. The position stays unchanged, as it only changes
while the chip is stopped. The column data is free, and the harness checks
each header against the field layout on its own. The CRC unit is a stand-in
with free outputs, so this proof covers the header half of the verdict and
the framing.

The CRC half of the verdict is proved in two parts. ``crc32`` proves the CRC
unit against our own reference, the bitwise loop of the standard polynomial.
The solvers could not settle the loop itself against 512 free bits, so the
reference's column step is the XOR of the images of the set bits, each found
by running the loop on that bit alone while the harness is elaborated. This
is exact, because the loop is linear. ``link_rx_frame_crc`` keeps the free
stand-in and proves that the unit gets the frame's data columns with the
trailer's CRC field zeroed, and that a commit sees the unit's output equal to
that field stepped over 32 zero bits. Since that step is invertible, a
committed frame carries the CRC of its header, its payload and the first 60
bytes of its trailer. The transmitter's short column is checked by the twin
of the CRC unit only.

The relock proof compiles four lanes and the search against a small package
in its own folder, because the sizes are package constants: a frame of an
ALIGN column and two data columns, and lane FIFOs of eight words. A
transmitter model sends frames at will and an idle ALIGN column three cycles
after the last one, with a fixed skew of up to one cycle. The 400 link cycles
of the specification are scaled by the sum they were derived from, to 23
cycles. The proof covers a link that is clean from the first cycle after a
receive reset. Runs that put faulty words on the lanes first did not finish
in the time of ``make formal`` (see the known issues).

Aligner
-------

The aligner's proofs run on the upstream buffer, where the slots and the
match live. The buffer takes its sizes from the package, so they run at full
size with six slots, which is enough for a frame being written, queued
frames and a readout to collide. The frame RAM is a stand-in with free read
data, as no property reads the rows. Words, flushes, the base tick and the
readout starts are free, with two assumptions that the aligner's row stages
give the buffer. Readout starts are at least 64 cycles apart. A readout start
comes two cycles after a valid base tick whose low six bits are zero, and
that tick is the readout's frame. The first is checked by the twin
``a_readouts_apart`` in every aligner, and the second follows from how the
aligner connects the buffer to its row stages.

The harness keeps its own owner for every slot (none, writer, queue or
readout) and moves it on the buffer's own strobes for allocate, commit,
release, dequeue and readout end, so a step the buffer takes from the wrong
owner, or two steps on one slot in a cycle, fails the proof. For the stamp
proof it also keeps each slot's stamp and mode as the header word gave them.
The slot proof cuts the registered window classes of the slots, so the head
may be taken, matched or purged in any cycle. The stamp proof keeps them.

Both proofs are by induction with helper assertions that are proved with the
rest: the owners agree with the buffer's slot states, the queue between its
pointers holds exactly the queued slots, each once, the write and read
addresses follow the column and readout counters, and an owned slot's stamp
and mode equal the shadow copies. The check that a matched frame's rows are
added at the frame's own ticks is in the aligner, two cycles after the
readout start, and only its twin checks it there.

The third property, that every local frame leaves once and in order whatever
the upstream side does, is proved on the whole aligner by ``aligner_frames``.
The skew buffer's row RAM is a stand-in with free read data, so its rows
carry any valid and run flags, while the skew buffer rebuilds their ticks from
the input ticks as in the product. Upstream words, flushes, the running flag
and the reset are free, so upstream frames may be missing, corrupt, late,
early or repeated. The frames out are checked against the local rows alone,
so one aligner is enough. A frame goes out only with its 64th row after 63
rows with run and following ticks (``a_frame_whole``), each frame out is later
than the one before (``a_frame_in_order``, whose twin compares frames within
a run only, because a timebase load can move the ticks back and always stops
the datapath for a cycle), and a frame whose 64 rows left
the skew buffer with run while the aligner ran until its last row was added
goes out five cycles after that row (``a_frame_due``). The helper assertions
tie the skew buffer's output tick to the input tick, its hold and its run
length, and the completeness flag to both row counts. Yices returned a false
trace on this harness, so it runs on bitwuzla.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 36 14 10 40

   * - Property
     - Unit
     - Proof
     - SVA twin
   * - ``o_count`` equals writes less reads since the last reset
     - ``ngp_fifo``
     - ``fifo``
     - ``a_count_exact``
   * - ready exactly while a slot is free, valid exactly while a word is held
     - ``ngp_fifo``
     - ``fifo``
     - ``a_ready_iff_room``, ``a_valid_iff_words`` (flops), and
       ``a_valid_only_with_words``, since a RAM FIFO shows a word two cycles
       after its write
   * - a watched word reaches the head after exactly the words written
       before it, with its data
     - ``ngp_fifo``
     - ``fifo``
     - ``a_head_in_order``
   * - nothing ready or valid and a zero count in the cycle after a reset
     - ``ngp_fifo``
     - ``fifo``
     - ``a_idle_after_reset``
   * - the free slot is the next after the open packets, and room is shown
       exactly while a slot is free
     - ``ngp_packet_fifo``
     - ``packet_fifo``, ``packet_fifo_four_slots``
     - ``a_free_slot``, ``a_room_exact``
   * - the used count equals the open packets plus the closed packets whose
       last beat has not been accepted on the stream, through any mix of
       open, close, abandon and read in one cycle
     - ``ngp_packet_fifo``
     - ``packet_fifo``, ``packet_fifo_four_slots``
     - ``a_slots_exact``
   * - a beat is offered only while a closed packet is still to be sent, and
       the last beat of each packet, and only it, carries ``tlast``
     - ``ngp_packet_fifo``
     - ``packet_fifo``, ``packet_fifo_four_slots``
     - ``a_only_closed_sent``, ``a_last_beat_marked``
   * - a watched beat of a watched closed packet leaves after every packet
       closed before it, with the data last written to it
     - ``ngp_packet_fifo``
     - ``packet_fifo``, ``packet_fifo_four_slots``
     - ``a_beats_in_order``
   * - nothing offered, room shown and slot 0 free in the cycle after a reset
     - ``ngp_packet_fifo``
     - ``packet_fifo``, ``packet_fifo_four_slots``
     - ``a_idle_after_reset``
   * - the read side offers only words that were written
     - ``ngp_cdc_fifo``
     - ``cdc_fifo``, ``cdc_metastable`` and its fixed-ratio proofs
     - ``a_shown_written_in_order``
   * - no word written before a flush is offered after it
     - ``ngp_cdc_fifo``
     - ``cdc_fifo``, ``cdc_metastable`` and its fixed-ratio proofs
     - ``a_shown_written_in_order``
   * - words leave in write order and none twice
     - ``ngp_cdc_fifo``
     - ``cdc_fifo``, ``cdc_metastable`` and its fixed-ratio proofs
     - ``a_shown_written_in_order``
   * - with no flush or read reset between two reads, none is skipped
     - ``ngp_cdc_fifo``
     - ``cdc_fifo``, ``cdc_metastable`` and its fixed-ratio proofs
     - ``a_shown_none_lost``
   * - from the first edge that samples its reset, a side takes no word
     - ``ngp_cdc_fifo``
     - ``cdc_fifo``, ``cdc_metastable`` and its fixed-ratio proofs
     - ``a_none_taken_in_reset_wr``, ``a_none_taken_in_reset_rd``
   * - both sides run again within 32 cycles of each clock after the last
       reset of either side
     - ``ngp_cdc_fifo``
     - ``cdc_restart`` and its fixed-ratio proofs
     - ``a_both_sides_restart``
   * - each write burst gets one response, only after all its beats, with its
       own id, in order of the address handshake
     - ``ngp_table_axi``
     - ``table_axi``
     - ``a_b_only_after_all_beats``, ``a_b_id_in_order``
   * - each read burst gets exactly its beats, with its id and the last one
       marked, and no read data comes without a request
     - ``ngp_table_axi``
     - ``table_axi``
     - ``a_r_only_for_request``, ``a_r_id_in_order``,
       ``a_r_last_on_last_beat``
   * - BVALID and RVALID are held with a stable payload until ready
     - ``ngp_table_axi``
     - ``table_axi``
     - ``a_b_held``, ``a_r_held``
   * - a write takes its address and its data in the same cycle
     - ``ngp_ctrl``
     - ``ctrl_axil``
     - ``a_write_whole``
   * - each write and each read is answered in the cycle after its handshake,
       with at most one request open on each channel
     - ``ngp_ctrl``
     - ``ctrl_axil``
     - ``a_b_after_write``, ``a_r_after_read``, ``a_one_write_open``,
       ``a_one_read_open``
   * - no BVALID or RVALID without an open request
     - ``ngp_ctrl``
     - ``ctrl_axil``
     - ``a_b_only_for_request``, ``a_r_only_for_request``
   * - BVALID and RVALID are held with a stable response code and read data
       until ready
     - ``ngp_ctrl``
     - ``ctrl_axil``
     - ``a_b_held``, ``a_r_held``
   * - nothing ready or valid on the register slave in a reset cycle
     - ``ngp_ctrl``
     - ``ctrl_axil``
     - ``a_idle_in_reset``
   * - no lane valid after an edge in transmit reset, all four valid after
       every other edge
     - ``ngp_link_tx_framer``
     - ``link_tx``
     - ``a_no_valid_in_reset``, ``a_valid_out_of_reset``
   * - every column on the lanes is IDLE, ALIGN or data on all four lanes
     - ``ngp_link_tx_framer``
     - ``link_tx``
     - ``a_column_kind``
   * - a frame starts right after an ALIGN column and its 50 data columns
       leave back to back
     - ``ngp_link_tx_framer``
     - ``link_tx``
     - ``a_frame_starts_after_align``, ``a_frame_back_to_back``
   * - every header on the lanes follows a descriptor taken without a cancel,
       and each such descriptor gives one frame before the next is taken, so
       a cancelled frame leaves nothing on the lanes
     - ``ngp_link_tx_framer``
     - ``link_tx``
     - ``a_no_frame_without_descriptor``, ``a_each_frame_sent_once``
   * - ALIGN columns at most 64 columns apart, the first within five columns
       of a reset with number 0, each next one numbered one more
     - ``ngp_link_tx_framer``
     - ``link_tx_align``
     - ``a_align_spacing``, ``a_align_numbers``
   * - a column passed on was popped from all four lanes at once, and never
       mixes ALIGN and data heads
     - ``ngp_link_rx_search``
     - ``link_rx_search``
     - ``a_column_whole``, ``a_column_not_mixed``,
       ``a_data_column_all_data``
   * - an ALIGN column passed on had four ALIGN heads with one number, and
       carries that number
     - ``ngp_link_rx_search``
     - ``link_rx_search``
     - ``a_align_column_one_number``
   * - only present heads are popped, and while aligned all four or none
     - ``ngp_link_rx_search``
     - ``link_rx_search``
     - ``a_pop_only_present``, ``a_aligned_pops_whole``
   * - data columns are passed on only inside a frame, the header first and
       the trailer as the 50th
     - ``ngp_link_rx_search``
     - ``link_rx_search``
     - ``a_data_inside_frame``, ``a_header_first``, ``a_trailer_last``
   * - a release comes only after a header and before the trailer, and an
       ALIGN column there always releases the frame
     - ``ngp_link_rx_search``
     - ``link_rx_search``
     - ``a_release_inside_frame``, ``a_early_align_releases``
   * - the deframer's words leave as header, 48 payload words, trailer and
       verdict, and nothing outside a frame
     - ``ngp_link_rx_frame``
     - ``link_rx_frame``
     - ``a_header_opens``, ``a_words_inside_frame``, ``a_payload_count``,
       ``a_trailer_count``
   * - a commit verdict follows all 50 data words of its frame, whose header
       passed the header checks, and carries the number of the frame's ALIGN
       column
     - ``ngp_link_rx_frame``
     - ``link_rx_frame``
     - ``a_commit_whole``, ``a_commit_good_header``, ``a_commit_own_number``
   * - every upstream slot step (allocate, commit, release, dequeue,
       readout end) takes the slot from the owner it names, a slot takes at
       most one step a cycle, and the writer, the queue and the readout hold
       exactly their own slots
     - ``ngp_upstream_buffer``
     - ``aligner_slots``
     - ``a_allocate_free``, ``a_commit_written``, ``a_release_written``,
       ``a_pop_queued``, ``a_done_read``, ``a_one_step``,
       ``a_owners_counted``
   * - the frame RAM is written only inside the writer's slot and read only
       inside the readout's slot
     - ``ngp_upstream_buffer``
     - ``aligner_slots``
     - ``a_write_own_slot``, ``a_read_own_slot``
   * - a matched frame carries the stamp of the readout's frame and its mode,
       and its slot keeps that stamp until the readout ends
     - ``ngp_upstream_buffer``
     - ``aligner_stamp``
     - ``a_add_first_row``, ``a_add_same_frame``
   * - a frame goes out only after its 64 rows left the skew buffer with run
       and following ticks, frames go out in rising order, and a frame whose
       64 rows left with run while the aligner ran goes out five cycles after
       its last row
     - ``ngp_aligner``
     - ``aligner_frames``
     - ``a_frame_whole``, ``a_frame_in_order``, ``a_frame_due``
   * - no readout starts in the stop cycle or while the datapath is stopped
     - ``ngp_aligner``
     - ``aligner_frames``
     - ``a_readout_running``
   * - the CRC unit's output, two cycles after each column, is the CRC-32 of
       the columns since the last first one
     - ``ngp_crc32``
     - ``crc32``
     - the checker of ``ngp_crc32`` in every instance
   * - a commit sees the CRC unit's output equal to the trailer's CRC field
       stepped over 32 zero bits, and the unit gets the frame's columns with
       that field zeroed
     - ``ngp_link_rx_frame``
     - ``link_rx_frame_crc``
     - ``a_commit_crc``, ``a_crc_columns``
   * - on a clean link the lanes are aligned within the relock bound (23
       cycles at the proof's sizes)
     - ``ngp_link_rx_lane``, ``ngp_link_rx_search``
     - ``link_rx_relock``
     - none, as a clean link is a property of the stimulus; the receiver
       bench's relock test checks the 400 link cycles
   * - an SK flag changes only on a read tick where a decision of a tested
       block may land (``SK_DECISION_LAT`` ticks after a block end of the run,
       or of the run before an epoch that keeps ``SK_CTRL``), at a change of
       ``SK_CTRL`` in force, at a width change or at a reset, seen at the read
       stage D
     - ``ngp_sk``
     - ``sk_flags``
     - ``a_flag_changes_on_spec_ticks``, at every ``m``

Mutants
=======

``make mutants`` applies each deliberate test bug of ``dv/mutants/table.csv``
to its own copy of the RTL and runs the row's check on it. For most rows that
is the unit's bench, and the mutant is killed when a test fails or an
assertion fires. A row whose bench is ``formal:NAME`` runs that proof of
``dv/formal`` instead, and a failed proof kills it. Two proofs are proofs of
equality, written afresh for each faulted copy, and a row on one of them
passes only when the copy is proved equal to the product:

* ``formal:cdc_miter`` puts the product and the renamed faulted crossing FIFO
  on the same clocks and inputs and compares every output at every step once
  both have been reset, unbounded, with PDR.
* ``formal:rtl_equiv`` takes the one module whose file the fault changed, at
  its default parameters, reads it from the product and from the copy with
  Yosys, and flattens and folds each side. It then pairs the registers and
  wires of the same name, merges the cells that are structurally equal and
  proves every pair by SAT and by induction over two steps
  (``equiv_make``, ``equiv_struct``, ``equiv_simple``, ``equiv_induct``). The
  proof holds from any start state in which the paired registers agree. The
  ingest statistics and the branch filter are instanced at their default
  parameters, so it covers them as built. On the faulted copies of rows 41
  and 46, which their benches kill, the same proof leaves 24 and 184 pairs
  unproven, so it can fail.

A mutant that survives its bench must carry a written waiver in its row, and
at most two rows of the table may. A row on a proof of equality needs none.
``make mutants-ci``, which ``make ci`` runs, runs every row and takes each
bench's pass on the product from the ``make test`` that has just run. Its
last lines give the counts (killed, proved equal, surviving with and without
a waiver, and any row that did not build or run) and the ids of any row not
accepted, which fails the target. A mutant stops at its first failing test.
In a bench with a known failure, that test does not stop it, and an
assertion message can't be told apart from the known failure's, so such a
mutant stops at the first other test that fails.

Every row carries an anchor in its last column, which ties it to its own
statement. The anchor has the form ``N:HASH``, where HASH is the first 12 hex
digits of the SHA-256 of the row's line and the N lines either side, each
stripped of its indent and joined by newlines. N is the least reach at which
no other line of the same text in the file gives the same hash. Before it
builds anything, the runner checks the old text and the anchor of every
selected row at its line in the product, and checks them again on each copy
before it applies the fault. A row that fails the check is not run and is not
accepted, so the run fails. Its result names the line where the anchor now
stands (``anchor at line 75``), or reads ``anchor gone`` or ``no anchor``.

Thirteen rows have old text that stands on more than one line of their file,
and before the anchors only their line number kept them on their own
statement. Each of them is anchored at the least reach that sets it apart.

.. list-table:: Rows whose text repeats in their file
   :header-rows: 1

   * - Rows
     - File
     - Old text
     - Lines with that text
   * - 2
     - ``rtl/ngp_tail.sv``
     - ``if (!i_rst_n) begin``
     - 9
   * - 3
     - ``rtl/ngp_model_engine.sv``
     - ``if (!i_rst_n) begin``
     - 7
   * - 5
     - ``rtl/ngp_ingest_stats.sv``
     - ``if (!i_rst_n) begin``
     - 3
   * - 11
     - ``rtl/ngp_branch_filter.sv``
     - ``if (!i_rst_n) begin``
     - 4
   * - 15
     - ``rtl/ngp_upstream_buffer.sv``
     - ``if (allocate) begin``
     - 2
   * - 41, 42
     - ``rtl/ngp_ingest_stats.sv``
     - ``for (int u = 0; u < NUM_UPPER; u++) begin``
     - 3
   * - 43
     - ``rtl/ngp_branch_filter.sv``
     - ``for (int n = 0; n < NUM_NIBBLE; n++) begin``
     - 3
   * - 54
     - ``rtl/ngp_sk_accumulate.sv``
     - ``end else if (i_shift[0]) begin``
     - 2
   * - 59, 61
     - ``rtl/ngp_cdc_fifo.sv``
     - the two sides' count increments
     - 2 each
   * - cdc6, cdc7
     - ``rtl/ngp_cdc_fifo.sv``
     - ``.STAGES(PTR_STAGES)``
     - 2

``dv/mutants/draw.py --check`` checks every anchor at its row's line, then
sets each row in turn on every other line of its text and on the lines just
above and below its own, where the anchor must refuse it. On the RTL of this
release all 66 anchors hold, and all 163 moved placements are refused, 31 of
them on a twin line of one of the thirteen rows. The script
exits 1 on any anchor that does not hold or any placement it accepts.

An edit of an anchored line or of a line next to it fails the row. The row's
line is then set right by hand, with the help of the line that the runner
names, and ``dv/mutants/draw.py --anchor --ids ID`` writes its anchor afresh.
``draw.py --add`` writes the anchor of each row it draws. A row written by
hand, or merged from a table without the anchor column, leaves the anchor
empty, and ``draw.py --anchor`` fills every empty anchor once it has found
the row's old text on its line. It names, and leaves as it was, any row whose
anchor no longer holds, and then exits 1.

The table holds 66 rows.

* Rows 1 to 30 were drawn over the whole RTL before any run. Row 4 left when
  each coarse delay sample was given its own RAM entry, which removed its line
  and the shared-word pick it inverted. No run of it was recorded, and row 31
  was drawn in its place. Rows 32 to 39 were drawn on the link units, and row 40
  on the wrappers, in the place of row 30, whose statement had moved to the
  two-clock RAM wrapper. Row 40 holds row 30's fault on that line, so row 30
  is not repeated.
* Row 22 left when the split branch filter removed its line. It was killed in
  the last run that held it, and it is back with the same fault (``+`` made
  ``-``) on the line that now adds two neighbouring tap products. On the
  branch of the split filter the row had once been moved to that line, and a
  merge undid the move before it left, so that version never ran.
* Rows 41 to 50 were drawn on the lines that the 4-bit input mode added, with
  ``dv/mutants/draw.py --add --count 10 --seed nagpur-bf-width4 --since
  fe384fb``. The ``--since`` option limits a draw to the lines that a diff
  against the given revision shows as added, here the revision before the
  4-bit mode. Five of these rows are in control logic and five in the
  datapath, over the ingest, branch filter, beam lane, model engine, tail and
  control units.
* Rows 51 to 58 were drawn on the lines that spectral-kurtosis flagging
  added, with ``dv/mutants/draw.py --add --count 10 --units sk ingest ctrl
  --seed nagpur-bf-sk --since 9e75622``, the revision before the SK unit's
  RTL. Only three datapath lines could be drawn, so the draw gave eight
  rows, five in control logic and three in the datapath, four on the SK unit
  and four on the control unit's SK registers. None fell on the few lines
  that the flagging added to the coarse delay. The draw script stops on the
  ids of the cdc rows, so it ran on a copy of the table without them, and its
  rows were appended to this one.
* Rows cdc1 to cdc7 are faults of the crossing FIFO's reset handshake,
  written by hand. They were a table of their own, run by hand, and are now
  rows of this one. When the handshake of tags replaced the one-bit request
  and acknowledge, row 12 and rows cdc2 and cdc5 left, because their lines
  are gone. cdc3 is the same fault on the new stop flag, which now falls when
  the read side asks for its tag rather than when the tag is echoed. The
  other rows of the crossing FIFO keep their faults on their moved lines.
* Rows 59 to 64 were drawn on the lines that the handshake of tags added,
  with ``dv/mutants/draw.py --add --count 6 --units wrappers --seed
  nagpur-bf-cdc-tags --since 0b7e646``, in the place of row 12. The draw ran
  on a copy of the table without the cdc rows, because the script reads
  numeric ids only, and its rows were then added to the table. Three are in
  control logic and three in the tag cycle. They were drawn as rows 51 to 56
  beside the SK draw and took the next free ids when the two were joined.

No fault was rewritten to lose a survivor. Rows 6 and 8 were rewritten once,
when the control unit's time logic became a module of its own: the same
conditions now read the write strobes as ports. Rows 6, 7, 8, 19, 21, 23 and
29 moved from the top-level bench to the control unit's bench, where row 19,
which had survived at the top level with a waiver, is killed and lost its
waiver. cdc4 moved from the wrappers bench, which it survives, to
``formal:cdc_miter``, and rows 42 and 43 from their benches, which they
survive, to ``formal:rtl_equiv``. Their waivers were dropped, because each is
proved equal. On the handshake of tags cdc4 moved back with a waiver, because
the miter no longer finishes, and rows 59 and 61 moved from the wrappers
bench, which they survive, to ``formal:cdc_restart``, which kills them. After two RTL edits, rows 2, 3 and 5 stood for a while on
another line of the same text in their files, and they were put back on their
own statements. No run was recorded in that time. Their anchors now refuse
such a move. The beamformer and the
top level have no unit in ``dv/mutants/units.txt``, so no row falls on their
lines.

.. list-table:: Results of ``make mutants-ci``
   :header-rows: 1

   * - Rows
     - Killed
     - Proved equal
     - Waived
     - Surviving
   * - 1 to 40 (37 rows)
     - 37
     - 0
     - 0
     - 0
   * - 41 to 50
     - 8
     - 2
     - 0
     - 0
   * - 59 to 64
     - 6
     - 0
     - 0
     - 0
   * - cdc1, cdc3, cdc4, cdc6 and cdc7
     - 3
     - 0
     - 2
     - 0
   * - 51 to 58
     - 8
     - 0
     - 0
     - 0

Every row of the table, rows 51 to 64 included, ran in ``make mutants-ci``
of the release's CI run: 62 killed, 2 proved equal and 2 waived.

The rows of ``ngp_cdc_fifo.sv`` (26, 28, 59 to 64 and the cdc rows) were run
on the handshake of tags with ``python3 dv/mutants/run.py --ids ROWS
wrappers``. The other rows come from the last run of ``make mutants-ci``, and
their lines have not changed since.

Rows 42 and 43 run a loop one pass past the end of an array. The extra pass
only writes an element that does not exist, and ``formal:rtl_equiv`` proves
both modules equal to the product.

Rows 59 and 61 count down instead of up while a side sees the match before
it runs, so that side waits eight cycles instead of two. The wrappers bench
passes on them, and ``formal:cdc_restart`` kills them, because the longest
restart then passes the bound of 32 cycles. Rows 62 and 63 break the tag
cycle, and the check of the tag cycle at time zero at the end of
``ngp_cdc_fifo`` kills them in every bench. cdc6 gives the write side's view
of the read pointer two stages, as many as the stop flag's, so after a read
reset whose flag is taken a cycle late the write side can see the pointer's
jump while it still runs. The assertion ``a_wr_rd_gray_forward``, which
requires the read pointer seen by a running write side to move only forward,
kills it.

The two waived rows change only what the specification leaves open. cdc3
lowers the read side's stop flag when it asks for its tag rather than when
the tag is echoed. Between the clock ratios 1:2 and 2:1 the write side still
takes the shorter flag, and the hold until the echo is a margin for ratios
beyond them, which no bench or proof reaches. cdc4 zeroes the write pointer a
write cycle after the stop flag rises. The read side takes the flag through
fewer stages and so stops before any part of the late jump arrives, and the
ports stay those of the product. The miter ``formal:cdc_miter`` proved cdc4
equal on the one-bit handshake, but on the handshake of tags PDR did not
finish it (frame 12 after 17 minutes), nor the product against an unchanged
copy (frame 14 after five minutes), so cdc4 is back on the wrappers bench
with a waiver. Each waiver in the table lists the proofs that pass on its
copy.

Murphi models
=============

``make model`` compiles each model of ``dv/murphi`` with Rumur and explores
it exhaustively, with a limit of 300 s each. It is not part of ``make ci``.
``aligner_messages`` covers the frame messages from the link receiver to the
upstream buffer across the clock crossing, ``aligner_readout`` the upstream
buffer, its matching and the readout, and ``link_rx_search`` the receiver's
lane alignment search, one link cycle per step. The models run at small
sizes, set by the constants at the head of each file, and the unit benches
replay the cases they produced at full size. The state counts and times are
in the measured results of the README.

Gate-level runs
===============

``make pnr`` runs each routed unit's netlist in the unit's own bench, in the
simulator. ``test_reset_from_x`` (``dv/gate``) starts the netlist from X and
requires every output but the data buses to be known after reset, and one
bit-exact test of the bench, named per unit in the Makefile, then runs with
the netlist started from random values. The phasor's test takes the side
channel's width from the port, and the beam lane's bench holds lane 0 alone
when ``NGP_GATE_FIRST_LANE`` is defined. The model engine's gate test is
``test_context0_table``, which writes the context-0 pairs and the gains only,
because writing a whole table took minutes on the netlist. The SK unit's
gate test is ``test_bound_edges``, whose blocks sit exactly on and next to
each bound and the floor.
``make pnr-gate-synth`` makes the same runs on the synthesized netlist,
without a layout. A bench whose checks look inside the design leaves them
out when ``NGP_GATE_UNIT`` names its unit, and keeps every check at the
ports. The aligner's bench drops its record of readout starts in this way,
and ``test_match`` still compares every emitted frame with the model.

``make pnr-gate-top`` runs the chip in the top-level bench, synthesized with
the beam lane as a black box, so that the 64 lane pairs run at RTL and every
other unit at gate level. ``test_full_rate_bitexact`` runs on Verilator,
with each cell written as its Liberty function and every flop started from a
random value, and ``test_reset_from_x`` then runs in the simulator, from X,
each within a time limit. Before the build, each kind of cell used is proved
equal to Yosys's model of the same Liberty cell. The bench logs its cycle
count so that a run stopped by the limit shows how far it got. The results
are in the layout section of the README and in the known issues.
