Design review
#############

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan and the requirements
added five more cases. Each row gives the failing case, its severity, the fix
and the test or run that covers it.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The engine was timed from the live timebase while the lanes process a
       tick about 20 cycles later, so at full rate the results for the next
       block overwrote the shadows of the first antennas before the lanes had
       loaded them.
     - high
     - Every unit schedules by the tag of its data. The engine runs a fixed
       number of cycles ahead of the lanes' own tag and the lanes load a
       shadow before a write in the same cycle lands.
     - Shadow-order and tick-match assertions in ``ngp_beam_lane``. Top-level
       ``test_delay_probe`` and ``test_full_rate_bitexact``. Unit
       ``model_engine`` checks the tick of every load.
   * - DR2
     - A mode change that raises ``N`` left the first new block with too few
       engine cycles, and beams 4 to 31 ran on stale shadows that counted as
       valid.
     - high
     - The engine evaluates as many pairs as the old block has cycles, in
       context order. A lane clears a shadow's valid bit when it loads it, so
       an unreached context has no valid table.
     - Unit ``model_engine`` epoch tests (mode 0 to 3 and 3 to 0). Top-level
       ``test_mode_change_epoch``.
   * - DR3
     - With a corrupted ALIGN word the receiver's search could stop with all
       heads ALIGN but different numbers, and the link stayed dead.
     - high
     - While searching, lanes behind within a window of 128 are popped, an
       overflowing lane FIFO is flushed and the search continues.
     - The Murphi model of the search (``make model``, ``link_rx_search``)
       with its relock bound. Unit ``link_rx`` ``test_align_control_bit``,
       ``test_dropped_data_word``, ``test_inserted_data_word``,
       ``test_lanes_up_at_different_times``, ``test_lane_overflow`` and the
       four random fault campaigns against a word-level model of the search.
   * - DR4
     - "Hold at least 256 per position" allowed holds that overflowed the
       upstream buffer or made every upstream frame stale, and the head's and
       middle's holds were measured from different points.
     - high
     - ``H = 256 * P`` from the row leaving the adder trees to the row leaving
       the aligner, six upstream slots, and a status bit for persistently stale
       upstream frames.
     - Unit ``aligner`` ``test_hold_positions``. Top-level
       ``test_tail_role_local_only``. Chain ``test_full_rate_mode0`` to
       ``test_full_rate_mode3`` at positions 0 to 2 and
       ``test_full_rate_far_mode0`` and ``test_full_rate_far_mode3`` at
       positions 13 to 15.
   * - DR5
     - One contributor count per beam and frame could describe neither a frame
       with flags nor a chain total.
     - medium
     - Each frame carries per beam the sum of the per-sample counts in 15
       bits, which adds up along the chain.
     - Top-level ``test_flags_and_missing``.
   * - DR6
     - Input for a new mode arrived before the epoch and was stamped with the
       old ``N``, and the filter history mixed rates.
     - medium
     - The stride is taken per input frame from its timestamp against the
       pending epoch, a straddling frame loses its beats from the epoch on,
       samples before the epoch read as missing and the history is flagged.
     - Unit ``ingest`` epoch tests with leads of 0, 64 and 255 samples.
       Top-level ``test_mode_change_epoch``.
   * - DR7
     - A reset of one link domain left a half-written frame on the other side
       of its crossing FIFO.
     - medium
     - The crossing FIFOs empty both sides when either side is reset, and the
       reader drops the frame it had started.
     - Unit ``wrappers`` ``test_cdc_flops_resets`` and
       ``test_cdc_ram_resets`` at seventeen clock ratios and phases. Unit
       ``link_rx`` ``test_rx_reset_mid_frame`` and ``test_core_reset_mid_frame``,
       unit ``link_tx`` ``test_core_reset_mid_frame`` and
       ``test_tx_reset_mid_frame``, each with a transfer in the first cycle
       after the reset. The proof ``cdc_fifo`` of ``make formal`` shows,
       bounded at 40 steps, that no word written before a flush is offered
       after it.
   * - DR8
     - The flop budget was low by about two times.
     - medium
     - The plan counts about 290k flops and gives the window read its own
       pipeline stage.
     - ``make synth`` reports flops by unit, see the README.

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - After an epoch that raises ``N``, the pairs skipped in the first new
       block continued from engine state that had never been set for the new
       table.
     - high
     - A skipped pair starts in the next block from the closed form at
       ``k = 1``.
     - Unit ``model_engine`` epoch test from mode 0 to 3 checks every pair of
       the second block.
   * - R2
     - An upstream frame stamped far in the future by a wrong timebase stayed
       at the head of the upstream buffer until time caught up, and every good
       frame behind it was dropped.
     - high
     - At readout an upstream frame stamped more than 384 ticks after the
       local frame is discarded and counted.
     - Unit ``aligner`` far-future test.
   * - R3
     - One corrupted ALIGN word also cost the next good frame, because the
       lane FIFOs overflowed before the receiver could realign.
     - medium
     - ALIGN words carry an inverted copy of their sequence number and a word
       that fails the check is data. Lane FIFOs hold 128 words.
     - Unit ``link_rx`` ``test_align_seq_corrupt_zero_skew``,
       ``test_align_seq_corrupt_late_lane`` (one lane 32 cycles late) and
       ``test_c3_late_lane_corrupt_align``. Each loses only the frame it hit.
       Frames late in the skew window are V17.
   * - R4
     - Staged settings could be overwritten between the timebase passing an
       epoch and the tail of a long chain reaching it.
     - medium
     - An epoch stays pending until the cycle after the row tagged with it
       leaves the aligner for the tail scaling stage, or until a timebase
       load. Shadow writes and arms are refused meanwhile. Ticks
       still tagged staged when their epoch ends take the active copy at the
       coarse delay, the branch filters and the tail, so an epoch armed at
       once cannot reach them.
     - Top-level ``test_epoch_shadow_refused``,
       ``test_epoch_armed_at_previous_end`` and its 4-bit twin, unit ``ctrl``
       ``test_epochs`` and unit ``branch_filter``
       ``test_epoch_armed_before_staged_ticks_end``. The assertion
       ``a_no_shadow_change_pending`` in ``ngp_ctrl_time``.
   * - R5
     - New-mode input written at ``(s / N) mod 512`` overwrote old-mode samples
       not yet read, for epochs that are not multiples of 4,096 ticks.
     - medium
     - The buffer index continues across the epoch. The lead of a new-mode
       beat is counted in buffer entries, so a source whose lead is constant
       in time is never early at a mode change.
     - Unit ``ingest`` epoch at tick 3,584 from mode 0 to 3.

