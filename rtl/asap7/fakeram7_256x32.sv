// Simulation model of the ASAP7 fakeram7_256x32 macro

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input logic [7:0] addr_in,
    input logic we_in,
    input logic [31:0] wd_in,
    input logic clk,
    input logic ce_in
);

  ngp_asap7_sram_model #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .i_clk   (clk),
      .i_enable(ce_in),
      .i_write (we_in),
      .i_addr  (addr_in),
      .i_wdata (wd_in),
      .o_rdata (rd_out)
  );

endmodule
