Known issues
############

This list holds every missed or unmeasured target, every failing test and
every check that is not done, a line and a reason each. Tests listed here are
also named in ``dv/known_failures.txt`` and coverage misses in
``dv/coverage/known_misses.txt``, so they run in CI and are reported without
failing it. Every feature of release 1.2 is built, the 4-bit input mode and
spectral-kurtosis flagging included. No known fault corrupts data or hangs
the chip, but an epoch arm in the cycle after a timebase load can leave an
epoch pending until the next load (see Tests and checks).

Targets
=======

* The chip's netlist must pass one top-level test. ``make pnr-gate-top`` runs
  ``test_full_rate_bitexact`` on the synthesized netlist of the chip, with the
  beam lanes at RTL, on Verilator, where it passed on an earlier RTL (see
  Layout below). Neither it nor the reset check from X of the same target,
  which peaks at 12.8 GB in the simulator, was run on this release's RTL.
* The proof of the link transmitter (``link_tx``, PDR) took from 20 s to
  more than 330 s on the same model from run to run, because the PDR engine
  does not take the same path every time. Three PDR runs now race on it and
  the first answer counts, and each proof's time limit is 20 minutes.
* The flop count is 695,171 (``make synth``), about twice the plan's figure
  for the whole design, because of pipeline registers in the filters and
  lanes.

Tests and checks
================

* Of the link faults only a CRC error and a lane losing alignment mid-frame
  have 4-bit runs in the chain, in one test (``test_width4_link_faults``).
  Slipped and inserted words run with 8-bit input only.
* ``o_bf_sat`` of the beamformer has no unit bench, because the beamformer
  has none. Its assertions check it, and the top-level tests compare
  ``CNT_BF_SAT`` with the model. ``test_width4_filter_saturation`` reads it
  while running, and ``test_width4_filter_saturation_stop`` at the stop cycle
  and again while stopped. The four 4-bit full-rate runs read it at their
  last frame and after their stop, but their coefficient sets cannot
  saturate, so they show only that nothing is counted wrongly.
* The beam lane's 4-bit unit tests write the half select and the expansion
  of the specification on their own, but take Horner and the weights from
  the model's functions.
* The chain's 4-bit beam SNR test runs its tail at a gain that puts the
  output peaks near 110 of 127, as the 8-bit chain test does. At a quarter of
  the single chip's 4-bit gain the peaks sat near 62, and the rounding to 8
  bits alone took 0.14 dB off the beam SNR in the model, which would miss the
  target with a correct design. The gain was chosen after that figure was
  seen.
* A timebase load ends a pending epoch, so the staged-tick guard of the
  coarse delay, the branch filters and the tail (``ngp_staged_in_force``) can
  clear its mark at the idle tag of the load. Tags of the old timebase that
  were issued before the end and reach a stage after the load can take the
  shadow values of an epoch armed after it, but they are not handled.
  ``test_timebase_load_with_staged_ticks_in_flight`` loads the timebase while
  an epoch is pending.
* A new run counts underruns, clamps and branch saturations only from
  ``INGEST_TAG_DELAY + INGEST_LAT + BF_LAT`` cycles (79) after its start, so
  that tags of the run before a stop or a timebase load are not counted in
  the new one. This rests on the first tag of a run coming about 1,000
  cycles after its start (``T_START``), which the specification's start rule
  gives, and no test starts a run closer to a stop.
* Four assertions at the end of ``ngp_top`` check that every frame the
  aligner counts out reaches the tail's packet writer or the transmitter.
  They read signals inside the tail and the transmitter by hierarchical
  reference and take the tail's four stages before its packet writer as a
  number of their own.
* The gate-level tests of the control unit, the branch filter and the tail
  do not reach the stop at a timebase load or the staged-tick guard, which
  the fixes of this release added. On the routed netlists those are covered
  by the equivalence proofs only.
* The SK tests check each edge of a report on a different decision: a read
  one cycle before the report of one block and a read in the report cycle of
  another. The register slave cannot take a read in the cycle after the
  one before, so the two edges of one decision are never read together.
