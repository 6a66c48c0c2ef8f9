Known issues
############

This list holds every missed or unmeasured target, every failing test and
every check that is not done, a line and a reason each. Tests listed here are
also named in ``dv/known_failures.txt`` and coverage misses in
``dv/coverage/known_misses.txt``, so they run in CI and are reported without
failing it. Every feature of the first release is built, and no known fault
corrupts data or hangs the chip.

Targets
=======

* ``make pnr`` does not pass, because the aligner misses hold at WC by 10 ps
  after two attempts this release (see Layout below). The other ten units
  route with no violation, meet setup and hold at WC and BC, are proved equal
  to their RTL and pass gate level. These layouts were made on the RTL before
  the 4-bit input (see below), and the branch filter was not laid out again
  after the RAM wrappers came to hold their enables in reset, which changed
  none of its sources.
* The chip's netlist must pass one top-level test. ``make pnr-gate-top``, with
  the beam lanes at RTL, leaves reset from X with every control output known,
  but its bit-exact test does not finish: the netlist simulates 30 to 60 core
  cycles a minute, so ``test_full_rate_bitexact`` would take about 12 hours,
  and the run is stopped by its time limit (see Layout below).
* ``make ci`` has not yet been shown to meet its target of 60 minutes on two
  cores. The last run of ``.ci/run``, held to six cores, took 2,874 s and
  11,281 s of user CPU, of which the chain's Verilator runs took 6,182 s. The
  4-bit input had made the chain bench about three times as slow, because the
  chain's models made the nets of the chip's units visible to VPI, and
  Verilator then evaluated the filters and lanes once more at every clock
  edge (see the test plan, Build and run times). With the toplevel's signals
  alone visible and the model faster, the chain's 26 CI tests on
  Verilator take 1,513 s of CPU, and the top-level tests 489 s where they
  took 661 s. With every Verilator model's per-cycle code at -O1, the figures
  of ``make test``, lint, elaboration, coverage and ``make mutants-ci`` in the
  test plan add up to 5,268 s, and with the last run's proofs (697 s) to
  about 5,970 s, or 50 minutes on two cores if both stay busy. A run of
  ``.ci/run`` on two cores is still due.
* The proof of the link transmitter (``link_tx``, PDR) took from 20 s to
  more than 330 s on the same model from run to run, because the PDR engine
  does not take the same path every time. Three PDR runs now race on it and
  the first answer counts, and each proof's time limit is 20 minutes.
* The flop count is 661,968, about twice the plan's figure for the whole
  design, because of pipeline registers in the filters and lanes.

Tests and checks
================

* The 4-bit input mode is built into every unit and passes its unit tests in
  both simulators and its top-level and chain tests on Verilator. Still to
  be done for release 1.1:

  * Layout of the units it changed. The branch filter and the beam lane were
    laid out with it and pass every step, but the ingest (whose macros
    doubled), the model engine, the tail, the control unit, the aligner and
    the link units were not.
  * The chain runs with 4-bit input only in modes 0 and 3 and with a head of
    the other width (``dv/chain/test_width4.py``). The chain's accuracy and
    robustness tests (a CRC error, a lane losing alignment) and a chain
    whose middle chip has the other width have no 4-bit twins yet.
  * The 4-bit top-level and chain tests run in CI on Verilator only, like the
    other top-level and chain tests, and ``make regress`` has not been run.
  * ``o_bf_sat`` of the beamformer has no unit bench, because the
    beamformer has none. Its assertions and the top-level tests
    ``test_width4_filter_saturation`` and the full-rate runs check it.
  * The beam lane's 4-bit unit tests write the half select and the expansion
    of the specification on their own, but take Horner and the weights from
    the model's functions.

* The specification gives no cycle at which a stop ends the counting of
  ``CNT_BF_SAT``. The model stops it with the coarse delay reads, and no test
  reads it across a stop.

* From a start until the run's first row reaches the aligner, about 30
  cycles after the timebase passes ``T_START``, the upstream buffer still
  compares its head with the schedule's frame, because the aligner takes
  ``T_START`` from that row. A frame of the run can arrive that early only
  from a source whose timebase runs ahead of the chip's, so no chain sees it,
  and no test covers it.
* In CI the top-level and chain benches run on Verilator, with one short
  test each in the simulator, and the chain's full-rate runs in modes 1 and 2
  are left out, because the simulator takes about ten times as long over
  these benches and CI must fit in an hour on two cores. The test plan gives
  the lists. ``make regress`` runs every test in both simulators, and it has
  not been run in this release.