Found in verification
=====================

These faults were found in the RTL by the benches, the models and the proofs.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - The coarse delay buffers held two samples per single-port word with no
       write mask. An on-time frame that rewrote a stamp, or frames out of
       stamp order, wrote one half of a word and lost the other half, which
       then read as missing.
     - high
     - Each sample has its own entry in a 1R1W register-file macro, so writes
       and reads never share a port and no write touches another sample.
     - Top-level ``test_input_checks``. Unit ``ingest``
       ``test_scattered_frames_and_rewrites``.
   * - V2
     - In the receiver's search, popping the column on which alignment was
       lost threw away the ALIGN column of the next frame, so one extra word
       between two frames cost a frame that no fault had touched. The search
       model found it and it was reproduced at full size.
     - medium
     - The search starts on the column of the loss, which is not popped.
     - Unit ``link_rx`` ``test_c2a_word_before_align`` and
       ``test_model_word_before_align``.
   * - V3
     - A lane that went quiet kept a stale ALIGN word at its head. When the
       other lanes came back, the receiver aligned on two columns that carried
       the same sequence number 256 ALIGN columns apart. The search model found
       it and it was reproduced at full size.
     - high
     - A lane that writes no word for 256 link cycles is flushed, and an
       overflow flushes all four lanes.
     - Unit ``link_rx`` ``test_c7_stale_lane_never_aligns`` and
       ``test_model_long_dark_idle_link``.
   * - V4
     - When a stop cut a frame in the cycle in which the last beat of an older
       packet was read, the output FIFO's count of used slots went down only
       once. The FIFO then held three packets for good, and repeated stops
       would have dropped every packet.
     - high
     - The count adds and subtracts each event on its own, and an assertion
       ties it to the slot pointers.
     - Unit ``tail`` ``test_cut_at_every_row``. Top-level
       ``test_stop_and_restart``. ``make formal`` (``packet_fifo`` and
       ``packet_fifo_four_slots``), where an abandon, a close and the last
       beat of an older packet can fall in one cycle.
   * - V5
     - A reset of one side of a crossing FIFO while the other side still held
       the acknowledge of an earlier handshake. The fresh synchronizer showed
       that acknowledge low, so the reset side requested at once, took the old
       acknowledge as its answer and ran before the other side had stopped.
       The read side then offered a word past the last one written. The
       crossing FIFO proof found it in a trace of 30 steps.
     - high
     - The acknowledge synchronizers reset high, so a side just reset waits
       until it has seen the other side's real acknowledge low. The tags of
       V14 later replaced the acknowledge.
     - ``make formal`` (``cdc_fifo``). Unit ``wrappers``
       ``test_cdc_stale_acknowledge`` replays the trace step by step.
   * - V6
     - The output FIFO freed a packet's slot when its last beat was read into
       the skid buffer, up to four beats before the MAC accepted it, while the
       specification holds the place until the last beat is accepted. Once
       the lane was one cycle longer, ``test_long_stall_drop`` put the last
       beat of a packet on the first cycle of the MAC stall, and the chip took
       one packet more than the model's FIFO (frame 10).
     - medium
     - The used count falls when the last beat is accepted on the stream, and
       the slot-count assertion counts the packets whose last beat waits in
       the skid buffer.
     - Top-level ``test_long_stall_drop``, ``test_mac_backpressure`` and
       ``test_mac_stalls_drop_whole_packets``. ``make formal``
       (``packet_fifo`` and ``packet_fifo_four_slots``), whose harness frees
       a slot when its last beat is accepted.
   * - V7
     - The schedule's tags are issued 64 ticks ahead of the timebase, so
       after a stop the ingest still read the samples of about the next 64
       ticks and counted the missing ones in ``CNT_UNDERRUN`` after the
       datapath had stopped.
     - low
     - The top keeps running for a few cycles after a stop, and an underrun
       or clamp event counts only if the datapath was running in the cycle in
       which its sample was read or its row's offset was checked.
     - Top-level ``test_stop_counts_no_later_underrun``, a stop while every
       sample read is missing. No test checks ``CNT_CLAMP`` exactly across a
       stop (see the known issues).
   * - V8
     - Before the first readout of a run, the upstream buffer compared its
       head with the frame the schedule would read next, which at a tail at
       position 4 is about 1,000 ticks behind ``T_START``. Frames of the run
       that arrived early were discarded as far-future and counted in
       ``CNT_UP_STALE``.
     - low
     - The aligner takes the tick of the run's first row as it comes in and
       gives it to the upstream buffer as the base of its window until a row
       of the run reaches the skew output. Only the first row with run after
       a start, a reset or a break in the rows counts, so a gap in the run
       flag does not move the window.
     - Top-level ``test_link_upstream_burst_before_readout``, aligner
       ``test_partial_run_frames`` and ``test_core_reset``.
   * - V9
     - The upstream buffer holds its match decision from one readout to the
       next. A frame whose first row reached the readout stage without run,
       right after a matched frame, got that frame's upstream rows added to
       its later rows. The frame never left, so nothing showed at the ports,
       but ``a_add_same_frame`` failed.
     - low
     - The aligner takes the match decision at every frame's first row, and a
       frame without a readout takes none.
     - Aligner ``test_partial_frame_after_match``, with the twin
       ``a_add_same_frame``.
   * - V10
     - From X at gate level, the enables of the FIFO and table RAMs came from
       pipeline state that is not reset, so the macros could be written or
       read with unknown enables during the first cycles of a reset. The
       tail's ``o_out_tlast``, the engine's ``o_load`` fields and the table
       slave's response IDs and codes came from arrays that are not reset and
       were unknown after reset.
     - low
     - Every RAM enable of the FIFOs, the crossing FIFO, the engine, the
       table slave and the coarse delay buffers is held low while its side is
       in reset, and the skew buffer's macros are disabled in reset. Those
       outputs are masked by their valid, the side fields of an invalid row
       out of the skew buffer are cleared, and the aligner's frame fields are
       reset.
     - The gate-level reset check of each unit (``make pnr-gate-synth``), and
       the unit benches in both simulators.
   * - V11
     - The tail took a row only if the datapath was still running when the row
       reached its input, a cycle after the row left the aligner. The row that
       left in the cycle before a stop was neither scaled nor counted in
       ``SAT_CNT``, and when it was the last row of a frame the aligner counted
       the frame in ``CNT_FRAMES`` while its packet was lost and no drop was
       counted.
     - high
     - The tail takes the stop from the run bit of the aligner's output alone,
       as the link transmitter does. Top-level assertions tie every frame the
       aligner counts out to the tail's packet or the link's frame, and back.
     - Top-level ``test_stop_cycle_counts`` and
       ``test_stop_cycle_after_frame``. With the tail gated by running again,
       ``a_tail_takes_emitted_frame`` fails in the second.
   * - V12
     - An epoch armed in the first cycles after the previous epoch ended
       reached the ticks still in flight that were staged for the ended
       epoch. Once an epoch ends the control unit offers the merged active
       copy on its shadow outputs, and the new arm replaced it with the next
       epoch's values, which those ticks then took. In the coarse delay that
       was the next epoch's buffer offset, so samples written in time read as
       missing, and frames up to about 320 ticks after the first epoch lost
       contributions.
     - high
     - Each stage that picks a staged setting (the coarse delay, every
       branch filter and the tail) marks the rest of the staged run as stale
       from the end of the epoch, and stale ticks take the active copy
       (``ngp_staged_in_force``, 68 flops in all).
     - Top-level ``test_epoch_armed_at_previous_end`` and its 4-bit twin
       compare every packet, counter and ``SAT_CNT`` with the model (they
       still fail on a late ``EPOCH_PENDING`` read, see the known issues),
       and the branch filter's ``test_epoch_armed_before_staged_ticks_end``.
   * - V13
     - A timebase load while running dropped the running state in the load
       cycle itself and raised it again in the next. The input beat of the
       load cycle was counted by neither run, and tags issued before the load
       were read out for about 70 cycles into the new run, where their
       missing samples counted in ``CNT_UNDERRUN``.
     - medium
     - The old run stops in the cycle after the load, as the specification
       says, and input is accepted through the load. A new run counts
       underruns, clamps and branch saturations only once the tags of the
       run before have passed their stages.
     - Top-level ``test_timebase_load_stop_cycle``, and the control bench's
       reload check.
   * - V14
     - With synchronizers that take a changing bit a cycle late, a read side
       just reset took an acknowledge left over from before its reset as the
       answer to its request, ran for one read cycle and was reset again. The
       write side took that short drop of the read stop flag a cycle late and
       accepted a word while the read side was in reset. The read side then
       took a second stale acknowledge while that word's pointer was still
       crossing, saw the write pointer at zero and restarted, and after the
       word it offered a slot that was never written. The proof
       ``cdc_metastable`` found it at step 37.
     - high
     - The one-bit request and acknowledge gave way to tags. Each side shows
       a stop flag, a 3-bit tag and its echo of the other side's tag, asks
       after a reset or a stop for the code after the echo it sees, keeps its
       flag up until that code is echoed, and runs only while both tags are
       echoed and neither flag is up. A first form that echoed any tag seen
       twice took a tag from a write restart cut short by a second write reset
       as the echo of the new one, and the write side ran and flushed without
       a read reset (``test_cdc_flops`` in the simulator). Echoes therefore
       step only forward through a cycle of six gray codes, and zero, the
       reset tag, is outside it.
     - ``make formal`` (``cdc_metastable`` with the ratio free and its twins
       at 1:1, 1:2 and 2:1, ``cdc_restart`` at 1:1 and its twins at 1:2 and
       2:1, and ``cdc_fifo``). Unit ``wrappers``
       ``test_cdc_late_stop_after_stale_acknowledge`` replays the
       trace with the simulator's jitter forced where the proof took bits
       late, and ``test_cdc_flops`` and the random reset tests run with the
       jitter.
   * - V15
     - After a stop of 20 to 90 cycles, or a timebase load while running, the
       aligner took the upstream window's base from the first row with run,
       which was a row of the old run still in the pipeline. The new run's
       first two upstream frames lay more than 384 ticks past that base and
       were discarded as far future.
     - high
     - The window starts at ``T_START`` from the control unit until the
       run's first readout, and no row is taken for it.
     - Unit ``aligner`` ``test_quick_restart`` and
       ``test_load_while_running``. Top-level
       ``test_quick_restart_adds_upstream`` and
       ``test_timebase_load_adds_upstream``. Chain
       ``test_quick_restart_every_chip`` and
       ``test_timebase_load_while_running``.
   * - V16
     - While an epoch that lowers ``N`` was pending, the early check also
       applied the plain limit in the new mode, which exceeds the epoch form
       of the lead, so beats that the rule accepts were dropped as early.
     - high
     - Across a pending epoch the early check takes the epoch form of the
       lead alone.
     - Unit ``ingest`` ``test_lead_after_epoch_lowering_n`` and
       ``test_lead_across_epoch_all_modes``. Top-level
       ``test_far_beats_mode_3_to_0`` and ``test_far_beats_other_lowerings``.
   * - V17
     - One ALIGN word that failed its form cost the next good frame too when
       frames arrived late in the skew window. The lanes that held ALIGN
       ``n`` popped frame ``n``'s 50 data words one per link cycle before
       they reached ALIGN ``n + 1``, about 47 link cycles late. This is the
       second case of R3.
     - high
     - While searching, a lane skips to its next ALIGN word in one link
       cycle. One word fault delays a later frame by at most
       ``RX_FAULT_LAG``. The search model checks the new rule.
     - Unit ``link_rx`` ``test_lag_*``. Chain ``test_long_cable_align_fault``.
       ``make model`` (receiver search) and ``link_rx_search``.
   * - V18
     - A core reset of one cycle fired ``a_bank_flips_on_landing``, because
       its ``$changed`` compared the bank before the reset with its reset
       value. Other assertions that look back had the same form.
     - low
     - Every assertion that looks back is qualified by the reset over the
       cycles it looks back.
     - Unit ``model_engine`` ``test_one_cycle_reset_after_landing``.
       Top-level ``test_one_edge_core_reset_after_switch``.
   * - V19
     - ``STATUS`` read 0x600 in the first cycle after a core reset with both
       link domains running, because the link reset synchronizer reset to
       "in reset".
     - low
     - The synchronizer resets to 0. Only ``STATUS`` reads it.
     - Top-level ``test_status_after_short_core_resets``.
   * - V20
     - A receive reset of one link cycle could pass between two core edges,
       so the core kept following the event counters as they jumped back to
       0 and counted up to 15 phantom events.
     - medium
     - The receive side keeps its running flag low for three link cycles
       after every reset, longer than two core periods.
     - Unit ``link_rx`` ``test_link_rx_events``. Top-level
       ``test_one_edge_rx_resets_count_nothing``.
   * - V21
     - For the hold after a timebase load the upstream buffer discarded
       nothing, because its window followed the valid bit of the skew
       buffer's output. Far-future frames arriving then filled it.
     - medium
     - The window follows the input tags, from which the skew buffer
       rebuilds its output tick whether or not the row is valid.
     - Unit ``aligner`` ``test_far_future_in_hold``. Top-level
       ``test_far_future_burst_after_load``.
   * - V22
     - The constraints bounded each crossing by the period of the receiving
       clock, 2,778 ps into the core, longer than the 2,560 ps steps of the
       gray buses that the link clocks write.
     - low
     - Each crossing is bounded by the smaller of the two periods.
     - ``make pnr`` of both link units.
   * - V23
     - In the single and head roles, with ``i_rx_clk`` idle from power-up,
       ``STATUS.RX_ALIGNED`` showed the search state that the receive domain
       powered up in (4 of 17 power-ups from random state in the top-level
       bench). A receive clock that stopped while aligned showed the same
       after a core reset.
     - low
     - The core masks the aligned bit with the roles that use the receive
       clock. The other outputs of both link domains were checked and show
       nothing of an idle domain, and two assertions say so.
     - Unit ``link_rx`` ``test_idle_rx_clock_*``, unit ``link_tx``
       ``test_idle_tx_clock_tail``. Top-level ``test_idle_link_clock.py``.
       Chain ``test_idle_link_clocks``.
   * - V24
     - The crossing FIFO's restart bound (``a_restart_bound``, simulation
       only) fired in every core cycle after a core reset when the write
       clock had stopped, because it counted write edges from before the
       reset.
     - low
     - The bound also waits until the write side has seen the last read
       reset.
     - The tests of V23 that stop a receive clock.
   * - V25
     - A stop whose stop cycle was the readout start of frame ``g`` still
       started that readout, because the readout stage's run bit was
       registered before the stop. Frame ``g`` left the upstream queue as a
       match that was never added, instead of being discarded and counted as
       stale.
     - medium
     - The readout start is gated with the running flag of its own cycle.
       Every other stage that the stop rule names was checked and already
       takes the stop in its own cycle.
     - Unit ``aligner`` ``test_stop_at_readout_start``. Top-level
       ``test_stop_boundaries.py``. Chain ``test_stop_at_readout_start``.
       Proof ``aligner_frames`` (``a_readout_running``).
   * - V26
     - A core reset of one edge with rows in the lanes fired
       ``a_idle_zero`` of the beam lane and the adder tree and then
       ``a_empty_sum``. The lane's output register has no reset and loaded
       the last contribution at the reset edge, while the contribution bit
       was already cleared. The same form fired the transmitter's
       ``a_data_never_full`` and ``a_desc_room_at_decision`` after a core
       reset of one or two edges, through a read pointer from before the
       reset, and a receive reset of any length fired the receiver's
       ``a_up_word_held``, whose valid falls a cycle before the flush.
     - low
     - Every assertion of every unit and bound checker was read for a
       register the reset clears met with one it leaves. The lane check
       now reads the contribution bit that forms the output, the tree's
       input and sum checks skip the first cycle after a reset, fullness is
       checked while the crossing runs, and a dropped word must be followed
       by the flush. No synthesized logic changed.
     - Unit ``beam_lane`` ``test_one_edge_resets``, ``link_tx``
       ``test_short_core_resets`` and ``test_one_edge_core_reset_row_sweep``,
       ``link_rx`` ``test_short_rx_resets_*``, and the short-reset tests of
       every other unit bench. Top-level ``test_reset_edges.py``. Chain
       ``test_reset_edges.py``.