* The SK unit bench's ``test_capture_timing`` fails in both simulators on
  one capture. The bench drives a capture arm in the cycle it takes for the
  done strobe of the block ending at ``B``, and the unit completes that
  capture, while the model drops it. The model follows the specification's
  rule at the chip's registers, that an ``SK_CAP_ARM`` whose handshake comes
  after ``TB = B + SK_COPY_LAG - 1`` and before the report cycle leaves the
  block out, and the chip does the same in the top-level
  ``test_sk_capture_arm_at_report``. Whether the bench's arm reaches the unit
  a cycle later than the control unit's arm would has not been traced.
* The control unit bench's ``test_epoch_arm_after_load`` fails in both
  simulators. An ``EPOCH_ARM`` whose handshake comes in the first cycle after
  a timebase load is judged against the timebase from before the load, while
  the specification's rule takes the loaded one. After a forward load the
  unit accepts an epoch tick far below the new ``TB`` and the epoch goes
  pending, and after a backward load it refuses one that the rule accepts.
  The cause is the arm check's limit, registered from the timebase of the
  cycle before. By the specification's rules an epoch accepted below the new
  ``TB`` is never reached, so it stays pending and shadow writes are refused
  until the next timebase load ends it. That outcome was not run.
* The false-flag rate is measured at ``m = 8`` in mode 0 only. Larger ``m``
  run only in the full-scale tests (``m = 16``) and the epoch tests
  (``m = 9``).
* An SK decision lands on a tick ``128`` after a block end, and block ends
  are multiples of 256, so no decision can land on an epoch tick. The
  specification's outcome for an SK decision and a clearing epoch on the same
  read tick is therefore never reached, and no test covers it.
* The cover point ``ngp.sk`` is taken from the model's decisions of a run
  whose packets and SK reads all matched the model, not from signals of the
  design, because a cut block leaves nothing at the ports to sample.
* The chain's SK tests arm no delay probe, because their reads aimed at one
  cycle need an idle register bus.

* Until a run's first readout the aligner's window starts at ``T_START``,
  except in a cycle in which a row with run leaves the skew buffer, where it
  takes that row's tick. After a quick restart rows of the old run do that for
  about 80 cycles plus the hold, which is about 1,000 cycles before the new
  run's first frames can commit, so no test shows a frame lost by it. Whether
  such a row also starts a readout in the new run was not traced.
* The twin of ``a_frame_in_order`` in the aligner's bound checker compares the
  frames out within a run only, because a timebase load can move the ticks
  back. A backward load fired it before.
* The aligner bench's ``test_role_change_after_stop_in_add`` fails in both
  simulators on ``a_no_add_outside_up_role``. The datapath is stopped while a
  matched frame is being added, the local rows then come invalid with their
  tick at 0, and the role is changed to single while stopped, with no core
  reset. The add stage still holds the match of the cut frame, and it keeps it
  while the tick stays at 0. Every frame out and every row with run agree with
  the model, because the next run passes a frame boundary before its first row
  with run. Whether the beamformer ever holds its tick at 0 after a stop has
  not been traced. The specification has the schedule's tags run on while the
  datapath is stopped (Starting and stopping), and with the tick at 0 the
  upstream buffer discards nothing while stopped, which the top-level
  ``test_link_upstream_discards_while_stopped`` checks at the ports. No top-level
  or chain test changes the role after a run without a core reset. With the
  tick running on, the match is held only for the rest of the cut frame (33
  cycles in the bench), and no test changes the role that soon after a stop.
* ``RX_FAULT_LAG`` (12 link cycles) is derived from the search model's bound
  of two cycles, the two link cycles of refill after a skip and the crossing
  into the core, and is not model-checked at the receiver's sizes. The
  receiver bench measured at most 0.9 link cycles. No test at the ports
  checks the refill on its own. The lane-level model in ``dv/lib/ngp_lanes.py``
  blanks a lane's head for the same two cycles after a skip, but shows a word
  at the head in the link cycle after it arrives, which the receiver does
  later.
* With skipping lanes the search model no longer finds the stale-ALIGN case
  that the dark-lane flush prevents, at its sizes. The flush is kept, and the
  case was not run again at full size.
* The specification gives ``READOUT_LAG`` (35) and ``PKT_FIT_LAG`` (42), read
  from the RTL. The model does not use them: its output FIFO decides at the
  aligner lag (37) unless a test sets its own lag, and no test places a MAC
  stall so that a packet's fate turns on the cycles between the two, or a
  commit in the first cycle of a readout. The readout lag that the model and
  the link tests take from the design's package is 27, so the model cannot
  decide a stop or a commit that falls between 27 and 35 cycles after a
  frame's hold. The stop tests at a readout start
  (``test_stop_boundaries.py``, chain ``test_stop_at_readout_start``) set the
  specification's 35 themselves.
