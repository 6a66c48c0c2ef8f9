Known issues
############

This list holds every feature not built yet, every failing test and every
missed or unmeasured target, a line and a reason each. Tests listed here are
also named in ``dv/known_failures.txt``, so they run in CI and are reported
without failing it.

Features not built yet
======================

* The line and branch coverage and formal targets are not built. The
  functional cover points of the test plan are collected by the top-level and
  chain benches and checked by ``python3 dv/lib/check_cover.py build``, which
  no make target calls yet.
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
* ``test_link_upstream_full`` fills the upstream buffer through the link once,
  with a margin of more than 100 cycles on the slot timing. The purge and slot
  timing at the cycle are checked at the aligner's unit interface and in the
  model's own tests.
* No test reads the power integration across a stop, stops the chip while an
  epoch or table switch is pending, or stops a head or middle chip. Nor does
  the specification say whether a start empties the coarse delay buffers of
  samples stamped after the next start tick.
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

* The cover point ``ngp.counter_step`` misses ``CNT_CLAMP``. No test reads the
  counter while offsets are clamped. ``test_delay_probe`` clamps the offsets
  of beams 12 to 15 and checks the probe's clamped bit against the model, but
  the counter counts every lane pair and cycle, so an exact check needs the
  model run to the cycle of the read, or a stop before it as
  ``test_stop_and_restart`` makes. That extension has not been written.
* ``test_link_upstream_burst_before_readout`` fails in the simulator. It sends
  a tail at position 4 ten upstream frames stamped ``T_START`` to
  ``T_START + 576`` in one burst, about 1,000 cycles before the first readout
  of the run. The model takes ``T_START`` as the next readout's frame, keeps
  six frames and counts four in ``CNT_UP_FULL``. The design discards all ten
  (``CNT_UP_STALE`` 10, ``CNT_UP_FULL`` 0), as a far-future discard against a
  readout frame that runs on before ``T_START`` would. The specification does
  not say which frame the purge compares with before the first readout of a
  run. From an upstream chip of the same chain the first frame arrives within
  a hop of its readout, where both readings keep it, so this shows only with a
  source that runs ahead. The Verilator run of this test was not made, and it
  is listed as a known failure there too because it runs the same RTL.

Design limits
=============

* The model-table slave serves one burst at a time, alternating reads and
  writes. A master that stalls its write data or holds off read data blocks
  the other channel until it resumes.
* A core reset returns ``CTRL`` to the single role, so the receiver ignores
  its lanes until software sets the role again.
