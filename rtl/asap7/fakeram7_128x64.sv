// Simulation model of the ASAP7 fakeram7_128x64 macro

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input logic [6:0] addr_in,
    input logic we_in,
    input logic [63:0] wd_in,
    input logic clk,
    input logic ce_in
);

  ngp_asap7_sram_model #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .i_clk   (clk),
      .i_enable(ce_in),
      .i_write (we_in),
      .i_addr  (addr_in),
      .i_wdata (wd_in),
      .o_rdata (rd_out)
  );

endmodule