* The statements of the specification on a load while a table switch is
  pending, a load that ends a pending epoch which changes the mode, and a
  link clock below its rated range have no test.
* In CI the top-level and chain benches run on Verilator, with one short
  test each in the simulator, and the chain's full-rate runs in modes 1 and 2
  of either input width are left out, because the simulator takes about ten
  times as long over these benches and CI must fit in an hour on two cores.
  The test plan gives the lists. ``make regress`` runs every test in both
  simulators, but it was not run to its end on this release. Its parts are
  in the README's Regression section. The chain bench in the simulator was
  not run on this RTL. On the RTL before this release's last mends it passed
  16 of its 36 tests, with none failed, before each of its three parts
  reached the limit of 3,600 s that a run of a bench has, so ``make
  regress`` as it stands cannot finish that bench. Its full-rate runs, its
  4-bit tests and its other tests have not been seen to pass in the
  simulator on this RTL. In the simulator the fourth part of the top-level
  bench, which holds ``test_sk_largest_m_mode3``, now runs past the limit of
  3,600 s with this round's tests (3,609 s of CPU on an idle machine, 28 of
  its 30 tests passed), so ``make regress`` cannot finish it either. Its last
  two tests were run apart, and the other parts passed all their tests.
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
* The chain's ``test_skew_window_edge`` does not check the commit deadline
  of an upstream frame against ``READOUT_LAG``. It finds the edge of the skew
  window by stepping the link delay, and checks that no later frame is added
  while an earlier one was refused, to within one core cycle for the phase of
  the crossing into the core and one link cycle for the receiver's own clock
  (1.92 ticks). Once the lane gained its cycle and the transmit valid was
  registered, the closest pair straddled the edge by 1.79 ticks, more than
  the one core cycle that the test allowed before.
* The specification fixes ``CNT_TX_DROP`` around a transmit reset only when
  no frame starts or ends leaving the aligner near a reset edge.
  ``test_link_tx_reset`` and the chain's ``test_middle_tx_reset`` each check
  the exact count of one such placement, drawn from their fixed seeds.
* ``test_wrong_position`` compares ``CNT_RX_CRC`` with the lane-level
  receiver model's count of a frame period before the read, because the
  design's verdict crosses into the core after the model has seen the
  trailer.
