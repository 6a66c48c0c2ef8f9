Known issues
############

This list holds every feature not built yet, every failing test and every
missed or unmeasured target, a line and a reason each. Tests listed here are
also named in ``dv/known_failures.txt``, so they run in CI and are reported
without failing it.

Features not built yet
======================

* The link receiver and transmitter (``ngp_link_rx``, ``ngp_link_tx``) are not
  built. The link ports are idle: ``o_tx_valid`` is low and the receive lanes
  are ignored. The aligner's upstream side is built and tested at the
  receiver's interface only.
* The three-chip chain testbench is not built, because it needs the link
  units. The chain invariant and the corner case of an upstream frame at the
  edge of the skew window are covered at the aligner's unit interface only.
* The ALIGN check field and the 128-word lane FIFOs of the receiver exist only
  in the specification, as does the receiver's alignment search.
* The coverage and formal targets are not built. The requirements add them
  once every unit runs at the top level, which waits for the link units.
* The place-and-route target is not built, and no routed netlist has been
  checked for equivalence or simulated from an unknown start.

Targets
=======

* The core clock of 360 MHz is missed at the slow corner by the synthesis
  estimate of the layout. Two runs of ``make synth`` gave -56 ps, on the
  64-bit epoch gap of the ingest checks, and then -83 ps, on the stamp
  increment of the same pipeline once the gap was split. The fix is to take
  the stride add of the stamp off the mode decode, which has not been done.
  On the netlist before buffering the worst path is the skew buffer's read
  address into its macros (-1,516 ps), which the estimate expects layout to
  repair, and registering that address a cycle early is the cleaner fix.
* The link clocks are not timed, because the link units are not built.
* ``make ci`` takes about 17 minutes on 8 cores against an aim of ten, because
  the top-level bench runs for about nine minutes in the simulator.
* The flop count is 626,225, about twice the plan's figure for the whole
  design, because of pipeline registers in the filters and lanes. The history
  windows and lane contexts alone are 313,344 flops against about 290k.

Tests and checks
================

* The whole-chip reference model does not model clearing ``ENABLE``, a
  timebase load while running, link lane timing, transmitter drops or the
  time at which a packet is dropped. Tests that touch these check what the
  specification fixes without the model, as their comments say.
* The reference model frees a stale upstream frame's slot at the next readout,
  while the design purges it in the background. ``CNT_UP_FULL`` and the match
  of a frame that arrives on a full buffer can therefore differ between the
  two, and no test compares them in that situation.
* Four deliberate faults in the reset handshake of the clock-crossing FIFO
  survive its unit tests at the clock ratios tested. They make the handshake
  independent of the synchronizer delays and could not be shown failing.

Design limits
=============

* The model-table slave serves one burst at a time, alternating reads and
  writes. A master that stalls its write data or holds off read data blocks
  the other channel until it resumes.
