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
   * - ``test_power_across_stop``
     - ``POWER`` read while stopped and again once the integration that
       spans the stop has completed, with beats presented while stopped left
       out of it
   * - ``test_restart_reads_buffered_beats``
     - mode 3 with an input lead near 2,000 ticks, started again less than
       800 ticks after a stop: beats written before the stop and stamped
       ``T_START`` or later are read, and the packets on both sides of the
       stop are bit-exact
   * - ``test_stop_counts_no_later_underrun``
     - a stop while every sample read is missing: ``CNT_UNDERRUN`` stops
       with the datapath
   * - ``test_stop_with_epoch_pending``
     - a stop before the tick of a pending epoch and a start once it has
       ended: shadow writes refused while it is pending, the epoch ending
       while stopped between its row reaching the aligner and a frame after
       the model's end, the new ``MODE_ACTIVE`` and shadow writes taken
       again before the start, and the run after the start in the new mode
   * - ``test_stop_with_switch_pending``
     - a stop before the engine starts on the block of a pending switch and
       a start after that block: table writes refused while it is pending,
       ``SWITCH_PENDING`` and ``ACTIVE_BANK`` polled while stopped and
       compared with the model outside the window from the block's arm
       deadline to the block, ``SWITCH_LATE`` clear, table writes taken once
       it has landed, and the run after the start with the new bank rebased
       to ``T_START``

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
   * - ``test_head_then_middle_stop_and_start``
     - the head and then the middle stopped and started again under
       traffic: each chip's counters at its stop, every frame sent on the
       links, the tail's counters, and tail packets bit-exact, with the
       head's part allowed to be missing only in the first two frames after
       the middle's start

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
  the other roles, 120 frames at full rate with no drop, resets of either
  side mid-frame with a row in the first cycle after a core reset, and core
  resets that flush the crossing FIFOs while the framer drops the columns of a
  frame stopped at the aligner.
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

``test_link_upstream_full`` sends four frames on time to a tail at position 1,
stalls the link, and then sends a stale frame and seven frames from frame 12
on back to back, ahead of their readouts. The stale frame is discarded and
the seventh frame finds all six slots held. We record when the lane-level
receiver takes each frame's ALIGN column and trailer, and the test requires
the model of the upstream buffer to give the same outcome for every crossing
latency from 0 to 48 cycles. The packets and the upstream counters, with
one ``CNT_UP_FULL`` and one ``CNT_UP_STALE``, are then compared with the
model.

``test_link_upstream_discards_while_stopped`` stops a tail at position 1 after
the readout of frame 4 while frames go on arriving on time, with a far-future
frame sent behind frame 9. The upstream counters are read twice while
stopped, four and eight frames after the stop, and compared with the model,
whose stale and far-future discards follow the schedule. The model must give
the same counts for every cycle of the stop write and of the reads and for
crossing latencies from 0 to 48 cycles, and a buffer that stopped discarding
at the stop must read fewer.

Coverage
========

``make coverage`` measures the line and branch coverage of the shipped RTL,
which is every file of ``rtl/ngp_top.f`` except the ASAP7 macro models. Every
Verilator build of ``make test`` is instrumented, and each run leaves its own
data file, so the target only merges what the last ``make test`` left and runs
no bench again. It prints the lines and branches reached in each file and in
the whole of ``rtl/``, with and without the exclusions, and writes annotated
sources to ``build/coverage/annotated``, where a line never reached is marked
``%000000``. A branch is one arm of an if (the else too, written or not) or of
a ``?:``, counted once over every instance of its module. A case item counts
as a line.

The target is 90% of the lines and of the branches, in each file and in the
whole, counted with the exclusions. Every run of every bench must have left
data, the eight parts of the chain included. A missing data file, a line of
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
or a run past ``FORMAL_SECONDS`` (600 s by default) fails the target.

Each harness drives the unit's inputs freely, starts it in reset and lets
either reset rise again in any cycle. The assumptions it makes are listed
with its rows below, and each is a rule of the unit's interface. Every
property also has a concurrent twin in a checker of ``dv/sva/``, bound into
every instance of the unit, so it runs under every bench that holds the unit,
in both simulators.

Where a harness says "a watched word", the proof picks any one write, keeps
its data and counts the words ahead of it. Because the write and its data are
free, the check that this word leaves at its place, and exactly once, holds
for every word.

