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
* ``make ci`` has not been run to the end since the chain joined Verilator,
  so it has no measured time on two cores or on eight, and the target of 75
  minutes on two cores is not shown to be met. We estimate its CPU time at
  about 9,300 s, which is 77 minutes on two fully used cores before the
  coverage and formal targets. The chain on Verilator (1,807 s to build and
  2,308 s to run), the chain's short tests in the simulator (745 s), the unit
  benches in both simulators (1,025 s) and the mutants (238 s) were measured
  on a loaded machine (see the test plan). The top-level Verilator build with
  coverage (about 1,400 s), its Verilator runs (about 200 s) and its bench in
  the simulator without the long runs (about 1,500 s) are estimates from older
  figures. Before this change ``make ci`` took 229 CPU minutes (13,740 s) and
  1,795 s on 8 cores, and the chain's Verilator model was not built.
* The flop count is 637,905, about twice the plan's figure for the whole
  design, because of pipeline registers in the filters and lanes.

Tests and checks
================

* The chain's Verilator model is built without line and branch coverage. It is
  built as one hierarchical block for its three chips, and such a model
  crashed (signal 11) while writing its coverage data at the end of a run in
  which all 24 tests had passed. The top-level bench, built flat, gives the
  chip's coverage, so the chain adds none of its own.
* The long runs of the top-level and chain benches (seven top-level tests and
  eighteen of the chain's 24) run in CI on Verilator only, because the
  simulator takes about ten times as long over them. The test plan lists them.
  ``make test ALL_SIMS=1`` runs them in the simulator too, and that has not
  been done since the split.
* The specification gives no cycle for the start of a readout in the aligner
  or for the commit deadline of an upstream frame relative to ``f + H``. The
  chain's ``test_skew_window_edge`` therefore finds the edge of the skew
  window by stepping the link delay and checks that no later frame is added
  while an earlier one was refused, to within one core cycle.
* ``CNT_TX_DROP`` around a transmit reset depends on the length of the
  crossing FIFO's restart handshake, which the specification does not give as
  a number. ``test_link_tx_reset`` checks it between bounds.
* There is no top-level test of ``CNT_UP_FULL`` through the link. The upstream
  buffer's purge and slot timing are checked at the aligner's unit interface
  and in the model's own tests.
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

Design limits
=============

* The model-table slave serves one burst at a time, alternating reads and
  writes. A master that stalls its write data or holds off read data blocks
  the other channel until it resumes.
* A core reset returns ``CTRL`` to the single role, so the receiver ignores
  its lanes until software sets the role again.
