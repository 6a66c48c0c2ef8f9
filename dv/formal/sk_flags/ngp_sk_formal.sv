// Proof harness of the SK flag timing, with the sums and the comparator cut
//
// We prove that an SK flag changes only on the read tick where a decision
// may land, at a change of SK_CTRL in force, at a width change or at a reset,
// whatever the sums and compares decide. The proof is at the smallest block
// (m = 8), in every mode, with tags that advance one tick per cycle, free
// stops, restarts on 512-tick boundaries and free staged settings.
module ngp_sk_formal
  import ngp_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input width_e                       i_width,
    input logic                         i_running,
    input logic                         i_epoch_pending,
    input logic                         i_valid,
    input logic                         i_run,
    input logic                         i_restart,
    input logic                         i_staged,
    input logic            [MODE_W-1:0] i_mode,
    input ingest_out_t                  i_data,
    input sk_ctrl_t                     i_ctrl_active,
    input sk_ctrl_t                     i_ctrl_shadow,
    input sk_bounds_t                   i_bounds,
    input sk_capture_req_t              i_capture_req
);

  localparam int SMALL_TICK_W = 12;
  localparam int SINCE_W = 13;
  localparam int RESIDUE_W = 11;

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

  // Tags one tick per cycle
  logic [SMALL_TICK_W-1:0] tick_r;
  tag_t tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
    end else begin
      tick_r <= tick_r + 1'b1;
    end
  end

  always_comb begin
    tag = '0;
    tag.valid = i_valid;
    tag.run = i_run;
    tag.restart = i_restart;
    tag.staged = i_staged;
    tag.mode = i_mode;
    tag.tick = TICK_W'(tick_r);
  end

  logic [NUM_ANT_4BIT-1:0] flag;
  sk_report_t report;
  sk_capture_t capture;

  ngp_sk u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_width        (i_width),
      .i_running      (i_running),
      .i_epoch_pending(i_epoch_pending),
      .i_tag          (tag),
      .i_data         (i_data),
      .i_ctrl_active  (i_ctrl_active),
      .i_ctrl_shadow  (i_ctrl_shadow),
      .i_bounds       (i_bounds),
      .i_capture_req  (i_capture_req),
      .o_flag         (flag),
      .o_report       (report),
      .o_capture      (capture)
  );

  // Clearing events as the SK unit must see them
  logic staged;
  sk_ctrl_t ctrl_now;
  sk_ctrl_t ctrl_prev_r;
  logic ctrl_seen_r;
  width_e width_prev_r;
  logic ctrl_change;

  ngp_staged_in_force u_staged (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_epoch_pending(i_epoch_pending),
      .i_staged       (i_staged),
      .i_restart      (i_restart),
      .o_staged       (staged)
  );

  assign ctrl_now = staged ? i_ctrl_shadow : i_ctrl_active;
  assign ctrl_change = ctrl_seen_r && ctrl_now != ctrl_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_seen_r  <= 1'b0;
      width_prev_r <= WIDTH_8BIT;
    end else begin
      ctrl_prev_r  <= ctrl_now;
      ctrl_seen_r  <= 1'b1;
      width_prev_r <= i_width;
    end
  end

  // Reference runs of blocks: the run from the last restart, and the run
  // before it, whose decisions may still land up to SK_DECISION_LAT ticks
  // after an epoch that kept SK_CTRL
  logic                 live;
  logic                 run_r          [2];
  logic [   MODE_W-1:0] run_mode_r     [2];
  logic [  SINCE_W-1:0] since_r        [2];
  logic [RESIDUE_W-1:0] residue_r      [2];
  logic [  SINCE_W-1:0] since          [2];
  logic [RESIDUE_W-1:0] residue        [2];
  logic                 run_landing    [2];
  logic [  SINCE_W-1:0] previous_age_r;
  logic                 landing_tick;
  logic                 allowed;

  assign live = i_valid && i_run && i_running;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      since[r] = since_r[r] == '1 ? since_r[r] : since_r[r] + 1'b1;
      residue[r] = residue_r[r] + 1'b1;
      run_landing[r] = run_r[r] &&
          since[r] >= SINCE_W'((2 * SK_START_SAMPLES << run_mode_r[r]) + SK_DECISION_LAT) &&
          (residue[r] & RESIDUE_W'((SK_START_SAMPLES << run_mode_r[r]) - 1)) ==
          RESIDUE_W'(SK_DECISION_LAT);
    end
    landing_tick = live && (run_landing[0] || run_landing[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_running) begin
      run_r <= '{default: 1'b0};
    end else if (live && i_restart) begin
      run_r[0] <= 1'b1;
      run_mode_r[0] <= i_mode;
      since_r[0] <= '0;
      residue_r[0] <= '0;
      run_r[1] <= run_r[0] && !ctrl_change;
      run_mode_r[1] <= run_mode_r[0];
      since_r[1] <= since[0];
      residue_r[1] <= residue[0];
      previous_age_r <= '0;
    end else begin
      since_r <= since;
      residue_r <= residue;
      previous_age_r <= previous_age_r + 1'b1;
      if (ctrl_change || previous_age_r == SINCE_W'(SK_DECISION_LAT)) begin
        run_r[1] <= 1'b0;
      end
    end
  end

  assign allowed = landing_tick || ctrl_change || i_width != width_prev_r;

  // Tags as the schedule issues them: restarts on 512-tick boundaries, a
  // mode that changes only at a restart, and run held from a restart until
  // the datapath stops
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (i_valid);
      assume (!i_restart || tick_r[8:0] == '0);
      assume (!run_r[0] || i_run);
      assume (i_ctrl_active.m_log2 == SK_M_LOG2_W'(SK_M_LOG2_MIN));
      assume (i_ctrl_shadow.m_log2 == SK_M_LOG2_W'(SK_M_LOG2_MIN));
    end
  end

  always_comb begin
    if (started_r && i_rst_n && run_r[0] && !i_restart) begin
      assume (i_mode == run_mode_r[0]);
    end
  end

  // Flags change at stage D, three cycles after the tag's stage A
  // A reset clears the flags at every stage at once
  logic [INGEST_LAT-2:0] allowed_r;
  logic [NUM_ANT_4BIT-1:0] flag_prev_r;
  logic past_rst_n_r;
  logic checked_r = 1'b0;

  always_ff @(posedge i_clk) begin
    allowed_r <= {allowed_r[INGEST_LAT-3:0], allowed};
    flag_prev_r <= flag;
    past_rst_n_r <= i_rst_n;
    checked_r <= started_r;
  end

  always_comb begin
    if (checked_r && past_rst_n_r && flag != flag_prev_r) begin
      assert (allowed_r[INGEST_LAT-2]);
    end
  end

  // Helper invariants, which tie the unit's framing and decision state to the
  // reference runs so that the proof closes by induction
  logic [RESIDUE_W-1:0] count_before[2];
  logic [RESIDUE_W-1:0] samples_before;
  logic [SINCE_W-1:0] stride;
  logic [RESIDUE_W-1:0] end_residue[2];
  logic end_in_run[2];

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      count_before[r] = (residue[r] - 1'b1) >> run_mode_r[r];
      end_residue[r] = residue[r] - RESIDUE_W'(u_dut.since_end_r);
      end_in_run[r] = run_r[r] &&
          since[r] >= SINCE_W'(2 * SK_START_SAMPLES << run_mode_r[r]) + SINCE_W'(u_dut.since_end_r) &&
          (end_residue[r] & RESIDUE_W'((SK_START_SAMPLES << run_mode_r[r]) - 1)) == '0;
    end
    samples_before = count_before[0];
    stride = SINCE_W'(1) << run_mode_r[0];
  end

  always_comb begin
    if (checked_r && i_rst_n && past_rst_n_r) begin
      for (int r = 0; r < 2; r++) begin
        assert (!run_r[r] || since_r[r] == '1 || residue_r[r] == since_r[r][RESIDUE_W-1:0]);
        assert (!run_r[r] || tick_r[8:0] == residue[r][8:0]);
      end
      assert (run_r[0] || !run_r[1]);
      assert (ctrl_seen_r == u_dut.ctrl_seen_r && width_prev_r == u_dut.width_r);
      assert (!ctrl_seen_r || ctrl_prev_r == u_dut.ctrl_prev_r);
      assert (u_staged.pending_r == u_dut.u_staged.pending_r);
      assert (u_staged.stale_r == u_dut.u_staged.stale_r);
      if (!run_r[0]) begin
        assert (!u_dut.waiting_r && !u_dut.in_block_r && !u_dut.last_seen_r);
      end else if (since[0] <= SINCE_W'(SK_START_SAMPLES) * stride) begin
        assert (u_dut.waiting_r && !u_dut.in_block_r);
        assert (u_dut.wait_r == 8'(SK_START_SAMPLES - 1) - 8'(samples_before));
        assert (!u_dut.last_seen_r);
      end else begin
        assert (!u_dut.waiting_r && u_dut.in_block_r);
        assert (u_dut.index_r[7:0] == 8'(samples_before + 1'b1) && u_dut.index_r[15:8] == '0);
        assert (u_dut.mask_r == 16'(255));
        assert (u_dut.last_seen_r == (since[0] >= SINCE_W'(2 * SK_START_SAMPLES - 1) * stride + 1'b1 &&
            8'(samples_before) == 8'(255)));
      end
      assert (!u_dut.pending_r || u_dut.counting_r);
      if (u_dut.counting_r) begin
        assert (u_dut.since_end_r >= 1 && u_dut.since_end_r <= SK_DECISION_LAT);
      end
      if (u_dut.pending_r) begin
        assert (end_in_run[0] || end_in_run[1] && SINCE_W'(previous_age_r) < SINCE_W'(u_dut.since_end_r));
      end
    end
  end

endmodule