* The chain's Verilator model is built without line and branch coverage. It
  is built as one hierarchical block for its three chips, and such a model
  crashed (signal 11) while writing its coverage data at the end of a run in
  which every test had passed. The top-level bench, built flat, gives the
  chip's coverage, so ``make coverage`` reads every bench but the chain.
* Verilator 5.052 never counts an arm that ends in a ``return`` inside a
  function, although it runs. Such arms of the phasor, the beam lane and the
  reset Farrow coefficients are excluded, each with the test that reaches it.
* ``rtl/ngp_ram_1r1w.sv`` has no coverage point, because it now holds only its
  instance of the two-clock wrapper. It is a listed coverage miss.
* The specification gives no cycle for the start of a readout in the aligner
  or for the commit deadline of an upstream frame relative to ``f + H``. The
  chain's ``test_skew_window_edge`` therefore finds the edge of the skew
  window by stepping the link delay, and checks that no later frame is added
  while an earlier one was refused, to within one core cycle for the phase of
  the crossing into the core and one link cycle for the receiver's own clock
  (1.92 ticks). Once the lane gained its cycle and the transmit valid was
  registered, the closest pair straddled the edge by 1.79 ticks, more than
  the one core cycle that the test allowed before.
* ``test_wrong_position`` compares ``CNT_RX_CRC`` with the lane-level
  receiver model's count of a frame period before the read, because the
  design's verdict crosses into the core after the model has seen the
  trailer.
* ``CNT_TX_DROP`` around a transmit reset depends on the length of the
  crossing FIFO's restart handshake, which the specification does not give as
  a number. ``test_link_tx_reset`` checks it between bounds.
