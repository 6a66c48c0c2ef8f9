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

  // Reference run of blocks from the last restart
  logic              live;
  logic              in_run_r;
  logic [TICK_W-1:0] restart_tick_r;
  int                stride_log2_r;
  int                block_log2_r;
  logic [TICK_W-1:0] since;
  logic [TICK_W-1:0] first_landing;
  logic [TICK_W-1:0] period;
  logic              landing_tick;

  assign live = i_tag.valid && i_tag.run && i_running;

  always_comb begin
    since = i_tag.tick - restart_tick_r;
    first_landing = TICK_W'(SK_START_SAMPLES << stride_log2_r) +
        (TICK_W'(1) << (block_log2_r + stride_log2_r)) + TICK_W'(SK_DECISION_LAT);
    period = TICK_W'(1) << (block_log2_r + stride_log2_r);
    landing_tick = in_run_r && live && !i_tag.restart && since >= first_landing &&
        ((since - first_landing) & (period - 1'b1)) == '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || !live) begin
      in_run_r <= 1'b0;
    end else if (i_tag.restart) begin
      in_run_r <= 1'b1;
      restart_tick_r <= i_tag.tick;
      stride_log2_r <= int'(i_tag.mode);
      block_log2_r <= int'(ctrl_now.m_log2);
    end
  end

  // Clearing events
  logic     staged;
  sk_ctrl_t ctrl_now;
  sk_ctrl_t ctrl_prev_r;
  logic     ctrl_seen_r;
  width_e   width_prev_r;
  logic     allowed;

  ngp_staged_in_force u_staged (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_epoch_pending(i_epoch_pending),
      .i_staged       (i_tag.staged),
      .i_restart      (i_tag.restart),
      .o_staged       (staged)
  );

  assign ctrl_now = staged ? i_ctrl_shadow : i_ctrl_active;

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

  assign allowed = landing_tick || i_tag.valid && ctrl_seen_r && ctrl_now != ctrl_prev_r ||
      i_width != width_prev_r;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on_r)
      i_rst_n [* INGEST_LAT] ##1 !$stable(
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
