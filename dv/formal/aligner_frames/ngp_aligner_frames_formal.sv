// Proof harness of the aligner's frame output. The upstream words, the
// running flag and the rows of the skew buffer's RAM are free, the local
// ticks rise, and role and position change only while stopped.

module ngp_aligner_frames_formal
  import ngp_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input role_e             i_role,
    input logic        [3:0] i_position,
    input width_e            i_width,
    input logic              i_running,
    input logic [TICK_W-1:0] i_start_tick,
    input tag_t              i_row_tag,
    input row_t              i_row,
    input frame_info_t       i_frame,
    input logic              i_up_valid,
    input up_word_t          i_up_word,
    input logic              i_up_flush
);

  localparam int FRAME_W = TICK_W - 6;
  localparam int STAGES = 4;
  localparam int ROWS_W = 7;

  logic        up_ready;
  tag_t        row_tag;
  row_t        row;
  frame_info_t frame;
  logic        up_missing;
  logic        up_stale;
  logic        up_full;
  logic        up_mode;
  logic        up_match;
  logic        frame_out;
  logic        up_stale_status;

  ngp_aligner u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_width          (i_width),
      .i_role           (i_role),
      .i_position       (i_position),
      .i_running        (i_running),
      .i_start_tick     (i_start_tick),
      .i_row_tag        (i_row_tag),
      .i_row            (i_row),
      .i_frame          (i_frame),
      .i_up_valid       (i_up_valid),
      .i_up_word        (i_up_word),
      .i_up_flush       (i_up_flush),
      .o_up_ready       (up_ready),
      .o_row_tag        (row_tag),
      .o_row            (row),
      .o_frame          (frame),
      .o_up_missing     (up_missing),
      .o_up_stale       (up_stale),
      .o_up_full        (up_full),
      .o_up_mode        (up_mode),
      .o_up_match       (up_match),
      .o_frame_out      (frame_out),
      .o_up_stale_status(up_stale_status)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Role, position and width change only while the datapath is stopped
  role_e        role_r;
  logic   [3:0] position_r;
  width_e       width_r;

  always_ff @(posedge i_clk) begin
    role_r <= i_role;
    position_r <= i_position;
    width_r <= i_width;
  end

  always_comb begin
    if (started_r && i_running) begin
      assume (i_role == role_r && i_position == position_r && i_width == width_r);
    end
  end

  // Local ticks rise from row to row within a reset, and stop short of the
  // top of the tick range
  logic              in_seen_r;
  logic [TICK_W-1:0] in_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seen_r <= 1'b0;
    end else if (i_row_tag.valid) begin
      in_seen_r <= 1'b1;
      in_tick_r <= i_row_tag.tick;
    end
  end

  always_comb begin
    assume (i_row_tag.tick != '1);
    if (i_rst_n && in_seen_r && i_row_tag.valid) begin
      assume (i_row_tag.tick > in_tick_r);
    end
  end

  // Inside the aligner
  tag_t              skew_tag;
  tag_t [STAGES-1:0] stage_tag;
  tag_t              add_tag;
  logic              complete;

  assign skew_tag = u_dut.skew_tag;
  assign stage_tag = u_dut.tag_r;
  assign add_tag = u_dut.add_tag;
  assign complete = u_dut.complete_r;

  // Rows out of the skew buffer: the last valid tick and the input tick it
  // was rebuilt from, and the streak of rows with valid, run and running,
  // whose ticks follow on
  logic              skew_seen_r;
  logic [TICK_W-1:0] skew_tick_r;
  logic [TICK_W-1:0] skew_in_r;
  logic [TICK_W-1:0] skew_hold_r;
  logic              skew_good;
  logic              skew_follows;
  logic [ROWS_W-1:0] skew_rows_r;
  logic [TICK_W-1:0] good_tick_r;

  assign skew_good = skew_tag.valid && skew_tag.run && i_running;
  assign skew_follows = skew_rows_r != '0 && skew_tag.tick == good_tick_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skew_seen_r <= 1'b0;
      skew_rows_r <= '0;
    end else begin
      if (skew_tag.valid) begin
        skew_seen_r <= 1'b1;
        skew_tick_r <= skew_tag.tick;
        skew_in_r <= u_dut.u_skew.prev_tick_next_r - 1'b1;
      end
      if (!skew_good) begin
        skew_rows_r <= '0;
      end else if (!skew_follows) begin
        skew_rows_r <= ROWS_W'(1);
      end else if (skew_rows_r != '1) begin
        skew_rows_r <= skew_rows_r + 1'b1;
      end
    end
    good_tick_r <= skew_tag.tick;
    skew_hold_r <= TICK_W'(u_dut.u_skew.hold_r);
  end

  // A frame whose 64 rows leave the skew buffer one after another with run,
  // while the aligner runs until the last of them is added, is due out of
  // the aligner five cycles after its last row
  logic              due;
  logic [4:0]        due_r;
  logic [TICK_W-1:0] due_tick_r;

  assign due = skew_good && skew_tag.tick[5:0] == 6'd63 && skew_follows &&
      skew_rows_r >= ROWS_W'(63);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r <= '0;
    end else begin
      due_r[0] <= due;
      for (int stage = 1; stage < 5; stage++) begin
        due_r[stage] <= due_r[stage-1] && i_running;
      end
    end
    if (due) begin
      due_tick_r <= skew_tag.tick;
    end
  end

  // Rows out of the aligner: the streak of rows with run whose ticks follow
  // on, and the last tick and frame out
  logic              out_run;
  logic              out_follows;
  logic [ROWS_W-1:0] out_rows_r;
  logic [TICK_W-1:0] out_tick_r;
  logic              run_seen_r;
  logic [TICK_W-1:0] run_tick_r;
  logic              emitted_r;
  logic [FRAME_W-1:0] emitted_frame_r;

  assign out_run = row_tag.valid && row_tag.run;
  assign out_follows = out_run && out_rows_r != '0 && row_tag.tick == out_tick_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_rows_r <= '0;
      run_seen_r <= 1'b0;
      emitted_r  <= 1'b0;
    end else begin
      if (!out_run) begin
        out_rows_r <= '0;
      end else if (!out_follows) begin
        out_rows_r <= ROWS_W'(1);
      end else if (out_rows_r != '1) begin
        out_rows_r <= out_rows_r + 1'b1;
      end
      if (out_run) begin
        run_seen_r <= 1'b1;
        run_tick_r <= row_tag.tick;
      end
      if (frame_out) begin
        emitted_r <= 1'b1;
        emitted_frame_r <= row_tag.tick[TICK_W-1:6];
      end
    end
    out_tick_r <= row_tag.tick;
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      // A frame goes out with its last row, after all 64 rows left with run
      a_frame_whole : assert (!frame_out || (out_run && row_tag.tick[5:0] == 6'd63 &&
          out_follows && out_rows_r >= ROWS_W'(63)));

      // Frames go out in rising order, so none goes out twice
      a_frame_order : assert (!(frame_out && emitted_r) ||
          row_tag.tick[TICK_W-1:6] > emitted_frame_r);

      // A frame that came whole out of the skew buffer goes out
      a_frame_due : assert (!due_r[4] || (frame_out && row_tag.tick == due_tick_r));

      // Nothing is read out in the stop cycle or later
      a_readout_running : assert (!u_dut.readout || i_running);
    end
  end

  // Helpers for the induction. The skew buffer's tick is the input tick
  // less the hold and its latency, its valid ticks rise, and the rows in
  // the stages are rows it gave out. The last valid row either came from
  // the present run of the input with the present hold, or from an input
  // tick before that run.
  logic [TICK_W-1:0] run_start;

  assign run_start = u_dut.u_skew.prev_tick_next_r - TICK_W'(u_dut.u_skew.run_len_r);

  always_comb begin
    if (i_rst_n && started_r) begin
      h_prev_tick : assert (!u_dut.u_skew.prev_valid_r ||
          (in_seen_r && u_dut.u_skew.prev_tick_next_r == in_tick_r + 1'b1));
      h_run_length : assert (u_dut.u_skew.run_len_r == '0 || (u_dut.u_skew.prev_valid_r &&
          u_dut.u_skew.prev_tick_next_r >= TICK_W'(u_dut.u_skew.run_len_r)));
      h_skew_tick : assert (!skew_tag.valid ||
          skew_tag.tick == u_dut.u_skew.prev_tick_next_r - skew_hold_r - TICK_W'(5));
      h_skew_rise : assert (!(skew_tag.valid && skew_seen_r) || skew_tag.tick > skew_tick_r);
      h_skew_bound : assert (!skew_seen_r || (in_seen_r && skew_in_r <= in_tick_r &&
          {1'b0, skew_tick_r} + (TICK_W + 1)'(4) <= {1'b0, skew_in_r}));
      h_skew_source : assert (!skew_seen_r || u_dut.u_skew.run_len_r == '0 ||
          skew_in_r < run_start ||
          {1'b0, skew_in_r} == {1'b0, skew_tick_r} + (TICK_W + 1)'(u_dut.u_skew.hold_r) +
          (TICK_W + 1)'(4));

      for (int stage = 0; stage < STAGES; stage++) begin
        assert (!stage_tag[stage].valid || (skew_seen_r && stage_tag[stage].tick <= skew_tick_r));
        assert (!(stage_tag[stage].valid && run_seen_r) || stage_tag[stage].tick > run_tick_r);
        assert (!(stage_tag[stage].run) || stage_tag[stage].valid);
      end
      h_output_seen : assert (!run_seen_r || (skew_seen_r && run_tick_r <= skew_tick_r));
      h_output_tick : assert (!row_tag.valid || (skew_seen_r && row_tag.tick <= skew_tick_r));
      h_output_rise : assert (!(out_run && run_seen_r) || row_tag.tick > run_tick_r);
      h_emitted : assert (!emitted_r || (run_seen_r && {emitted_frame_r, 6'd63} <= run_tick_r));
      h_skew_valid : assert (!skew_tag.run || skew_tag.valid);
      h_output_valid : assert (!row_tag.run || row_tag.valid);

      // Completeness so far of the frame at the add stage
      h_complete_out : assert (!complete || (out_run && (out_follows ?
          out_rows_r >= ROWS_W'(row_tag.tick[5:0]) : row_tag.tick[5:0] == 6'd0)));
      h_complete_due : assert (!(add_tag.tick[5:0] != 6'd0 &&
          skew_rows_r >= ROWS_W'(add_tag.tick[5:0]) + ROWS_W'(4)) || complete);
      for (int stage = 0; stage < STAGES; stage++) begin
        assert (skew_rows_r < ROWS_W'(stage + 1) || (stage_tag[stage].valid &&
            stage_tag[stage].run && stage_tag[stage].tick == good_tick_r - TICK_W'(stage)));
        assert (!due_r[stage] || (stage_tag[stage].valid && stage_tag[stage].run &&
            stage_tag[stage].tick == due_tick_r && complete));
      end
    end
  end

endmodule
