// Spectral-kurtosis flagging
//
// We count blocks of M samples in read ticks from the schedule tag, sum P and
// P^2 of every AP from the raw coarse delay output, and at each block's end
// hand the sums to one shared comparator that tests an AP per cycle. The
// decision lands on a fixed read tick after the block's end and sets or clears
// the per-antenna flags, which the coarse delay ORs into its read stage D. All
// event timing here counts cycles from the block's end tag, which is exact
// because tags advance one tick per cycle for as long as the datapath runs.
module ngp_sk
  import ngp_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  width_e                             i_width,
    input  logic                               i_running,
    input  logic                               i_epoch_pending,
    input  tag_t                               i_tag,
    input  ingest_out_t                        i_data,
    input  sk_ctrl_t                           i_ctrl_active,
    input  sk_ctrl_t                           i_ctrl_shadow,
    input  sk_bounds_t                         i_bounds,
    input  sk_capture_req_t                    i_capture_req,
    output logic            [NUM_ANT_4BIT-1:0] o_flag,
    output sk_report_t                         o_report,
    output sk_capture_t                        o_capture
);

  localparam int ANT_W = $clog2(NUM_ANT_4BIT);
  localparam int INDEX_W = SK_M_LOG2_MAX;
  localparam int WAIT_W = $clog2(SK_START_SAMPLES);
  localparam int SINCE_W = $clog2(SK_DECISION_LAT + 1);
  localparam int COPY_AT = SK_COPY_LAG - INGEST_READ_LAG;
  localparam int PASS_LEN = NUM_SK_AP;
  localparam int PASS_W = $clog2(PASS_LEN);
  localparam int INFO_W = SK_AP_W + ANT_W + 1;

  if (COPY_AT < 1 || COPY_AT + PASS_LEN + 16 > SK_DECISION_LAT) begin : g_timing_check
    $error("the comparator pass does not fit between the copy and the decision");
  end

  // SK_CTRL in force for the tick read
  logic     staged;
  sk_ctrl_t ctrl_now;

  ngp_staged_in_force u_staged (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_epoch_pending(i_epoch_pending),
      .i_staged       (i_tag.staged),
      .i_restart      (i_tag.restart),
      .o_staged       (staged)
  );

  assign ctrl_now = staged ? i_ctrl_shadow : i_ctrl_active;

  // Clearing events
  sk_ctrl_t ctrl_prev_r;
  logic     ctrl_seen_r;
  width_e   width_r;
  logic     clearing;
  logic     width_change;
  logic     kill;

  assign clearing = i_tag.valid && ctrl_seen_r && ctrl_now != ctrl_prev_r;
  assign width_change = i_width != width_r;
  assign kill = !i_running || clearing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_prev_r <= '0;
      ctrl_seen_r <= 1'b0;
      width_r <= WIDTH_8BIT;
    end else begin
      if (i_tag.valid) begin
        ctrl_prev_r <= ctrl_now;
        ctrl_seen_r <= 1'b1;
      end
      width_r <= i_width;
    end
  end

  // Block framing in read ticks
  logic                   sample_tick;
  logic                   live;
  logic                   block_sample;
  logic [    INDEX_W-1:0] index;
  logic [    INDEX_W-1:0] mask;
  logic                   first;
  logic                   last;
  logic                   end_event;
  logic                   waiting_r;
  logic                   in_block_r;
  logic [     WAIT_W-1:0] wait_r;
  logic [    INDEX_W-1:0] index_r;
  logic [    INDEX_W-1:0] mask_r;
  logic                   last_seen_r;
  logic [     TICK_W-1:0] first_tick_r;
  logic                   block_enable_r;
  logic [SK_M_LOG2_W-1:0] block_m_r;

  always_comb begin
    sample_tick = i_tag.valid && (i_tag.tick[2:0] & stride_mask(i_tag.mode)) == '0;
    live = i_tag.valid && i_tag.run && i_running;
    block_sample = sample_tick && live && !i_tag.restart &&
        (in_block_r || waiting_r && wait_r == '0);
    index = in_block_r ? index_r : '0;
    first = block_sample && index == '0;
    mask = first ? INDEX_W'((1 << ctrl_now.m_log2) - 1) : mask_r;
    last = block_sample && index == mask;
    end_event = sample_tick && live && last_seen_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
      in_block_r <= 1'b0;
      wait_r <= '0;
      index_r <= '0;
      mask_r <= '0;
      last_seen_r <= 1'b0;
    end else if (!live) begin
      waiting_r   <= 1'b0;
      in_block_r  <= 1'b0;
      last_seen_r <= 1'b0;
    end else if (sample_tick) begin
      last_seen_r <= last;
      if (i_tag.restart) begin
        waiting_r <= 1'b1;
        in_block_r <= 1'b0;
        wait_r <= WAIT_W'(SK_START_SAMPLES - 1);
      end else if (block_sample) begin
        waiting_r <= 1'b0;
        in_block_r <= 1'b1;
        index_r <= last ? '0 : index + 1'b1;
        mask_r <= mask;
      end else if (waiting_r) begin
        wait_r <= wait_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (first) begin
      first_tick_r <= i_tag.tick;
      block_enable_r <= ctrl_now.enable;
      block_m_r <= ctrl_now.m_log2;
    end
  end

  // Block markers meet the data they mark
  logic [INGEST_LAT-1:0] sample_delay_r;
  logic [INGEST_LAT-1:0] first_delay_r;
  logic [INGEST_LAT-1:0] last_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_delay_r <= '0;
      first_delay_r  <= '0;
      last_delay_r   <= '0;
    end else begin
      sample_delay_r <= {sample_delay_r[INGEST_LAT-2:0], block_sample};
      first_delay_r  <= {first_delay_r[INGEST_LAT-2:0], first};
      last_delay_r   <= {last_delay_r[INGEST_LAT-2:0], last};
    end
  end

  // Sums and holding stage
  logic [     SK_S1_W-1:0] head_s1  [2];
  logic [     SK_S2_W-1:0] head_s2  [2];
  logic [NUM_ANT_4BIT-1:0] untested;
  logic [             1:0] shift;
  logic                    held;

  ngp_sk_accumulate u_accumulate (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_width   (width_r),
      .i_data    (i_data),
      .i_sample  (sample_delay_r[INGEST_LAT-1]),
      .i_first   (first_delay_r[INGEST_LAT-1]),
      .i_last    (last_delay_r[INGEST_LAT-1]),
      .i_shift   (shift),
      .o_head_s1 (head_s1),
      .o_head_s2 (head_s2),
      .o_untested(untested),
      .o_held    (held)
  );

  // Decision schedule from the block's end tag
  logic                   counting_r;
  logic [    SINCE_W-1:0] since_end_r;
  logic                   pending_r;
  logic                   copy;
  logic                   land;
  logic [     TICK_W-1:0] hold_tick_r;
  logic                   hold_enable_r;
  logic [SK_M_LOG2_W-1:0] hold_m_r;

  assign copy = counting_r && since_end_r == SINCE_W'(COPY_AT);
  assign land = counting_r && since_end_r == SINCE_W'(SK_DECISION_LAT) && pending_r && !kill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counting_r  <= 1'b0;
      since_end_r <= '0;
      pending_r   <= 1'b0;
    end else begin
      if (end_event) begin
        counting_r  <= 1'b1;
        since_end_r <= SINCE_W'(1);
      end else if (counting_r && since_end_r != SINCE_W'(SK_DECISION_LAT)) begin
        since_end_r <= since_end_r + 1'b1;
      end

      if (end_event) begin
        pending_r <= !kill;
      end else if (kill || land) begin
        pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (end_event) begin
      hold_tick_r <= first_tick_r;
      hold_enable_r <= block_enable_r;
      hold_m_r <= block_m_r;
    end
  end

  // Bounds and floor of the block, copied at TB = B + SK_COPY_LAG
  logic [SK_BOUND_W-1:0] r_low_r;
  logic [SK_BOUND_W-1:0] r_high_r;
  logic [   SK_S1_W-1:0] floor_scaled_r;

  always_ff @(posedge i_clk) begin
    if (copy) begin
      r_low_r <= i_bounds.r_low;
      r_high_r <= i_bounds.r_high;
      floor_scaled_r <= SK_S1_W'(i_bounds.floor) << hold_m_r;
    end
  end

  // Comparator pass over the holding chains, chain 0 first
  logic               pass_r;
  logic [ PASS_W-1:0] pass_index_r;
  logic               chain;
  logic [  ANT_W-2:0] pass_antenna_low;
  logic               pass_half;
  logic               in_use;
  logic [  ANT_W-1:0] pass_antenna;
  logic [SK_AP_W-1:0] pass_ap;
  logic               pass_tested;

  always_comb begin
    chain = pass_index_r[PASS_W-1];
    pass_half = pass_index_r[0];
    pass_antenna_low = pass_index_r[PASS_W-2:1];
    in_use = width_r == WIDTH_4BIT || !chain;
    if (width_r == WIDTH_4BIT) begin
      pass_antenna = {pass_half, pass_antenna_low};
      pass_ap = {pass_half, pass_antenna_low, chain};
    end else begin
      pass_antenna = {1'b0, pass_antenna_low};
      pass_ap = {chain, pass_index_r[PASS_W-2:0]};
    end
    pass_tested = in_use && hold_enable_r && !untested[pass_antenna];
    shift = {pass_r && chain, pass_r && !chain};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= 1'b0;
      pass_index_r <= '0;
    end else if (copy) begin
      pass_r <= 1'b1;
      pass_index_r <= '0;
    end else if (pass_r) begin
      pass_r <= pass_index_r != PASS_W'(PASS_LEN - 1);
      pass_index_r <= pass_index_r + 1'b1;
    end
  end

  logic              result_valid;
  logic [INFO_W-1:0] result_info;
  logic              result_low;
  logic              result_high;
  logic              result_floor;
  logic              compare_busy;

  ngp_sk_compare #(
      .INFO_W(INFO_W)
  ) u_compare (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (pass_r && in_use),
      .i_info        ({pass_ap, pass_antenna, pass_tested}),
      .i_s1          (head_s1[chain]),
      .i_s2          (head_s2[chain]),
      .i_m_log2      (hold_m_r),
      .i_r_low       (r_low_r),
      .i_r_high      (r_high_r),
      .i_floor_scaled(floor_scaled_r),
      .o_valid       (result_valid),
      .o_info        (result_info),
      .o_low         (result_low),
      .o_high        (result_high),
      .o_floor       (result_floor),
      .o_busy        (compare_busy)
  );

  // Per-antenna decision
  logic [     SK_AP_W-1:0] result_ap;
  logic [       ANT_W-1:0] result_antenna;
  logic                    result_tested;
  logic [NUM_ANT_4BIT-1:0] decision_tested_r;
  logic [NUM_ANT_4BIT-1:0] decision_out_r;

  assign {result_ap, result_antenna, result_tested} = result_info;

  always_ff @(posedge i_clk) begin
    if (copy) begin
      decision_tested_r <= '0;
      decision_out_r <= '0;
    end else if (result_valid) begin
      decision_tested_r[result_antenna] <= result_tested;
      decision_out_r[result_antenna] <= decision_out_r[result_antenna] ||
          result_tested && (result_low || result_high || result_floor);
    end
  end

  // Flags, applied at the coarse delay's read stage D
  logic [NUM_ANT_4BIT-1:0] flags_r;
  logic [NUM_ANT_4BIT-1:0] flags_c_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
      flags_c_r <= '0;
      o_flag <= '0;
    end else begin
      if (clearing || width_change) begin
        flags_r <= '0;
      end else if (land) begin
        flags_r <= flags_r & ~decision_tested_r | decision_tested_r & decision_out_r;
      end
      flags_c_r <= flags_r;
      o_flag <= flags_c_r;
    end
  end

  // Report, in step with the flags
  logic [1:0] land_r;
  logic report_r;
  logic [NUM_ANT_4BIT-1:0] out_of_band_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r <= '0;
      report_r <= 1'b0;
      out_of_band_r <= '0;
    end else begin
      land_r <= {land_r[0], land};
      report_r <= land_r[1];
      out_of_band_r <= land_r[1] ? decision_tested_r & decision_out_r : '0;
    end
  end

  assign o_report.report = report_r;
  assign o_report.out_of_band = out_of_band_r;
  assign o_report.flagged = o_flag;

  // Capture
  // A block is taken in the first cycle of its pass by an arm that came up to
  // its copy, and an arm strobe after the copy cancels it, the one in the
  // cycle of the done strobe too. That strobe is ANDed straight into done, so
  // that the control unit never sees a capture completed by an arm that came
  // after it was taken. The selected AP changes only with a strobe, which
  // cancels, so the pass matches the sums and outcome against it directly.
  logic                      armed_r;
  logic        [SK_AP_W-1:0] select_r;
  logic        [ TICK_W-1:0] select_tick_r;
  logic                      candidate_r;
  logic                      done_r;
  logic        [SK_S1_W-1:0] capture_s1_r;
  logic        [SK_S2_W-1:0] capture_s2_r;
  sk_outcome_t               capture_outcome_r;
  logic        [ TICK_W-1:0] capture_tick_r;

  always_comb begin
    o_capture.done = done_r && !i_capture_req.arm;
    o_capture.outcome = capture_outcome_r;
    o_capture.s1 = capture_s1_r;
    o_capture.s2 = capture_s2_r;
    o_capture.block_tick = capture_tick_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      select_r <= '0;
      select_tick_r <= '0;
      candidate_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      if (i_capture_req.arm) begin
        armed_r <= 1'b1;
        select_r <= i_capture_req.ap;
        select_tick_r <= i_capture_req.tick;
      end else if (o_capture.done) begin
        armed_r <= 1'b0;
      end

      if (pass_r && pass_index_r == '0) begin
        candidate_r <= armed_r && hold_tick_r >= select_tick_r && !i_capture_req.arm;
      end else if (i_capture_req.arm) begin
        candidate_r <= 1'b0;
      end

      done_r <= land_r[1] && candidate_r && !i_capture_req.arm;
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy) begin
      capture_s1_r   <= '0;
      capture_s2_r   <= '0;
      capture_tick_r <= hold_tick_r;
    end else if (pass_r && in_use && pass_ap == select_r) begin
      capture_s1_r <= head_s1[chain];
      capture_s2_r <= head_s2[chain];
    end

    if (copy) begin
      capture_outcome_r <= '0;
    end else if (result_valid && result_ap == select_r) begin
      capture_outcome_r.tested <= result_tested;
      capture_outcome_r.low <= result_tested && result_low;
      capture_outcome_r.high <= result_tested && result_high;
      capture_outcome_r.floor <= result_tested && result_floor;
    end
  end

  function automatic logic [2:0] stride_mask(input logic [MODE_W-1:0] mode);
    return 3'((4'd1 << mode) - 1'b1);
  endfunction

  // Assertions
`ifndef SYNTHESIS
  logic [TICK_W-1:0] end_tick_r;

  always_ff @(posedge i_clk) begin
    if (end_event) begin
      end_tick_r <= i_tag.tick;
    end
  end

  a_decision_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      land |-> sample_tick && i_tag.tick == end_tick_r + TICK_W'(SK_DECISION_LAT))
  else $error("SK decision lands off its read tick");

  a_compare_done_before_next_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_event |-> !pass_r && !compare_busy)
  else $error("SK comparator still busy when the next block ends");

  a_decision_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land |-> !pass_r && !compare_busy)
  else $error("SK decision lands before the comparator has finished");

  a_flags_change_at_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      flags_r
  ) |-> $past(
      land || clearing || width_change
  ))
  else $error("SK flags changed outside a decision, clearing epoch or width change");

  logic held_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || copy) begin
      held_seen_r <= 1'b0;
    end else if (held) begin
      held_seen_r <= 1'b1;
    end
  end

  a_sums_held_before_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy && pending_r |-> held_seen_r)
  else $error("SK sums reached the holding stage after the copy");

  a_block_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      first |-> ctrl_now.m_log2 >= SK_M_LOG2_W'(SK_M_LOG2_MIN) &&
      ctrl_now.m_log2 <= SK_M_LOG2_W'(SK_M_LOG2_MAX))
  else $error("SK block size out of range");

  a_markers_on_samples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sample_delay_r[INGEST_LAT-1] |-> i_data.strobe)
  else $error("SK block marker off the sample strobe");
`endif

endmodule
