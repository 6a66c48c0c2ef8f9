// Input stream checks and stamping
//
// Every beat is registered, then stamped from its frame's timestamp and
// stride, then checked against the timebase value of the cycle in which it
// was accepted. The 64-bit adds each get a stage of their own, and the checks
// read only the sign and the low bits of the differences they leave.
// A beat that passes every check leaves with its buffer index and stamp tag.
module ngp_ingest_write
  import ngp_pkg::*;
#(
    parameter int INDEX_W = 9,
    parameter int STAMP_TAG_W = 30,
    parameter int STAMP_TAG_LSB = 3
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_in_tvalid,
    input  logic   [      AXIS_W-1:0] i_in_tdata,
    input  logic   [     TUSER_W-1:0] i_in_tuser,
    input  logic                      i_in_tlast,
    input  width_e                    i_width,
    input  logic   [      TICK_W-1:0] i_tb,
    input  logic                      i_accept,
    input  logic                      i_epoch_pending,
    input  logic   [      TICK_W-1:0] i_epoch_tick,
    input  logic   [      MODE_W-1:0] i_mode_active,
    input  logic   [      MODE_W-1:0] i_mode_shadow,
    input  logic   [     INDEX_W-1:0] i_offset_active,
    input  logic   [     INDEX_W-1:0] i_offset_shadow,
    output logic                      o_wr_valid,
    output width_e                    o_wr_width,
    output logic   [     INDEX_W-1:0] o_wr_index,
    output logic   [ STAMP_TAG_W-1:0] o_wr_stamp_tag,
    output logic   [NUM_ANT_4BIT-1:0] o_wr_flag,
    output logic   [      AXIS_W-1:0] o_wr_data,
    output logic                      o_in_late,
    output logic                      o_in_early,
    output logic                      o_in_ts
);

  localparam int TS_LSB = 0;
  localparam int FLAG_LSB = TICK_W;
  localparam int NUM_MODE = 1 << MODE_W;
  localparam int MAX_STRIDE = 1 << (NUM_MODE - 1);
  localparam int STRIDE_W = $clog2(MAX_STRIDE) + 1;
  localparam int LEAD_SHIFT = $clog2(MAX_LEAD_SAMPLES);
  localparam int GAP_W = 12;
  localparam int HALF_W = TICK_W / 2;
  localparam int STAMP_LOW_W = STAMP_TAG_LSB + STAMP_TAG_W;
  localparam int LEAD_LOW_W = LEAD_SHIFT + MODE_W + 1;

  if (STAMP_LOW_W < INDEX_W + NUM_MODE - 1) begin : g_stamp_check
    $error("the stamp bits kept for the last stage do not cover the buffer index");
  end

  // Frame tracking at the port
  logic in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (i_in_tvalid) begin
      in_frame_r <= !i_in_tlast;
    end
  end

  // Stage 0, the beat as accepted
  logic                      s0_valid_r;
  logic                      s0_first_r;
  logic   [      TICK_W-1:0] s0_ts_r;
  width_e                    s0_width_r;
  logic   [NUM_ANT_4BIT-1:0] s0_flag_r;
  logic   [      AXIS_W-1:0] s0_data_r;
  logic   [      TICK_W-1:0] s0_tb_r;
  logic                      s0_accept_r;
  logic                      s0_pending_r;
  logic   [      TICK_W-1:0] s0_epoch_r;
  logic   [      MODE_W-1:0] s0_mode_active_r;
  logic   [      MODE_W-1:0] s0_mode_shadow_r;
  logic   [     INDEX_W-1:0] s0_offset_active_r;
  logic   [     INDEX_W-1:0] s0_offset_shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r   <= 1'b0;
      s0_first_r   <= 1'b0;
      s0_accept_r  <= 1'b0;
      s0_pending_r <= 1'b0;
    end else begin
      s0_valid_r   <= i_in_tvalid;
      s0_first_r   <= !in_frame_r;
      s0_accept_r  <= i_accept;
      s0_pending_r <= i_epoch_pending;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_ts_r <= i_in_tuser[TS_LSB+:TICK_W];
    s0_width_r <= i_width;
    s0_flag_r[NUM_ANT-1:0] <= i_in_tuser[FLAG_LSB+:NUM_ANT];
    s0_flag_r[NUM_ANT_4BIT-1:NUM_ANT] <=
        (i_width == WIDTH_4BIT) ? i_in_tuser[FLAG_LSB+NUM_ANT+:NUM_ANT] : '0;
    s0_data_r <= i_in_tdata;
    s0_tb_r <= i_tb;
    s0_epoch_r <= i_epoch_tick;
    s0_mode_active_r <= i_mode_active;
    s0_mode_shadow_r <= i_mode_shadow;
    s0_offset_active_r <= i_offset_active;
    s0_offset_shadow_r <= i_offset_shadow;
  end

  // Stage 1, frame stride from the timestamp against the pending epoch, and
  // the beat stamp
  logic   [      TICK_W-1:0] frame_ts_r;
  logic   [      MODE_W-1:0] frame_mode_r;
  logic   [    STRIDE_W-1:0] frame_stride_r;
  logic                      frame_bad_r;
  logic   [      TICK_W-1:0] stamp_r;
  logic   [      TICK_W-1:0] s1_stamp;
  logic   [      TICK_W-1:0] s1_frame_ts;
  logic                      s1_ts_at_epoch;
  logic   [      MODE_W-1:0] s1_first_mode;
  logic                      s1_first_bad;
  logic   [      MODE_W-1:0] s1_mode;
  logic                      s1_bad;

  logic                      s1_valid_r;
  logic   [      TICK_W-1:0] s1_stamp_r;
  logic   [      MODE_W-1:0] s1_mode_r;
  logic                      s1_bad_r;
  logic                      s1_ts_before_epoch_r;
  width_e                    s1_width_r;
  logic   [NUM_ANT_4BIT-1:0] s1_flag_r;
  logic   [      AXIS_W-1:0] s1_data_r;
  logic   [      TICK_W-1:0] s1_tb_r;
  logic                      s1_accept_r;
  logic                      s1_pending_r;
  logic   [      TICK_W-1:0] s1_epoch_r;
  logic   [     INDEX_W-1:0] s1_offset_active_r;
  logic   [     INDEX_W-1:0] s1_offset_shadow_r;
  logic   [        HALF_W:0] s1_epoch_gap_low_r;
  logic   [      HALF_W-1:0] s1_epoch_high_r;
  logic   [      HALF_W-1:0] s1_tb_high_r;
  logic   [      MODE_W-1:0] s1_mode_old_r;

  always_comb begin
    s1_frame_ts = s0_first_r ? s0_ts_r : frame_ts_r;
    s1_ts_at_epoch = s1_frame_ts >= s0_epoch_r;
    s1_first_mode = (s0_pending_r && s1_ts_at_epoch) ? s0_mode_shadow_r : s0_mode_active_r;
    s1_first_bad = |(s0_ts_r[STRIDE_W-2:0] & stride_mask(s1_first_mode));
    s1_mode = s0_first_r ? s1_first_mode : frame_mode_r;
    s1_bad = s0_first_r ? s1_first_bad : frame_bad_r;
    s1_stamp = s0_first_r ? s0_ts_r : stamp_r + TICK_W'(frame_stride_r);
  end

  // The stride is kept decoded, so that the stamp add sees a register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_mode_r   <= '0;
      frame_stride_r <= STRIDE_W'(1);
      frame_bad_r    <= 1'b0;
    end else if (s0_valid_r && s0_first_r) begin
      frame_mode_r   <= s1_first_mode;
      frame_stride_r <= stride(s1_first_mode);
      frame_bad_r    <= s1_first_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid_r && s0_first_r) begin
      frame_ts_r <= s0_ts_r;
    end
    if (s0_valid_r) begin
      stamp_r <= s1_stamp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_mode_r <= '0;
      s1_bad_r <= 1'b0;
      s1_ts_before_epoch_r <= 1'b0;
      s1_accept_r <= 1'b0;
      s1_pending_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
      s1_mode_r <= s1_mode;
      s1_bad_r <= s1_bad;
      s1_ts_before_epoch_r <= s0_pending_r && !s1_ts_at_epoch;
      s1_accept_r <= s0_accept_r;
      s1_pending_r <= s0_pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_stamp_r <= s1_stamp;
    s1_width_r <= s0_width_r;
    s1_flag_r <= s0_flag_r;
    s1_data_r <= s0_data_r;
    s1_tb_r <= s0_tb_r;
    s1_epoch_r <= s0_epoch_r;
    s1_offset_active_r <= s0_offset_active_r;
    s1_offset_shadow_r <= s0_offset_shadow_r;
    s1_epoch_gap_low_r <= {1'b0, s0_epoch_r[HALF_W-1:0]} - {1'b0, s0_tb_r[HALF_W-1:0]};
    s1_epoch_high_r <= s0_epoch_r[TICK_W-1:HALF_W];
    s1_tb_high_r <= s0_tb_r[TICK_W-1:HALF_W];
    s1_mode_old_r <= s0_mode_active_r;
  end

  // Stage 2, the stamp against the timebase and the epoch
  logic   [               TICK_W:0] s2_lead;
  logic   [               TICK_W:0] s2_past_epoch;
  logic                             s2_limit_wraps;

  logic                             s2_valid_r;
  logic   [        STAMP_LOW_W-1:0] s2_stamp_r;
  logic                             s2_late_r;
  logic   [    TICK_W-1:LEAD_LOW_W] s2_lead_high_r;
  logic                             s2_limit_wraps_r;
  logic   [LEAD_LOW_W-1:LEAD_SHIFT] s2_lead_low_r;
  logic                             s2_at_epoch_r;
  logic   [              GAP_W-1:0] s2_past_epoch_r;
  logic   [             MODE_W-1:0] s2_mode_r;
  logic                             s2_bad_r;
  logic                             s2_ts_before_epoch_r;
  width_e                           s2_width_r;
  logic   [       NUM_ANT_4BIT-1:0] s2_flag_r;
  logic   [             AXIS_W-1:0] s2_data_r;
  logic                             s2_accept_r;
  logic                             s2_pending_r;
  logic   [            INDEX_W-1:0] s2_offset_active_r;
  logic   [            INDEX_W-1:0] s2_offset_shadow_r;
  logic   [              GAP_W-1:0] s2_old_entries;
  logic   [              GAP_W-1:0] s2_old_entries_r;
  logic                             s2_epoch_ahead_r;
  logic   [             HALF_W-1:0] s2_gap_high;
  logic                             s2_gap_far;
  logic                             s2_gap_zero;

  always_comb begin
    // The checks need only the borrow of each difference, whether the lead
    // reaches 256 N, and the low bits past the epoch. The limit T + 256 N
    // wraps past 2^64 when T is within 256 N of it, and then every stamp
    // that is not late counts as early, as a 64-bit compare with the limit
    // would have it.
    s2_lead = {1'b0, s1_stamp_r} - {1'b0, s1_tb_r};
    s2_past_epoch = {1'b0, s1_stamp_r} - {1'b0, s1_epoch_r};
    s2_limit_wraps = &s1_tb_r[TICK_W-1:LEAD_LOW_W] &&
        (~s1_tb_r[LEAD_LOW_W-1:LEAD_SHIFT] >> s1_mode_r) == '0;

    // Before a pending epoch the lead counts old-mode entries up to the
    // epoch, rounded up. A gap of 4,096 ticks or more is past any limit, so
    // we saturate. The gap is taken in two halves, the borrow one stage apart.
    s2_gap_high = s1_epoch_high_r - s1_tb_high_r - HALF_W'(s1_epoch_gap_low_r[HALF_W]);
    s2_gap_far = s2_gap_high != '0 || s1_epoch_gap_low_r[HALF_W-1:GAP_W] != '0;
    s2_gap_zero = s2_gap_high == '0 && s1_epoch_gap_low_r[HALF_W-1:0] == '0;
    if (s2_gap_far) begin
      s2_old_entries = '1;
    end else begin
      s2_old_entries = (s1_epoch_gap_low_r[GAP_W-1:0] + GAP_W'(stride(s1_mode_old_r)) - 1'b1) >>
          s1_mode_old_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_mode_r <= '0;
      s2_bad_r <= 1'b0;
      s2_ts_before_epoch_r <= 1'b0;
      s2_accept_r <= 1'b0;
      s2_pending_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_mode_r <= s1_mode_r;
      s2_bad_r <= s1_bad_r;
      s2_ts_before_epoch_r <= s1_ts_before_epoch_r;
      s2_accept_r <= s1_accept_r;
      s2_pending_r <= s1_pending_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_stamp_r <= s1_stamp_r[STAMP_LOW_W-1:0];
    s2_late_r <= s2_lead[TICK_W];
    s2_lead_high_r <= s2_lead[TICK_W-1:LEAD_LOW_W];
    s2_limit_wraps_r <= s2_limit_wraps;
    s2_lead_low_r <= s2_lead[LEAD_LOW_W-1:LEAD_SHIFT];
    s2_at_epoch_r <= !s2_past_epoch[TICK_W];
    s2_past_epoch_r <= s2_past_epoch[GAP_W-1:0];
    s2_width_r <= s1_width_r;
    s2_flag_r <= s1_flag_r;
    s2_data_r <= s1_data_r;
    s2_offset_active_r <= s1_offset_active_r;
    s2_offset_shadow_r <= s1_offset_shadow_r;
    s2_old_entries_r <= s2_old_entries;
    s2_epoch_ahead_r <= s1_pending_r && !s2_gap_high[HALF_W-1] && !s2_gap_zero;
  end

  // Stage 3, checks in order and the buffer index
  logic               s3_late;
  logic               s3_early;
  logic [  GAP_W-1:0] s3_new_entries;
  logic [    GAP_W:0] s3_entries;
  logic               s3_at_epoch;
  logic               s3_ts_error;
  logic               s3_late_error;
  logic               s3_early_error;
  logic               s3_write;
  logic [INDEX_W-1:0] s3_offset;
  logic [INDEX_W-1:0] s3_index;

  always_comb begin
    s3_late = s2_late_r;
    s3_at_epoch = s2_at_epoch_r;

    // Across a pending epoch the lead is ceil((E - T) / N_old) + (s_k - E) / N_new,
    // which is never less than (s_k - T) / 8. A beat 2,048 ticks or more
    // ahead is early for every pair of modes, and below that both terms fit
    // in GAP_W bits. The plain limit in the new mode must not be ORed in here,
    // because it exceeds this lead whenever the epoch lowers N.
    s3_new_entries = s2_past_epoch_r >> s2_mode_r;
    s3_entries = {1'b0, s2_old_entries_r} + {1'b0, s3_new_entries};
    if (s2_epoch_ahead_r && s3_at_epoch) begin
      s3_early = s2_lead_high_r != '0 || s3_entries >= (GAP_W + 1)'(MAX_LEAD_SAMPLES);
    end else begin
      s3_early = s2_limit_wraps_r || s2_lead_high_r != '0 || (s2_lead_low_r >> s2_mode_r) != '0;
    end

    s3_ts_error = s2_bad_r || (s2_ts_before_epoch_r && s3_at_epoch);
    s3_late_error = !s3_ts_error && s3_late;
    s3_early_error = !s3_ts_error && !s3_late && s3_early;
    s3_write = !s3_ts_error && !s3_late && !s3_early;

    // A written beat at or after the pending epoch belongs to a frame of the
    // new mode, because straddling beats were dropped above.
    s3_offset = (s2_pending_r && s3_at_epoch) ? s2_offset_shadow_r : s2_offset_active_r;
    s3_index = INDEX_W'(s2_stamp_r >> s2_mode_r) + s3_offset;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_valid <= 1'b0;
      o_in_ts <= 1'b0;
      o_in_late <= 1'b0;
      o_in_early <= 1'b0;
    end else begin
      o_wr_valid <= s2_valid_r && s2_accept_r && s3_write;
      o_in_ts <= s2_valid_r && s2_accept_r && s3_ts_error;
      o_in_late <= s2_valid_r && s2_accept_r && s3_late_error;
      o_in_early <= s2_valid_r && s2_accept_r && s3_early_error;
    end
  end

  always_ff @(posedge i_clk) begin
    o_wr_index <= s3_index;
    o_wr_stamp_tag <= s2_stamp_r[STAMP_TAG_LSB+:STAMP_TAG_W];
    o_wr_width <= s2_width_r;
    o_wr_flag <= s2_flag_r;
    o_wr_data <= s2_data_r;
  end

  function automatic logic [STRIDE_W-1:0] stride(input logic [MODE_W-1:0] mode);
    return STRIDE_W'(1) << mode;
  endfunction

  function automatic logic [STRIDE_W-2:0] stride_mask(input logic [MODE_W-1:0] mode);
    return (STRIDE_W - 1)'(stride(mode) - 1);
  endfunction

  // Assertions
  a_one_event_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_wr_valid, o_in_ts, o_in_late, o_in_early}
  ))
  else $error("a beat was classified twice");

  a_every_accepted_beat_classified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_accept_r |=> o_wr_valid || o_in_ts || o_in_late || o_in_early)
  else $error("an accepted beat was neither written nor counted");

  a_discarded_beat_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s2_valid_r && s2_accept_r) |=> !(o_wr_valid || o_in_ts || o_in_late || o_in_early))
  else $error("an event without an accepted beat");

  a_epoch_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_epoch_pending |-> i_epoch_tick[$clog2(
      EPOCH_ALIGN
  )-1:0] == '0)
  else $error("pending epoch is not a multiple of EPOCH_ALIGN");

endmodule
