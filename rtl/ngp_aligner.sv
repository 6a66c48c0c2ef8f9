// Reduction aligner: holds local rows for the chain position and adds the
// matching upstream frame.
//
// Rows go through the skew buffer with a hold of 256 cycles per position in
// the middle and tail roles and none in the others. When the first row of a
// frame reaches the readout stage, the upstream buffer decides whether its
// queue head is this frame, and the matched rows arrive two cycles later at
// the adder. Frame fields are merged on the last row.
module ngp_aligner
  import ngp_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input role_e                    i_role,
    input logic        [       3:0] i_position,
    input width_e                   i_width,
    input logic                     i_running,
    input logic        [TICK_W-1:0] i_start_tick,
    input tag_t                     i_row_tag,
    input row_t                     i_row,
    input frame_info_t              i_frame,

    // Upstream words from the crossing FIFO
    input  logic     i_up_valid,
    input  up_word_t i_up_word,
    input  logic     i_up_flush,
    output logic     o_up_ready,

    // Aligned rows
    output tag_t        o_row_tag,
    output row_t        o_row,
    output frame_info_t o_frame,

    // Events and status
    output logic o_up_missing,
    output logic o_up_stale,
    output logic o_up_full,
    output logic o_up_mode,
    output logic o_up_match,
    output logic o_frame_out,
    output logic o_up_stale_status
);

  localparam int HOLD_W = $clog2(SKEW_ROWS);
  localparam int STAGES = 4;
  localparam int READOUT_STAGE = 1;
  localparam int ADD_STAGE = 3;

  logic                                        up_role;
  logic                                        unused_frame;
  logic        [  HOLD_W-1:0]                  hold;

  // Stage registers after the skew buffer
  tag_t        [  STAGES-1:0]                  tag_r;
  row_t        [  STAGES-1:0]                  row_r;
  logic                                        add_match_r;
  tag_t                                        skew_tag;
  row_t                                        skew_row;
  logic                                        local_input_missing;
  logic        [NUM_BEAM-1:0][COUNT_SUM_W-1:0] local_count_sum;

  // Upstream buffer
  logic                                        readout_stage_r;
  logic                                        readout;
  logic                                        readout_r;
  logic                                        up_match;
  row_t                                        up_row;
  logic        [         4:0]                  up_chips;
  logic                                        up_upstream_missing;
  logic                                        up_input_missing;
  logic        [NUM_BEAM-1:0][COUNT_SUM_W-1:0] up_count_sum;

  // Add stage
  tag_t                                        add_tag;
  logic                                        add_match;
  logic                                        add_last;
  row_t                                        sum;
  frame_info_t                                 frame;
  logic                                        complete_r;
  logic                                        emit;

  // Output registers
  tag_t                                        out_tag_r;
  row_t                                        out_row_r;
  frame_info_t                                 out_frame_r;
  logic                                        frame_out_r;
  logic                                        up_missing_r;

  // Local frames always have one chip and no upstream
  assign unused_frame = ^{i_frame.chips, i_frame.upstream_missing};

  // Hold
  assign up_role = i_role == ROLE_MIDDLE || i_role == ROLE_TAIL;
  assign hold = up_role ? HOLD_W'(i_position) * HOLD_W'(H_STEP) : '0;

  // Skew buffer
  ngp_skew_buffer u_skew (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_hold         (hold),
      .i_running      (i_running),
      .i_tag          (i_row_tag),
      .i_row          (i_row),
      .i_input_missing(i_frame.input_missing),
      .i_count_sum    (i_frame.count_sum),
      .o_tag          (skew_tag),
      .o_row          (skew_row),
      .o_input_missing(local_input_missing),
      .o_count_sum    (local_count_sum)
  );

  // Row stages. A stop clears run on every row still in the aligner.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        tag_r[stage] <= '0;
      end
    end else begin
      tag_r[0] <= skew_tag;
      tag_r[0].run <= skew_tag.run && i_running;
      for (int stage = 1; stage < STAGES; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
        tag_r[stage].run <= tag_r[stage-1].run && i_running;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    row_r[0] <= skew_row;
    for (int stage = 1; stage < STAGES; stage++) begin
      row_r[stage] <= row_r[stage-1];
    end
  end

  // The match decision comes out of the upstream buffer one cycle after the
  // first row was in the readout stage. We take it for every frame at its
  // first row, and a frame without a readout takes no match, because the
  // buffer holds its decision until the next readout.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_r <= 1'b0;
      add_match_r <= 1'b0;
    end else begin
      readout_r <= readout;
      if (tag_r[ADD_STAGE-1].tick[5:0] == 6'd0) begin
        add_match_r <= readout_r && up_match;
      end
    end
  end

  // Readout start. We gate it with i_running because the stage's run bit was
  // registered before the stop cycle. The stage term is registered a stage
  // early, so that this gate is all the logic in front of the buffer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_stage_r <= 1'b0;
    end else begin
      readout_stage_r <= up_role && tag_r[READOUT_STAGE-1].valid &&
          tag_r[READOUT_STAGE-1].run && i_running && tag_r[READOUT_STAGE-1].tick[5:0] == 6'd0;
    end
  end

  assign readout = readout_stage_r && i_running;

  // Window of the next readout. Until the run's first readout it starts at
  // T_START, which control gives a cycle after the start, so the window is
  // held off for the start cycle and the one after it. Rows of the old run
  // still reach us with run set after a quick restart or a load, so no row
  // is taken for T_START.
  logic              running_r;
  logic              start_known_r;
  logic              first_pending_r;
  logic [TICK_W-1:0] start_tick_r;
  logic              schedule_valid_r;
  logic [TICK_W-1:0] base_tick;
  logic              base_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      start_known_r <= 1'b0;
      first_pending_r <= 1'b0;
      schedule_valid_r <= 1'b0;
    end else begin
      running_r <= i_running;
      start_known_r <= i_running && running_r;
      schedule_valid_r <= i_row_tag.valid;
      if (!i_running) begin
        first_pending_r <= 1'b0;
      end else if (!running_r) begin
        first_pending_r <= up_role;
      end else if (readout) begin
        first_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    start_tick_r <= i_start_tick;
  end

  // The skew buffer rebuilds its tick from the input tick even while its
  // rows are not valid, as in the hold after a load, so the window follows
  // the schedule whenever the input does.
  assign base_tick  = first_pending_r && !skew_tag.run ? start_tick_r : skew_tag.tick;
  assign base_valid = first_pending_r ? start_known_r : schedule_valid_r;

  ngp_upstream_buffer u_upstream (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_up_valid        (i_up_valid),
      .i_up_word         (i_up_word),
      .i_up_flush        (i_up_flush),
      .o_up_ready        (o_up_ready),
      .i_base_valid      (base_valid),
      .i_base_tick       (base_tick),
      .i_readout         (readout),
      .i_readout_mode    (tag_r[READOUT_STAGE].mode),
      .i_readout_width   (i_width),
      .o_match           (up_match),
      .o_row             (up_row),
      .o_chips           (up_chips),
      .o_upstream_missing(up_upstream_missing),
      .o_input_missing   (up_input_missing),
      .o_count_sum       (up_count_sum),
      .o_event_match     (o_up_match),
      .o_event_mode      (o_up_mode),
      .o_event_stale     (o_up_stale),
      .o_event_full      (o_up_full),
      .o_stale_status    (o_up_stale_status)
  );

  // Add stage
  assign add_tag   = tag_r[ADD_STAGE];
  assign add_match = add_match_r;
  assign add_last  = add_tag.tick[5:0] == 6'd63;

  always_comb begin
    for (int element = 0; element < NUM_ELEM; element++) begin
      sum[element].re = row_r[ADD_STAGE][element].re + (add_match ? up_row[element].re : '0);
      sum[element].im = row_r[ADD_STAGE][element].im + (add_match ? up_row[element].im : '0);
    end
  end

  always_comb begin
    frame.input_missing = local_input_missing;
    frame.upstream_missing = up_role;
    frame.chips = 5'd1;
    frame.count_sum = local_count_sum;
    if (add_match) begin
      frame.input_missing = local_input_missing || up_input_missing;
      frame.upstream_missing = up_upstream_missing;
      frame.chips = up_chips + 5'd1;
      for (int beam = 0; beam < NUM_BEAM; beam++) begin
        frame.count_sum[beam] = local_count_sum[beam] + up_count_sum[beam];
      end
    end
  end

  // A frame is emitted when all its rows leave with run set
  assign emit = add_tag.run && i_running && add_last && complete_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      complete_r <= 1'b0;
      out_tag_r <= '0;
      out_frame_r <= '0;
      frame_out_r <= 1'b0;
      up_missing_r <= 1'b0;
    end else begin
      if (add_tag.tick[5:0] == 6'd0) begin
        complete_r <= add_tag.run && i_running;
      end else begin
        complete_r <= complete_r && add_tag.run && i_running;
      end
      out_tag_r <= add_tag;
      out_tag_r.run <= add_tag.run && i_running;
      if (add_last) begin
        out_frame_r <= frame;
      end
      frame_out_r <= emit;
      up_missing_r <= emit && up_role && !add_match;
    end
  end

  always_ff @(posedge i_clk) begin
    out_row_r <= sum;
  end

  assign o_row_tag = out_tag_r;
  assign o_row = out_row_r;
  assign o_frame = out_frame_r;
  assign o_frame_out = frame_out_r;
  assign o_up_missing = up_missing_r;

  // Assertions
`ifndef SYNTHESIS
  logic [TICK_W-1:6] added_frame_r;

  always_ff @(posedge i_clk) begin
    if (add_match && add_tag.tick[5:0] == 6'd0) begin
      added_frame_r <= u_upstream.stamp_r[u_upstream.read_slot_r][TICK_W-1:6];
    end
  end

  a_up_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_up_ready);

  a_up_ready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_up_ready);

  // No two sums of different timestamps are added
  a_add_first_row_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_match && add_tag.run && add_tag.tick[5:0] == 6'd0 |->
      u_upstream.stamp_r[u_upstream.read_slot_r] == add_tag.tick);

  a_add_same_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_match && add_tag.run && add_tag.tick[5:0] != 6'd0 |->
      added_frame_r == add_tag.tick[TICK_W-1:6]);

  a_add_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_match && add_tag.run && add_tag.tick[5:0] == 6'd0 |->
      u_upstream.mode_r[u_upstream.read_slot_r] == add_tag.mode &&
      u_upstream.width_r[u_upstream.read_slot_r] == i_width);

  a_no_add_outside_up_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) add_match |-> up_role);

  // Every local frame goes out once and in order
  a_output_ticks_continue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_row_tag.valid && $past(
      o_row_tag.valid
  ) && $stable(
      hold
  ) |-> o_row_tag.tick == $past(
      o_row_tag.tick
  ) + 1'b1);

  a_frame_out_last_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_out |-> o_row_tag.run && o_row_tag.tick[5:0] == 6'd63);

  a_frames_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_out |=> !o_frame_out [* (FRAME_TICKS - 1)]);

  a_missing_only_emitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_up_missing |-> o_frame_out);

  // Readouts start only while running, and then at every first row with run
  // in the readout stage
  a_no_readout_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_running |-> !readout);

  a_readout_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && i_running && up_role == $past(up_role) |->
      readout == (tag_r[READOUT_STAGE].valid && tag_r[READOUT_STAGE].run &&
      tag_r[READOUT_STAGE].tick[5:0] == 6'd0 && up_role));

  // A window starting past the first readout's frame would discard its match
  a_first_readout_from_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      readout && first_pending_r |-> start_known_r && tag_r[READOUT_STAGE].tick >= start_tick_r);
`endif

endmodule