* The specification gives no cycle at which the engine starts on a block.
  ``test_stop_with_switch_pending`` therefore compares ``SWITCH_PENDING`` and
  ``ACTIVE_BANK`` with the model only outside a window from the arm deadline
  of the switch block ``B`` (``B - 64*N' - 64``) to ``B``. STATUS reads
  showed the switch landed from 139 ticks before ``B`` (mode 1), where the
  model ends it at 128.
* The specification gives no cycle for the tail scaling stage, so
  ``test_stop_with_epoch_pending`` accepts the end of an epoch from the cycle
  in which the row tagged ``E`` reaches the aligner to a frame after the
  model's end. The design ended it about 45 cycles after the timebase passed
  ``E`` (mode 1 to 2, stopped), and the model about 109.
* The model counts the clamped offsets of a stopped datapath up to the ticks
  whose rows reach the aligner, while the design counts them up to the ticks
  whose offsets reach the lanes, about 12 ticks later. No test reads
  ``CNT_CLAMP`` across a stop. ``test_delay_probe`` checks it while running,
  between the model's counts of the ticks that rows can have reached.
* The model does not carry the upstream buffer across a start. The chain's
  ``test_head_then_middle_stop_and_start`` therefore stops the middle before
  the tail at its end, checks the middle's upstream counters only 60 cycles
  after its own stop, and lets the first two frames after the middle's start
  go out without the head's part. The discards while stopped are checked at
  the top level by ``test_link_upstream_discards_while_stopped``, which does
  not start the chip again.
* The model keeps the end of an epoch that is pending at a timebase load at
  the tick the old timebase gives it, and continues the coarse delay buffer
  index across a timebase load. The specification gives no rule for either,
  and no test covers them.
* The functional cover point of the skew window is sampled only in
  ``test_skew_window_edge``, and the inactive-bank table write only from 512
  ticks after an accepted switch.
* The twins ``a_write_whole`` and ``a_idle_in_reset`` of the control unit's
  AXI4-Lite slave cannot fail in the control bench, because its master
  presents the address and data together and no response is pending at a
  reset. The proof ``ctrl_axil`` covers them.
* ``o_in_tready`` is the core reset input itself, and the AXI4-Lite slave's
  readies pass the reset through logic to the port. The output valids of the
  tail and the link now come from registers.
* Of the ten mutant rows drawn on the lines of the 4-bit input mode, two are
  equivalent and waived, which uses both waivers of the mutant table. A
  structural equivalence check of the two faulted modules against the product
  was stopped unfinished, so the waivers rest on the rule that a write to an
  index out of range has no effect. The beamformer and the top level have no
  unit in the mutant draw.
* The proof ``packet_fifo_four_slots`` covers packets of one length. With
  packets of both widths mixed, PDR did not finish the four-slot FIFO in
  1,200 s twice, so the mix is proved unbounded with two slots
  (``packet_fifo``) and bounded at 12 steps with four
  (``packet_fifo_four_slots_short``).
* The aligner bench's random run (``test_random_outcomes``) takes an
  upstream frame's buffer slot at its verdict and leaves out frames that
  never commit, where the design takes the slot at the header. The random
  sequence of the first release passes, but one more random draw made the
  design drop a frame on a full buffer that the bench expected to match.
  That is a limit of the bench's reference, which the 4-bit random run
  (``test_random_outcomes_4bit``) shares.
* Of the seven deliberate faults in the reset handshake of the crossing FIFO
  (``dv/mutants/cdc_reset.csv``, run by hand), the wrappers bench kills four
  and neither proof catches any. A miter proves the late zeroing of the write
  pointer equal to the product at every port, and that proof is its waiver.
  The write side's two-stage view of the read pointer lets ``o_wr_ready``
  rise a write cycle earlier. It is waived on an argument, because the
  specification gives no cycle for it and the shorter synchronizer is a
  matter of metastability, which no RTL simulation or proof sees.
* One fault of that table survives with no test and no waiver, so the table
  run fails. It lowers the read side's stop flag when the read side enters
  its release rather than when it runs, so after a read reset the write side
  can take words a few cycles sooner. The words, their order and the flushes
  stay those of the product, and both sides still restart within the bound.
  The specification gives no earliest restart, so no test can tell the two
  apart, both waivers of the table are used, and a proof on the faulted copy
  did not finish in 14 minutes of CPU.
* The fault that lets the read side leave its release on a high acknowledge
  stops both sides for good when a write reset cuts an acknowledge short.
  Only ``test_cdc_write_reset_in_read_release`` catches it, by replaying the
  miter's trace. The random reset tests never reached that case, and the
  restart proof's 72 steps are too few for it. The same trace shows that the
  product takes an acknowledge still crossing from before a read reset as the
  answer to its new request. It is harmless there, because the write side has
  stopped and zeroed its pointer, and it is not shown to be harmful anywhere.
* A forged ALIGN word, in which both the sequence number and its inverted copy
  are wrong in a consistent way, costs the receiver two or three frames. The
  search model does not cover it.
* The relock bound of 400 link cycles is checked in the receiver's bench. The
  RTL assertion bounds only a run of search cycles on ALIGN heads.

Proofs
======

* The aligner's frame proof (``aligner_frames``) takes the rows out of the
  skew buffer's RAM as free, so it does not cover the delay line itself, that
  a row comes out with the flags it went in with the hold plus five cycles
  later. The skew buffer's assertions and the benches check that part.
* Yices returned a false trace for ``aligner_frames``, in which a register
  differs from the value it took in the cycle before, so that proof runs on
  bitwuzla, where it passes, as it does on boolector. The other proofs that
  run on yices have not all been checked on a second solver.
* The aligner's stamp proof stops at the match decision in the upstream
  buffer. That each added row carries its frame's tick at the adder, two
  cycles later in ``ngp_aligner``, is checked by its twins in simulation only.
* The receiver's relock bound is proved at small sizes only for a link that
  is clean from the first cycle after a receive reset (``link_rx_relock``,
  25 steps). Runs with faulty words first did not finish in five minutes, so
  the bound after a fault is checked by the receiver's bench alone. The CRC
  unit's short column, which only the transmitter uses, is checked by its
  twin only.
* The RAM form of ``ngp_fifo`` is not proved, because its threshold of 4,096
  bits is fixed in the module. The AXI4 table slave is proved to a depth of
  14 cycles only, because PDR did not finish on it in five minutes, nor in
  eight at a data width of four bits in a second attempt. That
  proof does not show that every request is answered in the end, only that
  none is answered twice, out of turn or without a request.
* The crossing FIFO's proofs are bounded. ``cdc_fifo`` checks order, loss,
  duplicates and flushes to 40 steps, and ``cdc_restart`` checks the restart
  bound of 32 cycles of each clock to 72 steps, which reaches that bound only
  at clock ratios near 1:1. PDR with five counter encodings, interpolation
  and BDD reachability did not finish the restart bound unbounded, and plain
  induction fails on unreachable start states. Both proofs take every
  synchronizer as exact, while simulation also lets the first stage take its
  input a cycle late.
* The proof of the AXI4-Lite slave asks for a response in the cycle after
  each handshake, which is stricter than AXI requires and ties it to the
  present RTL.

Layout
======

* The whole chip is laid out unit by unit, never whole, because at 3.27M
  cells it is far past what the stock flow takes in a working session. The
  units are laid out apart, so the wires between them and the top-level
  clock tree are not timed.
* The beam lane is laid out as lane 0 only, and the phasor with its default
  side channel of one bit, where the chip's engine gives it a wider one. The
  other lane variants differ in their constant antenna and slot only.
* The bit-exact test of each gate-level run starts the netlist from random
  values, as the RTL benches do. From X, the branch filter's
  ``test_reset_coefficients`` failed with an unknown window, because four
  states make the product of an unknown history sample and a zero
  coefficient unknown. The from-X reset check runs apart, in four states.
* The reset check takes every output of the unit but its data buses as a
  control output and checks it over 8 cycles after 20 cycles of reset with
  every input at 0. A pipeline such as the adder tree flushes its unknown
  values within the reset cycles, so it passes even with its reset cut. The
  control unit with its reset input cut failed the check on 27 of its 30
  control outputs, as it should.
* The timer warns that the fast-corner libraries of the platform have no
  timing group for the A-to-Y arcs of the XOR2 and XNOR2 cells, and skips
  those arcs at BC. Hold at BC on paths through them is not fully timed.
* The reference of the control unit holds two unknown values, one from an
  array index that can pass the end of its array and one constant, so its
  proof lets both take any value (``golden_x: dont_care``). The other proved
  units have none.
* The link units are checked for equivalence with the guard against pulses
  off, as the checker requires with several clocks, so glitches and clock
  crossings are not part of their proof.
* The whole synthesized chip (3.34M cells) reached 12.8 GB in the simulator
  before its first test began, so ``make pnr-gate-top`` synthesizes the top
  with the beam lane as a black box and runs the 64 lane pairs at RTL. The
  lanes make 1.88M of the chip's cells, and the netlist without them has
  1,461,015. The lanes are at gate level only in their own bench, as lane 0.
* In that run the reset check from X (``test_reset_from_x``) fails. Every one
  of the chip's 23 control outputs is known after reset, but the assertions
  of the register-file model in the aligner's skew buffer (``u_frames``)
  found its write and read enables unknown at the first core edge that
  samples the reset. Both enables come from the beamformer's row tag, the
  read enable also from the skew buffer's run registers, and the skew buffer
  ties both reset inputs of that RAM wrapper high, so neither enable is held
  low in reset. The aligner's own bench drives the row tag at 0, so it did
  not show this. The run took 207 s at a peak of 11.2 GB.
* The bit-exact test does not finish at gate level. The netlist runs at 50
  to 60 core cycles a minute on one core before the input starts and about
  30 with it, and ``test_full_rate_bitexact`` needs about 24,000
  cycles, so about twelve hours. Its run was stopped by the time limit of
  3,000 s at cycle 2,100, about 300 ticks after the start of the run, when
  the first frames were leaving. The test compares the frames with the model
  at its end, so none was compared, and no assertion failed up to there. The
  run peaked at 13.1 GB in its first minutes and then held about 9.2 GB. A
  shorter bit-exact test of the top bench would not finish within the limit
  either, because every run begins at least 1,024 cycles after the timebase
  load. The two-state start of the netlist, which the unit runs use, had not
  begun to simulate after ten minutes at 4.5 GB, so this run starts the
  cells' flops from random values in four states, and the lanes, macros and
  bench from X.

* The macros are placed by ``syn/macro_place.tcl`` in columns, each pin edge
  facing a channel, and the router keeps its vias inside their M4 pins. The
  power pins of ``fakeregfile_128x64`` end 0.048 um inside its pin edge and
  count as wide metal. Where an M5 track lay at the pin's inner end, the via
  and its minimum-area patch reached them, and a whole column kept about one
  M4 violation per pin. The transmitter, the model engine, the ingest and the
  aligner therefore guard their pin edges (``MACRO_PIN_GUARD``): right-facing
  columns take the phase to the M5 tracks of left-facing ones, and M5 is
  blocked from 0.036 um outside each pin edge to the macro's M4 obstruction.
  The other units with macros (the tail and the receiver) route clean without
  the guard and were not laid out with it.
* Columns placed back to back need a gap, because the RAMs' M4 obstruction
  reaches their edges and counts as wide metal. Two RAMs 0.044 um apart broke
  the 0.072 um spacing. The model engine's and the aligner's pairs are
  0.1 um apart (``MACRO_BACK_GAP``).
* A second placement rule was tried on the transmitter, the model engine,
  the tail and the receiver, with each pin centre on an M4 track and midway
  between two M5 tracks and 2 um between back-to-back columns. It routed the
  transmitter and the model engine clean, but left 6 to 30 violations on the
  tail's register-file columns, so it was not kept.
* The hold repair of the ingest, the model engine and the aligner ends within
  a few picoseconds of zero, so these units keep a hold margin of 10 ps
  (``HOLD_SLACK_MARGIN``). Input ports have 5 % of the period (139 ps) for
  hold against clock latencies of 300 to 740 ps, so hold repair adds about
  8,000 buffers to the ingest and about 35,000 to the aligner. In the chip
  these ports are driven by registers of other units on the same clock, but
  a unit laid out alone is checked as if the driving register had no clock
  latency at all.
* The aligner (``make pnr UNIT=ngp_aligner``) misses hold at WC by 10 ps. It
  routes with no violation, is proved equal to its RTL and passes gate
  level, with 97,167 cells, 84,836 um2 and 0.32 utilization. Setup is
  +150 ps at WC and +1,096 ps at BC, and hold at BC is +4 ps.

  Its clock tree is built with skew on purpose. At WC the clock pins of the
  macros see 270 to 630 ps of latency and the registers 570 to 740 ps,
  because the tree brings the clock early to the macros that input ports
  write directly. With the flow's limit of 20 % of the cells in hold
  buffers, the repair after the clock tree stopped at 12,385 buffers with
  the skew buffer's input registers still 535 ps short, and the repair after
  global routing stopped at 14,955, which left -50 ps at WC and -24 ps at
  BC. The aligner therefore skips the flow's repair after the clock tree and
  makes the same repair with a limit of 60 % in ``syn/cts_repair.tcl``. It
  then completes at both steps, with 26,170 and 8,665 buffers.

  The two paths that still miss run from the read data of the skew buffer's
  frame-field register file (``fakeregfile_64x64``) to the read register of
  its RAM wrapper. The macro's clock pin gets the clock about 320 ps before
  that register, so the 218 ps from clock to read data and the mux in front
  of the register have to cover the rest. After detailed routing these paths
  came out 20 ps faster than the global-route estimate that the repair used.

  These runs were made on the RTL before the RAM wrappers held their
  enables in reset, and the last one gave the same figures on the new RTL.
  Every run routed with no violation, was proved equal and passed gate
  level. A run with a limit of 40 % stopped after the clock tree, where the
  repair reached that limit at 24,776 buffers with 48 ps still missing.

  ======================  ===========  =======  ========  =======  ========  =======
  Hold repair after tree  Hold margin  Cells    Setup WC  Hold WC  Setup BC  Hold BC
  ======================  ===========  =======  ========  =======  ========  =======
  flow's, 20 %            10 ps        89,691   +142      -50      +1,095    -24
  own, 60 %               10 ps        97,167   +150      -10      +1,096    +4
  own, 60 %               30 ps        100,711  +16       -18      +967      +17
  ======================  ===========  =======  ========  =======  ========  =======

  A margin of 30 ps therefore made the miss larger and took most of the
  setup slack at WC, so the margin stays at 10 ps. The clock tree step was
  also run alone on the placed aligner with sink clusters of 20 sinks and
  50 um, of 64 sinks and 150 um, with 100 um between buffers, and with large
  buffers alone and non-default rules on every level. Each left the macros'
  clock pins 200 to 400 ps ahead of the registers and made the latest
  latency 17 to 60 ps longer, so none of them was laid out. Closing hold
  needs a shorter tree than these settings give, or a port budget for hold
  that counts the latency of the driving register in the chip, which is a
  change of the constraints of every unit.
* The router warns on the receiver that a clock wire on M7 lies near the
  die's edge, which counts only if another block abuts there.

Design limits
=============

* The model-table slave serves one burst at a time, alternating reads and
  writes. A master that stalls its write data or holds off read data blocks
  the other channel until it resumes.
* A core reset returns ``CTRL`` to the single role, so the receiver ignores
  its lanes until software sets the role again.
