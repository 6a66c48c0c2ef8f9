// The crossing FIFO's proof harness on synchronizers whose first stage may
// take a bit that has changed a cycle late, with every clock high a clock edge

module ngp_cdc_fifo_metastable #(
    parameter int DEPTH_LOG2 = 1,
    parameter int TAG_WIDTH = 6,
    parameter int RESTART_EDGES = 32,
    parameter int POWER_UP_EDGES = 3,
    parameter bit CHECK_ORDER = 1,
    parameter bit CHECK_RESTART = 0,
    parameter int WR_TICK_STEPS = 0,
    parameter int RD_TICK_STEPS = 0
) (
    input logic i_wr_clk,
    input logic i_wr_rst_n,
    input logic i_wr_valid,
    input logic i_rd_clk,
    input logic i_rd_rst_n,
    input logic i_rd_ready
);

  ngp_cdc_fifo_formal #(
      .DEPTH_LOG2   (DEPTH_LOG2),
      .TAG_WIDTH    (TAG_WIDTH),
      .RESTART_EDGES(RESTART_EDGES),
      .CHECK_ORDER  (CHECK_ORDER),
      .CHECK_RESTART(CHECK_RESTART),
      .CLOCK_TICKS  (1'b1),
      .WR_TICK_STEPS(WR_TICK_STEPS),
      .RD_TICK_STEPS(RD_TICK_STEPS)
  ) u_harness (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_wr_valid(i_wr_valid),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .i_rd_ready(i_rd_ready)
  );

  // Power-up
  // Both resets are held until each side has taken POWER_UP_EDGES reset
  // edges. A synchronizer that may take a value late could otherwise carry
  // the other side's state from before its first reset edge.
  logic [1:0] wr_reset_edges_r = '0;
  logic [1:0] rd_reset_edges_r = '0;
  logic       powered_up;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n && 32'(wr_reset_edges_r) < POWER_UP_EDGES) begin
      wr_reset_edges_r <= wr_reset_edges_r + 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n && 32'(rd_reset_edges_r) < POWER_UP_EDGES) begin
      rd_reset_edges_r <= rd_reset_edges_r + 1'b1;
    end
  end

  assign powered_up = 32'(wr_reset_edges_r) >= POWER_UP_EDGES && 32'(rd_reset_edges_r) >= POWER_UP_EDGES;

  always_comb begin
    if (!powered_up) begin
      assume (!i_wr_rst_n && !i_rd_rst_n);
    end
  end

endmodule