* The specification gives no cycle at which the engine starts on a block.
  ``test_stop_with_switch_pending`` therefore compares ``SWITCH_PENDING`` and
  ``ACTIVE_BANK`` with the model only outside a window from the arm deadline
  of the switch block ``B`` (``B - 64*N' - 64``) to ``B``. STATUS reads
  showed the switch landed from 139 ticks before ``B`` (mode 1), where the
  model ends it at 128.
* ``test_stop_with_epoch_pending`` still accepts the end of an epoch from the
  cycle in which the row tagged ``E`` reaches the aligner to a frame after the
  model's end. The model now ends an epoch in the cycle after that row leaves
  the aligner, which the specification (Tail output) places at the tail
  scaling stage, and ``test_epoch_end_status`` compares the end with the model
  while running.
* No test changes the chain position while an epoch is pending, so the end
  of an epoch whose rows fall in the skew buffer's gap after the change is not
  checked.
* The tail takes no row as past an epoch tick within 128 cycles of the arm,
  because rows of the old timebase reach it for about 100 cycles after a
  timebase load and can carry a tick past an epoch armed after a backward
  load. A genuine end comes at least 2048 cycles after the arm. No test arms
  an epoch right after a load.
* The chain's ``test_head_then_middle_stop_and_start`` gives the middle's model
  each committed upstream frame in the cycle before its readout, not at its
  arrival from the link. The model would therefore miss a full buffer that the
  earlier arrivals could cause. In the test's run on Verilator the middle's
  ``CNT_UP_FULL`` read 0.
* No test covers a beat written before a timebase load and read at its tick
  after it.
* ``a_desc_room_at_decision`` of the link transmitter assumes a transmit
  clock in its rated range. A head whose ``i_tx_clk`` stopped while it ran
  fired it while frames were dropped, which the specification allows below
  that range. The idle-clock tests therefore reset the core before the next
  frame leaves the aligner, and no test runs the transmitter below its range.
* The Murphi model of the aligner readout has no stop, because its time moves
  only at a readout start. The stop at a readout start is tested in the
  benches and by the proof ``aligner_frames`` only.
* The SK unit completes a block only if the read at its end tick is made
  while running, so a block whose last read comes in the cycle before the
  stop cycle does not complete, where the specification completes it. From
  the RTL its decision would land after the stop and be dropped, so no
  output should show the difference. This was found by reading, and no test
  places a stop there.
* With a seed other than CI's, some unit benches fail on Verilator from an
  assertion that fires at time 0 or at the first clock edge, before the unit
  has seen a reset: ``a_idle_after_reset`` of ``ngp_fifo_sva`` in the
  wrappers and receiver benches, and assertions of the aligner, the beam lane
  and the SK unit at some seeds. Their hold-off flags read as set at time 0
  on Verilator despite their initial values, and these benches, unlike the
  top-level one, do not hold the reset from time 0. The rest of each test
  passed at every seed tried (2 to 5, and every unit test alone at 11 and
  12), and the simulator was clean, but ``make test SEED=n`` cannot be used
  to look for a seed-dependent fault in these benches until it is mended.
* The reset values of the registers, ``STATUS`` and ``o_irq`` at power-up are
  checked only by the top-level ``test_registers``, which never runs first in
  its part of ``make test`` and so never sees the power-up state. The lanes
  after the power-up transmit reset, and most read-only registers after a
  core reset under traffic, have no test. Probes of all of these from 32
  random starts found them as the specification gives.
* In the simulator, a bound checker held off until its domain's first reset
  (``checks_on_r``) can fire when that domain's clock runs from a random
  start before the reset, because the simulator takes the hold-off from after
  the reset edge and the property from before it. The benches assert each
  reset before starting its clock.
* A receive reset of one edge up to about 17 link cycles after a frame's
  last column drops that frame, which then goes out local-only with the
  upstream-missing flag, while the lane-level receiver model of the
  top-level bench counts it as received. The specification drops the frame
  in progress and gives no bound on how long after its last column a frame
  is still in progress, so ``test_one_edge_rx_resets_middle`` and
  ``_tail`` place their gap reset 50 link cycles after a trailer, and no
  test holds the close case.
* ``STATUS.RX_IN_RESET`` and ``TX_IN_RESET`` read 0 in the first two cycles
  after a core reset even while a link domain is held in reset, because the
  core's synchronizer of the link resets starts from 0 (the design review,
  V19). The specification sets them while the reset is seen in the core
  domain. This was found by reading, and no test reads them then.
* The beam lane's ``a_idle_zero`` ties the outputs to the contribution bit of
  the stage before them, so ``o_contrib`` itself is tied to the outputs only
  by the adder tree's ``a_idle_zero`` and by the beam lane bench, and in the
  first cycle after a reset by the bench alone.
* The link transmitter's bench runs without the synchronizer jitter, so a
  stop flag taken a cycle late after a transmit reset is not tested there.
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
* Two rows of the mutant table survive and are waived on an argument, which
  uses both of its waivers: cdc3 and cdc4, faults of the crossing FIFO (see
  the test plan, Mutants). cdc3 shortens the read side's stop flag after a
  reset, which matters only at clock ratios beyond 1:2 and 2:1, and cdc4
  zeroes the write pointer a cycle late, which no port shows. The miter that
  proved cdc4 equal on the one-bit handshake did not finish on the handshake
  of tags. A later survivor will need a test or a proof.
* The requirements ask that a surviving mutant be proved equivalent by eqy or
  mcy. eqy was run on row 42's faulted module. With its partitions of one
  signal each (9,636 in the ingest statistics) it proved 797 in six minutes,
  about an hour for the module, and with the whole module as one partition
  its SAT induction had not finished after twelve minutes. Rows 42 and 43 are
  therefore proved with Yosys's equivalence passes on the whole module
  (``formal:rtl_equiv``). The miter in SymbiYosys (``formal:cdc_miter``)
  proved cdc4 equal on the one-bit handshake only. mcy was not tried.
