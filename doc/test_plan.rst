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

Units
=====

The units with their own benches are the wrappers, the ingest, the branch
filters, the beam lanes with the adder tree, the model engine, the phasor, the
aligner and the tail. Each bench checks its unit against the model's functions
for that step and carries the unit's directed cases: the buffer limits and
epochs of the ingest, mu wrapping and rate reversal in the lanes, bursts,
errors and switch edges of the table slave, epochs that raise and lower the
mode in the engine, and every case that the Murphi models of the aligner
produced.

Planned for the link
====================

These tests come with the link units and the three-chip chain bench, whose
rules are already in the specification.

* A flipped control bit on one lane's ALIGN word, a dropped and an inserted
  data word mid-frame, and lanes coming up at different times. Each loses at
  most the frame it hit.
* An ALIGN sequence number corrupted into another value, with zero skew and
  with one lane 32 link cycles late. The check field turns the word into data,
  and the next frame is received intact.
* A reset of each link domain alone at random points mid-frame under traffic,
  with no mixed frame emitted and an access in the first cycle after each
  reset.
* Three chips at positions 0, 1 and 2 with random lane skew and jitter: every
  frame summed, the chain output equal to the sum of each chip alone, and a
  wrong position setting that shows the stale status.
* An upstream frame at the edge of the skew window, and a lane losing
  alignment mid-frame.
