// Stand-in for the skew buffer's row RAM: free read data

module ngp_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  // Left undriven, and made free by the proof script
  logic unused;

  assign unused = ^{i_clk, i_rst_n, i_en, i_we, i_addr, i_wdata};

endmodule
