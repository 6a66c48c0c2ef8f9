// The crossing FIFO's proof harness on synchronizers whose first stage may
// resolve a bit that has just changed to its old value

module ngp_cdc_fifo_metastable #(
    parameter int DEPTH_LOG2 = 2,
    parameter int TAG_WIDTH = 5,
    parameter int POWER_UP_EDGES = 3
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
      .CHECK_ORDER  (1'b1),
      .CHECK_RESTART(1'b0)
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