Review of the 4-bit input
=========================

The plan of the 4-bit input was reviewed before its design work by a reviewer
who had only the requirements and the plan. Antennas 5 and 21 (pol Y, mode 2)
were traced from the input bits through the shared buffer, filter and window
to the lanes of slots 1 and 3, the table map, the gains and the tail, and the
mapping, the sum and count widths and the link load held.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR9
     - 4-bit branch outputs packed at 10 bits were too coarse and clipped too
       early. A least-squares set over ``0.5*pi`` came out 24 dB above its
       float64 error, and a full-scale 4-bit pattern on a 0.8 pi set reached
       39.6 steps, clipped at 32 where the 8-bit path passes it.
     - high
     - 11-bit halves in units of 1/16 step that saturate at 64 steps, in a
       22-bit field (178-bit window entries). The specification states the
       precision limit of the rounding.
     - Top-level ``test_width4_filter_saturation`` (outputs past 64 steps and
       exactly at -64, with ``CNT_BF_SAT``), ``test_width4_fractional_delay_accuracy``
       and ``test_width4_beam_snr``. Unit ``branch_filter``
       ``test_4bit_saturation`` and ``test_4bit_random_coefficients``.
   * - DR10
     - With antenna 3 at delay 0 and antenna 19 at 255 in mode 1, one
       single-port buffer needed a shared write and two reads at different
       words in every two cycles.
     - medium
     - Each half of a buffer has a RAM of its own, 32 half buffers of 512
       entries, each read once per sample tick.
     - Top-level ``test_width4_halves_at_coarse_extremes`` (delays 0 and 255
       and the reverse at full rate). Unit ``ingest`` ``test_4bit_half_delays``.
   * - DR11
     - The split tap products need a 5 x 18 product beside the 4 x 18 one and
       a second sum tree, which the budget left out.
     - low
     - The budget allows about a fifth more branch-filter area.
     - ``make synth``, branch filter area by unit (see the README).
   * - DR12
     - Power accumulators, flag counters, coarse delays and gains double and
       each window entry gains a flag, which the plan denied.
     - low
     - The budget lists them.
     - ``make synth``, flops by unit (see the README).

