Known issues
############

This list holds every feature not built yet, every failing test and every
missed or unmeasured target, a line and a reason each. Tests listed here are
also named in ``dv/known_failures.txt``, so they run in CI and are reported
without failing it.

Features not built yet
======================

* The coverage and formal targets are not built. Every unit now runs at the
  top level, so they are the next step.
* The place-and-route target is not built, and no routed netlist has been
  checked for equivalence or simulated from an unknown start.

Targets
=======

* The core clock of 360 MHz is met at the slow corner by the synthesis
  estimate of the layout with only 2 ps to spare, on the tail's scaling
  product. Two earlier runs missed it by 68 ps (the schedule tick increment,
  since split into halves) and by 13 ps (the input lead of the ingest checks,
  since moved to the last check stage). Before buffering, the worst path is a
  beam lane's weight product (-417 ps), which the estimate expects layout to
  repair. Each multiply already has its own stage, so shortening it would
  change the lane latency. That run was made before the last fix to the tail's
  output FIFO (a slot counter), and no full run was made after it.
* ``make ci`` took 1,795 s on 8 cores, at its aim of half an hour, mostly for
  the chain bench in the simulator and the mutants. It has not been run on a
  2-core machine. From the work it does it would take well over an hour there,
  which is not far inside the CI limit.
* The flop count is 637,905, about twice the plan's figure for the whole
  design, because of pipeline registers in the filters and lanes.

Tests and checks
================

* The chain bench runs in the simulator only. Its Verilator build takes about
  5,500 CPU seconds, which does not fit in CI next to everything else.
  ``make test BENCH=chain ALL_SIMS=1`` adds it, and it has not been run with
  the link units in Verilator.
* The specification gives no cycle for the start of a readout in the aligner
  or for the commit deadline of an upstream frame relative to ``f + H``. The
  chain's ``test_skew_window_edge`` therefore finds the edge of the skew
  window by stepping the link delay and checks that no later frame is added
  while an earlier one was refused, to within one core cycle.
* ``CNT_TX_DROP`` around a transmit reset depends on the length of the
  crossing FIFO's restart handshake, which the specification does not give as
  a number. ``test_link_tx_reset`` checks it between bounds.
* ``test_stop_counts_no_later_underrun`` fails in both simulators. After a
  stop, ``CNT_UNDERRUN`` still counts the missing samples of about the next 64
  ticks (36 samples of all 16 antennas in mode 1), although their buffer
  reads come after the stop and should count nothing. The other stop tests
  keep missing samples away from their stops, so this does not reach them.
* ``test_stop_with_epoch_pending`` fails in both simulators. An epoch that is
  pending at a stop ends while the chip is still stopped, about when the
  timebase passes its tick. ``EPOCH_PENDING`` then clears and ``MODE_ACTIVE``
  shows the new mode before the first row of the next run reaches the tail.
  The packets of that run are bit-exact in the new mode.
* ``test_stop_with_switch_pending`` fails in both simulators. A switch that is
  pending at a stop lands at ``T_START`` of the next run, as the packets
  show, but ``IRQ_STATUS.SWITCH_LATE`` is not set.
* The specification does not say whether the upstream buffer's background
  purge runs while the chip is stopped, or which frame it compares with
  before the first readout after a start. The design does purge while
  stopped: a tail stopped with frames still arriving counted 9 of them in
  ``CNT_UP_STALE`` within about 700 cycles. The chain's
  ``test_head_then_middle_stop_and_start`` therefore stops the middle before
  the tail at its end, does not check the middle's upstream counters after
  its own stop, and lets the first two frames after the middle's start go
  out without the head's part.
* The model continues the coarse delay buffer index across a timebase load
  as it does across a start in the same timebase. The specification gives
  the index rule for epochs only. No test reads a beat written before a
  timebase load.
* Two deliberate faults in the reset handshake of the clock-crossing FIFO
  survive every test and carry waivers in ``dv/mutants/cdc_reset.csv``. One
  zeroes the write pointer a cycle after the stop flag rises, the other gives
  the write side's view of the read pointer two synchronizer stages instead of
  three. Neither should change what the ports show, because the pointer
  synchronizers have one stage more than the flag synchronizers, but the
  equivalence checker gave no answer with two clocks, so this is argued and
  not proved. Five more faults of the same kind, tried on one seed and not in
  the table, also survived. That table is run by hand and not in CI.
* A forged ALIGN word, in which both the sequence number and its inverted copy
  are wrong in a consistent way, costs the receiver two or three frames. The
  search model does not cover it.
* The relock bound of 400 link cycles is checked in the receiver's bench. The
  RTL assertion bounds only a run of search cycles on ALIGN heads.

Design limits
=============

* The model-table slave serves one burst at a time, alternating reads and
  writes. A master that stalls its write data or holds off read data blocks
  the other channel until it resumes.
* A core reset returns ``CTRL`` to the single role, so the receiver ignores
  its lanes until software sets the role again.