* The runner finds a mutant's line by its number and checks its text alone.
  Twelve rows have text that stands on more than one line of their file, so
  after an edit a row can land on another line of the same text unnoticed, as
  rows 2, 3 and 5 once did. The beamformer and the top level have no unit in
  the mutant draw.
* The draw script (``dv/mutants/draw.py``) stops on the ids of the cdc rows,
  which are not numbers, so rows 51 to 58 were drawn on a copy of the table
  without them and appended. None of those rows fell on the SK lines of the
  coarse delay. The ingest bench ties the SK flags to zero, so it does not
  check that a set flag reaches the samples, which only the top-level SK
  tests do.
* The proof ``packet_fifo_four_slots`` covers packets of one length. With
  packets of both widths mixed, PDR did not finish the four-slot FIFO in
  1,200 s twice, so the mix is proved unbounded with two slots
  (``packet_fifo``) and bounded at 12 steps with four
  (``packet_fifo_four_slots_short``).
* The crossing FIFO's restart can take two rounds of its handshake. When one
  side is reset just before the other side ends its two cycles of settling,
  the other side starts to run before the reset's stop flag reaches it, sees
  the flag a cycle or two later, stops and asks for a new tag. A run of
  ``cdc_restart`` with its bound set to 24 cycles failed on such a trace,
  while the bound of 32 holds in every proof. The proofs are bounded (see
  Proofs).
* The crossing FIFO's random stress tests passed on the one-bit handshake with
  three seeds and never reached the late-capture case that its replay test
  found, so their passes on the handshake of tags show no such case only as
  far as random resets reach. The proofs carry that claim.
* The stress tests excuse the loss of a word written less than 32 cycles of
  the slower clock after a reset ended, because the other side may learn of a
  reset that late. A fault that lost such a word with both sides already
  running again would pass them.
* A forged ALIGN word, in which both the sequence number and its inverted copy
  are wrong in a consistent way, costs the receiver two or three frames. The
  search model does not cover it, and the case was not run again with
  skipping lanes.
* The relock bound of 400 link cycles is checked in the receiver's bench. The
  RTL assertion bounds only a run of search cycles on ALIGN heads.

Proofs
======

* The receiver's frame proof (``link_rx_frame``) derives the header and
  trailer marks from its own column count, so it never shows the marks that
  the search's registers without reset give without a valid column after a
  reset edge or when the enable falls. By reading the frame unit ignores
  them then.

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
  duplicates, flushes and that a side takes no word in its reset to 40 steps
  with exact synchronizers. ``cdc_metastable`` checks the same with
  synchronizers that take a changing bit up to a cycle late, to 40 steps
  with the clock ratio free from 1:2 to 2:1, and its twins at fixed ratios
  run to 56 steps at 1:1, 64 at 1:2 and 88 at 2:1. These depths hold the
  shortest traces in which both sides restart twice after the power-up
  resets (35, 48 and 50 steps), but not two restarts that each take the
  whole bound, which would need about 134 steps at 1:2. A run of the 1:2
  proof to 96 steps had reached step 67 after five and a half minutes on a
  loaded machine, and each further step took longer.
  ``cdc_restart`` and its twins check the bound of 32 cycles of each clock
  with late captures after a last reset up to step 48 at 1:1 and 36 at 1:2
  and 2:1. With the ratio free the bound is not proved, because BMC had
  reached only step 40 of 56 after eight minutes. No
  unbounded proof was tried on the handshake of tags. PDR on the late-capture
  model of the earlier handshake reached frame 27 in ten minutes without an
  answer. Ratios beyond 1:2 and 2:1 are not proved. The late-capture model
  takes the bits of one word late only in the order in which they changed,
  which is an assumption about the synchronizer.
* The proof of the AXI4-Lite slave asks for a response in the cycle after
  each handshake, which is stricter than AXI requires and ties it to the
  present RTL.
* The SK flag proof (``sk_flags``) runs at the smallest block (``m = 8``)
  only, and it cuts the sums and the comparator, so it shows when a flag may
  change and not what a decision holds. The unit bench checks the decisions
  against the model. At larger blocks the property is checked by its twin in
  simulation only.

Layout
======

