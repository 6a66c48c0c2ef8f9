// Concurrent twin of the SK flag proof, bound into the SK unit

module ngp_sk_sva
  import ngp_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input width_e                      i_width,
    input logic                        i_running,
    input logic                        i_epoch_pending,
    input tag_t                        i_tag,
    input sk_ctrl_t                    i_ctrl_active,
    input sk_ctrl_t                    i_ctrl_shadow,
    input logic     [NUM_ANT_4BIT-1:0] o_flag
);

  // Clearing events
  logic     staged;
  sk_ctrl_t ctrl_now;
  sk_ctrl_t ctrl_prev_r;
  logic     ctrl_seen_r;
  width_e   width_prev_r;
  logic     ctrl_change;

  ngp_staged_in_force u_staged (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_epoch_pending(i_epoch_pending),
      .i_staged       (i_tag.staged),
      .i_restart      (i_tag.restart),
      .o_staged       (staged)
  );

  assign ctrl_now = staged ? i_ctrl_shadow : i_ctrl_active;
  assign ctrl_change = i_tag.valid && ctrl_seen_r && ctrl_now != ctrl_prev_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_seen_r  <= 1'b0;
      width_prev_r <= WIDTH_8BIT;
    end else begin
      if (i_tag.valid) begin
        ctrl_prev_r <= ctrl_now;
        ctrl_seen_r <= 1'b1;
      end
      width_prev_r <= i_width;
    end
  end

  // Reference runs of blocks
  // Run 0 is the run from the last restart, and it still holds the run before
  // on the restart tag itself. Run 1 is the run before an epoch that kept
  // SK_CTRL, whose blocks ending at or before the epoch still land up to
  // SK_DECISION_LAT ticks after it.
  logic              live;
  logic              run_r           [2];
  logic [TICK_W-1:0] restart_tick_r  [2];
  int                stride_log2_r   [2];
  int                block_log2_r    [2];
  logic [TICK_W-1:0] since           [2];
  logic [TICK_W-1:0] first_landing   [2];
  logic [TICK_W-1:0] period          [2];
  logic              run_landing     [2];
  logic              landing_tick;
  logic              allowed;

  assign live = i_tag.valid && i_tag.run && i_running;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      since[r] = i_tag.tick - restart_tick_r[r];
      period[r] = TICK_W'(1) << (block_log2_r[r] + stride_log2_r[r]);
      first_landing[r] = TICK_W'(SK_START_SAMPLES << stride_log2_r[r]) + period[r] +
          TICK_W'(SK_DECISION_LAT);
      run_landing[r] = run_r[r] && since[r] >= first_landing[r] &&
          ((since[r] - first_landing[r]) & (period[r] - 1'b1)) == '0;
    end
    landing_tick = live && (run_landing[0] ||
        run_landing[1] && i_tag.tick - restart_tick_r[0] <= TICK_W'(SK_DECISION_LAT));
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || !live) begin
      run_r <= '{default: 1'b0};
    end else begin
      if (ctrl_change) begin
        run_r[1] <= 1'b0;
      end

      if (i_tag.restart) begin
        run_r[0] <= 1'b1;
        restart_tick_r[0] <= i_tag.tick;
        stride_log2_r[0] <= int'(i_tag.mode);
        block_log2_r[0] <= int'(ctrl_now.m_log2);
        run_r[1] <= run_r[0] && !ctrl_change;
        restart_tick_r[1] <= restart_tick_r[0];
        stride_log2_r[1] <= stride_log2_r[0];
        block_log2_r[1] <= block_log2_r[0];
      end
    end
  end

  assign allowed = landing_tick || ctrl_change || i_width != width_prev_r;

  // The checks start at the first reset
  bit checks_on_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  // Assertions
  a_flag_changes_on_spec_ticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on_r) $past(
      i_rst_n
  ) && !$stable(
      o_flag
  ) |-> $past(
      allowed, INGEST_LAT - 1
  ))
  else $error("SK flag changed away from a landing tick, a clearing epoch or a width change");

endmodule

bind ngp_sk ngp_sk_sva u_sk_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_width        (i_width),
    .i_running      (i_running),
    .i_epoch_pending(i_epoch_pending),
    .i_tag          (i_tag),
    .i_ctrl_active  (i_ctrl_active),
    .i_ctrl_shadow  (i_ctrl_shadow),
    .o_flag         (o_flag)
);