Review of spectral-kurtosis flagging
====================================

The plan of the SK flagging was reviewed before its design work by reviewers
who had only the requirements and the plan. They worked quantized noise,
bound changes, epochs on block ends, dead inputs and full-scale inputs
through it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR13
     - With 4-bit input at 2.5 steps RMS, rounding and clipping give
       ``E[P^2] / E[P]^2 = 1.959``, so SK is about 0.959, five standard
       deviations low at ``M = 65536``, and every block of every antenna fell
       below a low bound from Gaussian theory.
     - high
     - Bounds are set around the ``R`` of the quantized input at its level,
       from the capture or from the quantizer. The specification gives the
       expected ``R`` by level and the range over which Gaussian bounds hold
       (8-bit input at 1 to 32 steps RMS).
     - Top-level ``test_sk_noise_rate`` and ``test_sk_noise_rate_width4``
       (false-flag rate against the rate of the bounds, bounds of the 4-bit
       runs set around the quantized ``R``). Model tests of the flag rate at
       one and three standard deviations.
   * - DR14
     - Bounds staged at epochs cost every antenna the epoch's missing reads
       for each tuning step, clearing flags at every epoch put a bad antenna
       back in the beams, and a unit that measured its own flagged samples
       stopped testing them.
     - medium
     - Bounds and floor are written while running and copied with each
       block's sums. Only enable and ``m`` are staged, and only an epoch that
       changes them clears the flags. An untested block keeps its flag, and
       the unit measures the flags before its own OR.
     - Top-level ``test_sk_bounds_written_at_copy`` and its 4-bit twin
       (writes at ``B + SK_COPY_LAG - 1`` and ``B + SK_COPY_LAG``, every packet
       bit-exact), ``test_sk_epochs_stop_and_start`` and its 4-bit twin (a
       flagged antenna kept across a mode change and a stop and start).
   * - DR15
     - A block ending exactly on an epoch was compared after the switch, with
       the new ``m`` and bounds, and its flag landed after the clear.
     - medium
     - ``m``, bounds and floor are copied into the holding stage with the
       sums, and decisions that would land at or after an epoch changing
       ``SK_CTRL`` are dropped.
     - Top-level ``test_sk_epochs_stop_and_start`` (epoch on a block end from
       ``m = 8`` to 9, the decision of that block dropped). Unit ``sk``
       ``test_epochs``.
   * - DR16
     - An antenna sending only zeros has ``S1 = S2 = 0``, both sides of the
       compare are zero, and it stayed in band and kept counting.
     - medium
     - A mean-power floor whose reset value flags an all-zero block.
     - Top-level ``test_sk_faults`` and ``test_sk_width4_faults`` (zeros, a
       stuck value, a tone and bursts, each flagged from its exact tick).
       Unit ``sk`` ``test_floor_edge``.
   * - DR17
     - ``S1`` and ``S2`` were one bit short. An antenna stuck at
       ``(-128, -128)`` at ``m = 16`` wrapped both sums to zero.
     - medium
     - ``S1`` of ``m + 16`` bits and ``S2`` of ``m + 31``, with a 64-bit square
       and an 82-bit product in the comparator.
     - Top-level ``test_sk_full_scale_m16``. Unit ``sk``
       ``test_every_m_at_full_scale``.
