// Stand-ins for the proofs of the framer: the RAM and the CRC give free values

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

  // Left undriven, and made free by the proof script
  logic unused;

  assign unused = ^{i_clk, i_wr_rst_n, i_we, i_waddr, i_wdata, i_rd_rst_n, i_re, i_raddr};

endmodule

module ngp_crc32
  import ngp_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic                i_first,
    input  logic                i_short,
    input  logic [COLUMN_W-1:0] i_data,
    output logic                o_valid,
    output logic [   CRC_W-1:0] o_crc
);

  logic unused;

  assign unused = ^{i_clk, i_rst_n, i_valid, i_first, i_short, i_data};

endmodule