* The whole chip is laid out unit by unit, never whole, because at 3.6M
  cells it is far past what the stock flow takes in a working session. The
  units are laid out apart, so the wires between them and the top-level
  clock tree are not timed. On the synthesized chip with ideal clocks and
  unbuffered nets, the worst such path misses the core clock by 266 ps. It
  runs from the control unit's epoch-pending register into a tap-pair
  register of every branch filter (``make synth``). Layout of the whole chip
  would buffer this net, but no run here has done so. It is also the worst
  path of the synthesized chip.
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
* The SK unit's reset check leaves out the capture's done bit, because it
  travels in the capture port with the sums and the block tick, which are
  not reset. The done bit's register is reset, and the unit bench checks it.
* The timer warns that the fast-corner libraries of the platform have no
  timing group for the A-to-Y arcs of the XOR2 and XNOR2 cells, and skips
  those arcs at BC. Hold at BC on paths through them is not fully timed.
* The reference of the control unit holds two unknown values, one from an
  array index that can pass the end of its array and one constant, so its
  proof lets both take any value (``golden_x: dont_care``). The tail's
  reference holds two unknown constants too, a default of ``writing_r`` in
  the tail, which cannot reach an output because the register then holds
  its value, and one for ``closed_r`` in the packet FIFO, which was not
  traced, so its proof takes the same setting. The other proved units have
  none.
* The link units are checked for equivalence with the guard against pulses
  off, as the checker requires with several clocks, so glitches and clock
  crossings are not part of their proof.
* The whole synthesized chip (3.34M cells) reached 12.8 GB in the simulator
  before its first test began, so ``make pnr-gate-top`` synthesizes the top
  with the beam lane as a black box and runs the 64 lane pairs at RTL. The
  lanes make about 1.9M of the chip's cells, and the netlist without them has
  1,697,911 on commit 0b7e646. The lanes are at gate level only in their own bench, as lane 0.
* In that run the reset check from X (``test_reset_from_x``) passes, with
  every one of the chip's 23 control outputs known after reset, in 150 s at
  a peak of 12.8 GB. Before the skew buffer held the enables of its frame
  RAM off in reset, it failed on that RAM's enables, which come from the
  beamformer's row tag and were unknown at the first core edge of reset.
* The bit-exact test of the chip's netlist runs on Verilator, because the
  simulator ran the netlist at 30 to 60 core cycles a minute, about twelve
  hours for the test. Verilator did not take the netlist with the platform's
  cell models. Its choice of the cells to inline counts, for every instance,
  the instances of that cell over the whole design, and had not ended after
  25 minutes. With that choice settled by pragmas, its elaboration of the
  whole chip stopped at the 10 GB limit after seven minutes. The run
  therefore writes each cell as its Liberty function, proves each of the 75
  kinds of cell used equal to Yosys's model of it, and builds each of the ten
  units once as a hierarchical block. The cells are thus checked against the
  Liberty functions that synthesis read, and not against the platform's
  Verilog models. Only one seed (1) was run.
* On the netlist of commit 0b7e646 (1,697,911 cells and 335,278 flops, lanes
  at RTL), ``make pnr-gate-top`` built the Verilator model in 51.7 minutes on
  two cores of a loaded machine. Verilating took 40 minutes, with the units
  one after another, and compiling 271 MB of C++ took 11. The largest
  process took 4.97 GB. The first pass over the whole design held 4.7 GB
  while each unit was verilated beside it, so the build held up to 9.7 GB in
  all. ``test_full_rate_bitexact`` then passed in 1,404 s, at 16 core
  cycles a second over the 22,700 cycles that the bench logged, and at a
  peak of 0.40 GB. It compared all 314 frames of the run bit-exact with the
  model, in order and none missing, and its timing, counter and sent-frame
  checks passed too. The figures are from ``make pnr-gate-top`` at its
  defaults, stopped when its reset check began.
* The reset check from X of ``make pnr-gate-top`` was not run for this
  release, so its last pass (above) is on an earlier RTL.

