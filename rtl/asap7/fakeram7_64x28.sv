// Simulation model of the ASAP7 fakeram7_64x28 macro

module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input logic [5:0] addr_in,
    input logic we_in,
    input logic [27:0] wd_in,
    input logic clk,
    input logic ce_in
);

  ngp_asap7_sram_model #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_model (
      .i_clk   (clk),
      .i_enable(ce_in),
      .i_write (we_in),
      .i_addr  (addr_in),
      .i_wdata (wd_in),
      .o_rdata (rd_out)
  );

endmodule