.. list-table::
   :header-rows: 1
   :widths: 30 14 18 14 24

   * - Property
     - Unit
     - Parameters
     - Depth
     - SVA twin
   * - ``o_count`` equals writes less reads since the last reset
     - ``ngp_fifo``
     - 2 bits, 3 words, flops
     - unbounded (PDR)
     - ``a_count_exact``
   * - ready exactly while a slot is free, valid exactly while a word is held
     - ``ngp_fifo``
     - 2 bits, 3 words, flops
     - unbounded (PDR)
     - ``a_ready_iff_room``, ``a_valid_iff_words``
   * - a watched word reaches the head after exactly the words written
       before it, with its data
     - ``ngp_fifo``
     - 2 bits, 3 words, flops
     - unbounded (PDR)
     - ``a_head_in_order``
   * - nothing ready or valid and a zero count in the cycle after a reset
     - ``ngp_fifo``
     - 2 bits, 3 words, flops
     - unbounded (PDR)
     - ``a_idle_after_reset``
   * - no lane valid after an edge in transmit reset, all four valid after
       every other edge
     - ``ngp_link_tx_framer``
     - full size, free RAM and CRC
     - unbounded (PDR)
     - ``a_no_valid_in_reset``, ``a_valid_out_of_reset``
   * - every column on the lanes is IDLE, ALIGN or data on all four lanes
     - ``ngp_link_tx_framer``
     - full size, free RAM and CRC
     - unbounded (PDR)
     - ``a_column_kind``
   * - a frame starts right after an ALIGN column and its 50 data columns
       leave back to back
     - ``ngp_link_tx_framer``
     - full size, free RAM and CRC
     - unbounded (PDR)
     - ``a_frame_starts_after_align``, ``a_frame_back_to_back``
   * - every header on the lanes follows a descriptor taken without a cancel,
       and each such descriptor gives one frame before the next is taken, so
       a cancelled frame leaves nothing on the lanes
     - ``ngp_link_tx_framer``
     - full size, free RAM and CRC
     - unbounded (PDR)
     - ``a_no_frame_without_descriptor``, ``a_each_frame_sent_once``
   * - ALIGN columns at most 64 columns apart, the first within five columns
       of a reset with number 0, each next one numbered one more
     - ``ngp_link_tx_framer``
     - full size, free RAM and CRC
     - unbounded (induction, depth 12)
     - ``a_align_spacing``, ``a_align_numbers``
   * - a column passed on was popped from all four lanes at once, and never
       mixes ALIGN and data heads
     - ``ngp_link_rx_search``
     - full size, free heads
     - unbounded (PDR)
     - ``a_column_whole``, ``a_column_not_mixed``,
       ``a_data_column_all_data``
   * - an ALIGN column passed on had four ALIGN heads with one number, and
       carries that number
     - ``ngp_link_rx_search``
     - full size, free heads
     - unbounded (PDR)
     - ``a_align_column_one_number``
   * - only present heads are popped, and while aligned all four or none
     - ``ngp_link_rx_search``
     - full size, free heads
     - unbounded (PDR)
     - ``a_pop_only_present``, ``a_aligned_pops_whole``
   * - data columns are passed on only inside a frame, the header first and
       the trailer as the 50th
     - ``ngp_link_rx_search``
     - full size, free heads
     - unbounded (PDR)
     - ``a_data_inside_frame``, ``a_header_first``, ``a_trailer_last``
   * - a release comes only after a header and before the trailer, and an
       ALIGN column there always releases the frame
     - ``ngp_link_rx_search``
     - full size, free heads
     - unbounded (PDR)
     - ``a_release_inside_frame``, ``a_early_align_releases``
   * - the deframer's words leave as header, 48 payload words, trailer and
       verdict, and nothing outside a frame
     - ``ngp_link_rx_frame``
     - full size, free CRC
     - unbounded (PDR)
     - ``a_header_opens``, ``a_words_inside_frame``, ``a_payload_count``,
       ``a_trailer_count``
   * - a commit verdict follows all 50 data words of its frame, whose header
       passed the header checks, and carries the number of the frame's ALIGN
       column
     - ``ngp_link_rx_frame``
     - full size, free CRC
     - unbounded (PDR)
     - ``a_commit_whole``, ``a_commit_good_header``, ``a_commit_own_number``

The link units take their sizes from the package, so their proofs run at full
size. The framer's local FIFO keeps its columns in a RAM, and the CRC unit
sits beside the column path. The framer's harness replaces both with
stand-ins whose outputs are free in every cycle, so a proof holds for any
column data and any CRC. None of its properties reads the data of a data
column, and the column classes are taken from the control bits and the low
byte of lane 0 (the twin checks every lane word in full). The header fields of
the descriptors are zero, as only the cancel flag and the word count steer
the framer. The harness assumes two rules of the crossing FIFOs in front of
the framer: the descriptor at the head stays unchanged until it is taken, and
when a FIFO stops, its valid falls and stays low through the flush that
follows a cycle later.

The ALIGN proof is by induction. We add helper assertions that tie the lane
watch to the framer's ALIGN counter and number four cycles back, and the
counter to the column index during a frame. They are proved with the rest.

The search harness gives the lane heads, the overflow, the hold and the
enable free values in every cycle and makes no assumption, and the head data
is zero, as it only passes through.

The deframer's harness takes its columns as the search passes them on, which
the search proof shows: data columns only inside a frame opened by an ALIGN
column, the header first and the trailer 50th, a release only between a
header and the trailer and never with a data column, and an ALIGN column
there only with a release. The position stays unchanged, as it only changes
while the chip is stopped. The column data is free, and the harness checks
each header against the field layout on its own. The CRC unit is a stand-in
with free outputs, so the proof covers the header half of the verdict and
the framing, and not the CRC half, which only the receiver's bench checks.

The proofs of the aligner and of the receiver's relock bound are not written
yet (see the known issues).
