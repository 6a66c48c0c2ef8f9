// One-write one-read RAM wrapper on a single clock, built on the two-clock
// wrapper so that the macro tiling is written once

module ngp_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_wr_rst_n,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_rd_rst_n,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  ngp_ram_1r1w_dual_clock #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_wr_clk  (i_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_we      (i_we),
      .i_waddr   (i_waddr),
      .i_wdata   (i_wdata),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .i_re      (i_re),
      .i_raddr   (i_raddr),
      .o_rdata   (o_rdata)
  );

endmodule
