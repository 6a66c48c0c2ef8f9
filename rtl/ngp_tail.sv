// Tail output: requantizes aligned rows and sends each frame as a beam
// packet on the output stream.
//
// Each sum is scaled, rounded and saturated to 8 bits in four stages, with
// the scale of its beam and polarization picked by the tag. With 4-bit input
// the first stage also adds the sums of slots s and s + 2 into a 25-bit sum,
// so a row gives four samples instead of eight. The scale product is taken by
// the two bytes of the multiplier, and the halves are added with the rounding
// offset. Rows are packed four to a beat (eight with 4-bit input) into the
// packet's slot in the output FIFO. The slot is taken when the first row
// arrives, or the packet is dropped whole, and the two header beats are
// written last because they carry the frame's count sums.
module ngp_tail
  import ngp_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_enable_out,
    input  logic        [           3:0]       i_position,
    input  width_e                             i_width,
    input  tag_t                               i_row_tag,
    input  row_t                               i_row,
    input  frame_info_t                        i_frame,
    input  logic        [2*NUM_BEAM-1:0][20:0] i_scale_active,
    input  logic        [2*NUM_BEAM-1:0][20:0] i_scale_shadow,
    input  logic                               i_epoch_pending,
    input  logic        [    TICK_W-1:0]       i_epoch_tick,
    output logic                               o_epoch_passed,

    // Beam packet stream
    output logic              o_out_tvalid,
    input  logic              i_out_tready,
    output logic [AXIS_W-1:0] o_out_tdata,
    output logic              o_out_tlast,

    // Counters and events
    output logic [2*NUM_BEAM-1:0][COUNTER_W-1:0] o_sat_cnt,
    output logic                                 o_pkt_drop,
    output logic                                 o_pkt_sent
);

  localparam int CONTEXT_W = $clog2(NUM_CTX);
  localparam int PRODUCT_W = TAIL_SUM_W + SCALE_MULT_W;
  localparam int ROUNDED_W = PRODUCT_W + 1;
  localparam int MULT_LOW_W = SCALE_MULT_W / 2;
  localparam int MULT_HIGH_W = SCALE_MULT_W - MULT_LOW_W;
  localparam int PARTIAL_HIGH_W = TAIL_SUM_W + MULT_HIGH_W + 1;
  localparam int PARTIAL_LOW_W = TAIL_SUM_W + MULT_LOW_W + 1;
  localparam int SLOT_W = $clog2(OUT_FIFO_PACKETS);
  localparam int BEAT_W = $clog2(PKT_BEATS);
  localparam int HEADER_BEATS = 2;
  localparam int ROW_OUT_W = NUM_ELEM * 2 * OUT_SAMPLE_W;
  localparam int HALF_ELEM = NUM_ELEM / 2;
  localparam int HALF_ROW_OUT_W = ROW_OUT_W / 2;
  localparam int SAT_COUNTERS = 2 * NUM_BEAM;
  localparam int SAT_COUNTERS_4BIT = 2 * NUM_BEAM_4BIT;
  localparam int EPOCH_LOOKAHEAD = 3;
  localparam int EPOCH_AGE_MIN = 128;
  localparam int EPOCH_AGE_W = $clog2(EPOCH_AGE_MIN + 1);

  typedef struct packed {
    logic [SCALE_SHIFT_W-1:0] shift;
    logic [SCALE_MULT_W-1:0]  mult;
  } scale_t;

  typedef struct packed {
    logic signed [OUT_SAMPLE_W-1:0] im;
    logic signed [OUT_SAMPLE_W-1:0] re;
  } sample_out_t;

  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  typedef struct packed {
    logic signed [TAIL_SUM_W-1:0] im;
    logic signed [TAIL_SUM_W-1:0] re;
  } tail_sum_t;

  typedef struct packed {
    logic signed [PARTIAL_HIGH_W-1:0] high;
    logic signed [PARTIAL_LOW_W-1:0]  low;
  } partial_t;

  // value * mult as value * mult_high * 2^8 + value * mult_low
  function automatic partial_t scale_partial(logic signed [TAIL_SUM_W-1:0] value,
                                             logic [SCALE_MULT_W-1:0] mult);
    partial_t partial;
    partial.high = value * $signed({1'b0, mult[SCALE_MULT_W-1:MULT_LOW_W]});
    partial.low  = value * $signed({1'b0, mult[MULT_LOW_W-1:0]});
    return partial;
  endfunction

  function automatic logic signed [TAIL_SUM_W-1:0] extend(logic signed [SUM_W-1:0] value);
    return {value[SUM_W-1], value};
  endfunction

  function automatic rounded_t round_offset(logic [SCALE_SHIFT_W-1:0] shift);
    return shift == '0 ? '0 : rounded_t'(1) << (shift - 1'b1);
  endfunction

  // Stage 1: scale select
  tag_t                                                           tag1_r;
  logic                                                           live1_r;
  width_e                                                         width1_r;
  tail_sum_t   [              NUM_ELEM-1:0]                       row1_r;
  tail_sum_t   [              NUM_ELEM-1:0]                       row_sum;
  scale_t      [              NUM_ELEM-1:0]                       scale1_r;
  logic        [             CONTEXT_W-1:0]                       context1_r;
  logic        [             CONTEXT_W-1:0]                       beam_context;

  // Stage 2: products
  tag_t                                                           tag2_r;
  logic                                                           live2_r;
  width_e                                                         width2_r;
  logic        [             CONTEXT_W-1:0]                       context2_r;
  partial_t    [              NUM_ELEM-1:0][                 1:0] partial2_r;
  logic        [              NUM_ELEM-1:0][   SCALE_SHIFT_W-1:0] shift2_r;
  rounded_t    [              NUM_ELEM-1:0]                       offset2_r;

  // Stage 3: rounding offset
  tag_t                                                           tag3_r;
  logic                                                           live3_r;
  width_e                                                         width3_r;
  logic        [             CONTEXT_W-1:0]                       context3_r;
  rounded_t    [              NUM_ELEM-1:0][                 1:0] rounded3_r;
  logic        [              NUM_ELEM-1:0][   SCALE_SHIFT_W-1:0] shift3_r;

  // Stage 4: shift and saturate
  tag_t                                                           tag4_r;
  logic                                                           live4_r;
  width_e                                                         width4_r;
  logic        [             CONTEXT_W-1:0]                       context4_r;
  sample_out_t [              NUM_ELEM-1:0]                       sample4_r;
  logic        [              NUM_ELEM-1:0]                       saturated4_r;
  sample_out_t [              NUM_ELEM-1:0]                       sample;
  logic        [              NUM_ELEM-1:0]                       saturated;

  // Epoch
  logic        [                TICK_W-1:0]                       epoch_early_r;
  logic        [           EPOCH_AGE_W-1:0]                       epoch_age_r;
  logic                                                           epoch_aged;
  logic                                                           epoch_reached_r;
  logic                                                           epoch_armed_r;
  logic                                                           epoch_passed_r;
  logic                                                           epoch_seen_r;
  logic                                                           epoch_pass;

  // Saturation counters
  logic        [          SAT_COUNTERS-1:0][       COUNTER_W-1:0] sat_cnt_r;
  logic        [          SAT_COUNTERS-1:0]                       sat_hit;

  // Packet writer
  frame_info_t                                                    frame_r;
  logic        [         NUM_BEAM_4BIT-1:0][COUNT_SUM_4BIT_W-1:0] count_sum_4bit_r;
  logic        [                       5:0]                       row_index;
  logic                                                           row_start;
  logic                                                           writing_r;
  logic        [                       5:0]                       next_row_r;
  logic                                                           beat_full;
  logic        [                BEAT_W-1:0]                       beat_index;
  logic        [                SLOT_W-1:0]                       packet_slot_r;
  logic        [                TICK_W-1:0]                       packet_tick_r;
  logic        [                MODE_W-1:0]                       packet_mode_r;
  logic        [                       3:0]                       packet_position_r;
  width_e                                                         packet_width_r;
  logic        [PKT_ROWS_PER_BEAT_4BIT-1:0][  HALF_ROW_OUT_W-1:0] beat_r;
  logic                                                           payload_write_r;
  logic        [                BEAT_W-1:0]                       payload_beat_r;
  logic        [                SLOT_W-1:0]                       close_slot_r;
  logic        [                TICK_W-1:0]                       close_tick_r;
  logic        [                MODE_W-1:0]                       close_mode_r;
  logic        [                       3:0]                       close_position_r;
  width_e                                                         close_width_r;
  logic                                                           finish_r;
  logic                                                           header0_write_r;
  logic                                                           header1_write_r;
  logic                                                           open;
  logic                                                           abandon;
  logic                                                           finish;
  logic                                                           drop;
  logic                                                           room;
  logic        [                SLOT_W-1:0]                       free_slot;
  logic        [                AXIS_W-1:0]                       header0;
  logic        [                AXIS_W-1:0]                       header1;
  logic                                                           fifo_write;
  logic        [                SLOT_W-1:0]                       fifo_write_slot;
  logic        [                BEAT_W-1:0]                       fifo_write_beat;
  logic        [                AXIS_W-1:0]                       fifo_write_data;
  logic                                                           pkt_drop_r;
  logic                                                           pkt_sent_r;
  logic                                                           unused_tag;

  // Staged scales in force for the row
  logic                                                           row_staged;

  ngp_staged_in_force u_row_staged (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_epoch_pending(i_epoch_pending),
      .i_staged       (i_row_tag.staged),
      .i_restart      (i_row_tag.restart),
      .o_staged       (row_staged)
  );

  // Stage 1: scale of beam 4j + slot and polarization pol, at index 8j + e,
  // or with 4-bit input of beam 2j + slot at index 4j + e
  assign beam_context = i_row_tag.tick[CONTEXT_W-1:0] & CONTEXT_W'((1 << i_row_tag.mode) - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag1_r   <= '0;
      live1_r  <= 1'b0;
      width1_r <= WIDTH_8BIT;
    end else begin
      tag1_r   <= i_row_tag;
      live1_r  <= i_row_tag.valid && i_row_tag.run && i_enable_out;
      width1_r <= i_width;
    end
  end

  // Sums of slots s and s + 2 with 4-bit input, at element 2s + pol. The upper
  // elements keep their own sums and are not used then.
  always_comb begin
    for (int element = 0; element < NUM_ELEM; element++) begin
      row_sum[element].re = extend(i_row[element].re);
      row_sum[element].im = extend(i_row[element].im);
      if (i_width == WIDTH_4BIT && element < HALF_ELEM) begin
        row_sum[element].re = extend(i_row[element].re) + extend(i_row[element+HALF_ELEM].re);
        row_sum[element].im = extend(i_row[element].im) + extend(i_row[element+HALF_ELEM].im);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row1_r <= row_sum;
    context1_r <= beam_context;
    for (int element = 0; element < NUM_ELEM; element++) begin
      if (i_width == WIDTH_4BIT && element < HALF_ELEM) begin
        scale1_r[element] <= scale_t'(row_staged ?
            i_scale_shadow[HALF_ELEM*beam_context+element] :
            i_scale_active[HALF_ELEM*beam_context+element]);
      end else begin
        scale1_r[element] <= scale_t'(row_staged ?
            i_scale_shadow[NUM_ELEM*beam_context+element] : i_scale_active[NUM_ELEM*beam_context+element]);
      end
    end
  end

  // Stage 2: products
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag2_r   <= '0;
      live2_r  <= 1'b0;
      width2_r <= WIDTH_8BIT;
    end else begin
      tag2_r   <= tag1_r;
      live2_r  <= live1_r;
      width2_r <= width1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    context2_r <= context1_r;
    for (int element = 0; element < NUM_ELEM; element++) begin
      partial2_r[element][0] <= scale_partial(row1_r[element].re, scale1_r[element].mult);
      partial2_r[element][1] <= scale_partial(row1_r[element].im, scale1_r[element].mult);
      shift2_r[element] <= scale1_r[element].shift;
      offset2_r[element] <= round_offset(scale1_r[element].shift);
    end
  end

  // Stage 3: add the halves and half an output unit, none for a shift of zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag3_r   <= '0;
      live3_r  <= 1'b0;
      width3_r <= WIDTH_8BIT;
    end else begin
      tag3_r   <= tag2_r;
      live3_r  <= live2_r;
      width3_r <= width2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    context3_r <= context2_r;
    for (int element = 0; element < NUM_ELEM; element++) begin
      for (int part = 0; part < 2; part++) begin
        rounded3_r[element][part] <= (rounded_t'(partial2_r[element][part].high) <<< MULT_LOW_W) +
            rounded_t'(partial2_r[element][part].low) + offset2_r[element];
      end
      shift3_r[element] <= shift2_r[element];
    end
  end

  // Stage 4: shift and saturate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag4_r   <= '0;
      live4_r  <= 1'b0;
      width4_r <= WIDTH_8BIT;
    end else begin
      tag4_r   <= tag3_r;
      live4_r  <= live3_r;
      width4_r <= width3_r;
    end
  end

  always_comb begin
    for (int element = 0; element < NUM_ELEM; element++) begin
      logic [1:0] clipped;
      logic [1:0][OUT_SAMPLE_W-1:0] value;
      for (int part = 0; part < 2; part++) begin
        rounded_t shifted;
        shifted = rounded3_r[element][part] >>> shift3_r[element];
        clipped[part] = shifted[ROUNDED_W-1:OUT_SAMPLE_W-1] != '0 &&
            shifted[ROUNDED_W-1:OUT_SAMPLE_W-1] != '1;
        if (!clipped[part]) begin
          value[part] = shifted[OUT_SAMPLE_W-1:0];
        end else if (shifted[ROUNDED_W-1]) begin
          value[part] = {1'b1, {(OUT_SAMPLE_W - 1) {1'b0}}};
        end else begin
          value[part] = {1'b0, {(OUT_SAMPLE_W - 1) {1'b1}}};
        end
      end
      sample[element].re = value[0];
      sample[element].im = value[1];
      saturated[element] = |clipped;
    end
  end

  always_ff @(posedge i_clk) begin
    context4_r   <= context3_r;
    sample4_r    <= sample;
    saturated4_r <= saturated;
  end

  // Epoch passed, once per pending epoch. The epoch ends in the cycle after
  // the row tagged E leaves the aligner, which is the cycle in which that row
  // is on our input, so the pulse must leave while row E - 1 is here. We
  // compare with E - EPOCH_LOOKAHEAD three cycles ahead and rely on the ticks
  // at the aligner output running on by one, which holds within a timebase.
  // A compare counts only if the epoch was already pending when it was made,
  // so a new epoch is never passed on a compare against the one before.
  //
  // Rows of the timebase before a load still reach us for about 100 cycles
  // after it, until the skew buffer sees the jump in ticks. Their ticks can
  // pass an epoch armed after a backward load, so compares count only from
  // EPOCH_AGE_MIN cycles after the arm. A genuine end comes at least
  // EPOCH_MIN_LEAD cycles after the arm.
  always_ff @(posedge i_clk) begin
    epoch_early_r <= i_epoch_tick - TICK_W'(EPOCH_LOOKAHEAD);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_epoch_pending) begin
      epoch_age_r <= '0;
    end else if (!epoch_aged) begin
      epoch_age_r <= epoch_age_r + 1'b1;
    end
  end

  assign epoch_aged = epoch_age_r == EPOCH_AGE_W'(EPOCH_AGE_MIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_reached_r <= 1'b0;
      epoch_armed_r   <= 1'b0;
    end else begin
      epoch_reached_r <= i_row_tag.valid && i_row_tag.tick >= epoch_early_r;
      epoch_armed_r   <= i_epoch_pending && epoch_aged;
    end
  end

  assign epoch_pass = epoch_reached_r && epoch_armed_r && i_epoch_pending && !epoch_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_passed_r <= 1'b0;
      epoch_seen_r   <= 1'b0;
    end else begin
      epoch_passed_r <= epoch_pass;
      epoch_seen_r   <= i_epoch_pending && (epoch_seen_r || epoch_pass);
    end
  end

  assign o_epoch_passed = epoch_passed_r;

  // Saturation counters, SAT_CNT[2b + pol] or with 4-bit input SAT_CNT[2*beta + pol]
  always_comb begin
    for (int index = 0; index < SAT_COUNTERS; index++) begin
      if (width4_r == WIDTH_4BIT) begin
        sat_hit[index] = index < SAT_COUNTERS_4BIT && context4_r == CONTEXT_W'(index / HALF_ELEM) &&
            saturated4_r[index%HALF_ELEM];
      end else begin
        sat_hit[index] = context4_r == CONTEXT_W'(index / NUM_ELEM) && saturated4_r[index%NUM_ELEM];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < SAT_COUNTERS; index++) begin
        sat_cnt_r[index] <= '0;
      end
    end else begin
      for (int index = 0; index < SAT_COUNTERS; index++) begin
        if (live4_r && sat_hit[index]) begin
          sat_cnt_r[index] <= sat_cnt_r[index] + 1'b1;
        end
      end
    end
  end

  assign o_sat_cnt = sat_cnt_r;

  // Frame fields, held from the last row to the next frame's last row
  always_ff @(posedge i_clk) begin
    if (i_row_tag.valid && i_row_tag.tick[5:0] == 6'd63) begin
      frame_r <= i_frame;
    end
  end

  // Count sums of the 4-bit beams, CS(4j + s) + CS(4j + s + 2) for beta = 2j + s
  always_ff @(posedge i_clk) begin
    for (int beam = 0; beam < NUM_BEAM_4BIT; beam++) begin
      count_sum_4bit_r[beam] <= COUNT_SUM_4BIT_W'(frame_r.count_sum[2*beam-beam%2]) +
          COUNT_SUM_4BIT_W'(frame_r.count_sum[2*beam-beam%2+2]);
    end
  end

  // Only the tick and mode are needed after the live bit is formed
  assign unused_tag = ^{tag4_r.valid, tag4_r.run, tag4_r.restart, tag4_r.staged};

  // Packet writer. A row that is not live or out of order abandons the
  // packet, so a frame cut by a stop is never sent.
  assign row_index = tag4_r.tick[5:0];
  assign row_start = live4_r && row_index == 6'd0;
  assign open = row_start && !writing_r && room;
  assign drop = row_start && !writing_r && !room;
  assign abandon = writing_r && !row_start && (!live4_r || row_index != next_row_r);
  assign finish = writing_r && !abandon && row_index == 6'd63;

  // A beat holds four rows, or eight rows of half the width with 4-bit input
  assign beat_full = width4_r == WIDTH_4BIT ? row_index[2:0] == 3'd7 : row_index[1:0] == 2'd3;
  assign beat_index = width4_r == WIDTH_4BIT ? BEAT_W'(HEADER_BEATS) + BEAT_W'(row_index[5:3]) :
      BEAT_W'(HEADER_BEATS) + BEAT_W'(row_index[5:2]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writing_r <= 1'b0;
      next_row_r <= '0;
      payload_write_r <= 1'b0;
      finish_r <= 1'b0;
      header0_write_r <= 1'b0;
      header1_write_r <= 1'b0;
      pkt_drop_r <= 1'b0;
    end else begin
      if (row_start) begin
        writing_r <= writing_r || room;
      end else if (abandon || finish) begin
        writing_r <= 1'b0;
      end
      next_row_r <= row_index + 1'b1;
      payload_write_r <= writing_r && !abandon && beat_full;
      finish_r <= finish;
      header0_write_r <= finish_r;
      header1_write_r <= header0_write_r;
      pkt_drop_r <= drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (open) begin
      packet_slot_r <= free_slot;
    end
    if (row_start) begin
      packet_tick_r <= tag4_r.tick;
      packet_mode_r <= tag4_r.mode;
      packet_position_r <= i_position;
      packet_width_r <= width4_r;
    end
    if (finish) begin
      close_slot_r <= packet_slot_r;
      close_tick_r <= packet_tick_r;
      close_mode_r <= packet_mode_r;
      close_position_r <= packet_position_r;
      close_width_r <= packet_width_r;
    end
    for (int part = 0; part < PKT_ROWS_PER_BEAT_4BIT; part++) begin
      if (width4_r == WIDTH_4BIT) begin
        if (row_index[2:0] == 3'(part)) begin
          beat_r[part] <= sample4_r[HALF_ELEM-1:0];
        end
      end else if (row_index[1:0] == 2'(part / 2)) begin
        beat_r[part] <= sample4_r[HALF_ELEM*(part%2)+:HALF_ELEM];
      end
    end
    payload_beat_r <= beat_index;
  end

  // Header beats
  always_comb begin
    header0 = '0;
    header0[31:0] = PKT_MAGIC;
    header0[39:32] = PKT_VERSION;
    header0[41:40] = close_mode_r;
    header0[PKT_WIDTH_BIT] = close_width_r;
    header0[52:48] = frame_r.chips;
    header0[56] = frame_r.upstream_missing;
    header0[57] = frame_r.input_missing;
    header0[67:64] = close_position_r;
    header0[191:128] = close_tick_r;
    header1 = '0;
    if (close_width_r == WIDTH_4BIT) begin
      for (int beam = 0; beam < NUM_BEAM_4BIT; beam++) begin
        header1[16*beam+:COUNT_SUM_4BIT_W] = count_sum_4bit_r[beam];
      end
    end else begin
      for (int beam = 0; beam < NUM_BEAM; beam++) begin
        header1[16*beam+:COUNT_SUM_W] = frame_r.count_sum[beam];
      end
    end
  end

  // FIFO writes: payload beats as they fill, then the two header beats
  always_comb begin
    fifo_write = payload_write_r || header0_write_r || header1_write_r;
    fifo_write_slot = payload_write_r ? packet_slot_r : close_slot_r;
    fifo_write_beat = payload_beat_r;
    fifo_write_data = beat_r;
    if (header0_write_r) begin
      fifo_write_beat = '0;
      fifo_write_data = header0;
    end else if (header1_write_r) begin
      fifo_write_beat = BEAT_W'(1);
      fifo_write_data = header1;
    end
  end

  ngp_packet_fifo u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (open),
      .i_open_short(width4_r == WIDTH_4BIT),
      .i_abandon   (abandon),
      .i_close     (header1_write_r),
      .o_room      (room),
      .o_free_slot (free_slot),
      .i_write     (fifo_write),
      .i_write_slot(fifo_write_slot),
      .i_write_beat(fifo_write_beat),
      .i_write_data(fifo_write_data),
      .o_out_tvalid(o_out_tvalid),
      .i_out_tready(i_out_tready),
      .o_out_tdata (o_out_tdata),
      .o_out_tlast (o_out_tlast)
  );

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_sent_r <= 1'b0;
    end else begin
      pkt_sent_r <= o_out_tvalid && i_out_tready && o_out_tlast;
    end
  end

  assign o_pkt_drop = pkt_drop_r;
  assign o_pkt_sent = pkt_sent_r;

  // Assertions
`ifndef SYNTHESIS
  a_one_fifo_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {payload_write_r, header0_write_r, header1_write_r}
  ));

  logic [BEAT_W-1:0] payload_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abandon || header1_write_r) begin
      payload_count_r <= '0;
    end else if (payload_write_r) begin
      payload_count_r <= payload_count_r + 1'b1;
    end
  end

  a_whole_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      header0_write_r |-> payload_count_r == (close_width_r == WIDTH_4BIT ?
      BEAT_W'(PKT_PAYLOAD_BEATS_4BIT) : BEAT_W'(PKT_BEATS - HEADER_BEATS)));

  a_header_after_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && header0_write_r |-> $past(
      payload_write_r
  ) && $past(
      payload_beat_r
  ) == (close_width_r == WIDTH_4BIT ? BEAT_W'(PKT_BEATS_4BIT - 1) : BEAT_W'(PKT_BEATS - 1)));

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_out_tvalid);

  // The ticks run on by one from the compare, or the row is invalid
  a_epoch_before_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_epoch_passed && i_row_tag.valid |-> i_row_tag.tick >= i_epoch_tick - 1'b1);

  a_epoch_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_epoch_passed |=> !o_epoch_passed);
`endif

endmodule