* The macros are placed by ``syn/macro_place.tcl`` in columns, each pin edge
  facing a channel, and the router keeps its vias inside their M4 pins. The
  power pins of ``fakeregfile_128x64`` end 0.048 um inside its pin edge and
  count as wide metal. Where an M5 track lay at the pin's inner end, the via
  and its minimum-area patch reached them, and a whole column kept about one
  M4 violation per pin. The transmitter, the model engine, the ingest, the
  aligner and the tail therefore guard their pin edges (``MACRO_PIN_GUARD``):
  right-facing columns take the phase to the M5 tracks of left-facing ones,
  and M5 is blocked from 0.036 um outside each pin edge to the macro's M4
  obstruction. The receiver routes clean without the guard. The tail did too
  before the 4-bit input, but with it the two right-facing columns of its
  eight ``fakeregfile_128x64`` kept 34 violations at their pin edges, and
  with the guard it routes clean.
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
  22,600 buffers to the ingest (about 8,000 before the 4-bit input) and,
  with the 4-bit input, about 50,000 to the aligner. In the chip
  these ports are driven by registers of other units on the same clock, but
  a unit laid out alone is checked as if the driving register had no clock
  latency at all.
* The aligner closes hold only with a second repair after detailed routing,
  on extracted parasitics (``POST_DETAIL_ROUTE_TCL``). Without it, hold at WC
  ended 10 ps short in release 1.0 and again on the first run with the 4-bit
  input. That run routed with no violation, was proved equal to its RTL and
  passed gate level, with 108,893 cells, setup +366 ps at WC and hold +4 ps
  at BC.

  Its clock tree is built with skew on purpose. At WC the clock pins of the
  macros see 270 to 630 ps of latency and the registers 570 to 740 ps,
  because the tree brings the clock early to the macros that input ports
  write directly. With the flow's limit of 20 % of the cells in hold
  buffers, the repair after the clock tree stopped at 12,385 buffers with
  the skew buffer's input registers still 535 ps short, and the repair after
  global routing stopped at 14,955, which left -50 ps at WC and -24 ps at
  BC. The aligner therefore skips the flow's repair after the clock tree and
  makes the same repair with a limit of 60 % in ``syn/cts_repair.tcl``. It
  then completes at both steps. A run with a limit of 40 % stopped after the
  clock tree, where the repair reached that limit at 24,776 buffers with
  48 ps still missing.

  The paths that still missed run from the read data of the skew buffer's
  frame-field register file (``fakeregfile_64x64``) to the read register of
  its RAM wrapper, five of them on the 4-bit RTL. The macro's clock pin gets
  the clock about 360 ps before that register, so the 218 ps from clock to
  read data and the mux in front of the register have to cover the rest. The
  repair after global routing works on an estimate of the wires, and on the
  worst of these paths it put the register's clock 127 ps later but the read
  data 188 ps later than extraction after detailed routing did. It saw
  +55 ps where sign-off found -10 ps, so no margin that it is given fits
  every path. A margin of 30 ps made the miss larger and took most of the
  setup slack at WC. The repair after detailed routing found -10.5 ps, added
  1,342 hold buffers and routed their nets again with no violation.

  ======================  ===========  =============  =======  ========  =======  ========  =======
  Hold repair after tree  Hold margin  After routing  Cells    Setup WC  Hold WC  Setup BC  Hold BC
  ======================  ===========  =============  =======  ========  =======  ========  =======
  flow's, 20 %            10 ps        none           89,691   +142      -50      +1,095    -24
  own, 60 %               10 ps        none           97,167   +150      -10      +1,096    +4
  own, 60 %               30 ps        none           100,711  +16       -18      +967      +17
  own, 60 %, 4-bit RTL    10 ps        none           108,893  +366      -10      +1,203    +4
  own, 60 %, 4-bit RTL    10 ps        extracted      110,242  +365      +30      +1,194    +12
  ======================  ===========  =============  =======  ========  =======  ========  =======

  The first three runs were on the RTL of release 1.0. The clock tree step
  was also run alone on the placed aligner with sink clusters of 20 sinks
  and 50 um, of 64 sinks and 150 um, with 100 um between buffers, and with
  large buffers alone and non-default rules on every level. Each left the
  macros' clock pins 200 to 400 ps ahead of the registers and made the
  latest latency 17 to 60 ps longer, so none of them was laid out. Closing
  hold before routing needs a shorter tree than these settings give, or a
  port budget for hold that counts the latency of the driving register in
  the chip, which is a change of the constraints of every unit.
* The router warns on the receiver that a clock wire on M7 lies near the
  die's edge, which counts only if another block abuts there.

Design limits
=============

* The model-table slave serves one burst at a time, alternating reads and
  writes. A master that stalls its write data or holds off read data blocks
  the other channel until it resumes.
* A core reset returns ``CTRL`` to the single role, so the receiver ignores
  its lanes until software sets the role again.
