// Simulation model of the ASAP7 fakeram7_64x21 macro

module fakeram7_64x21 (
    output logic [20:0] rd_out,
    input logic [5:0] addr_in,
    input logic we_in,
    input logic [20:0] wd_in,
    input logic clk,
    input logic ce_in
);

  ngp_asap7_sram_model #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_model (
      .i_clk   (clk),
      .i_enable(ce_in),
      .i_write (we_in),
      .i_addr  (addr_in),
      .i_wdata (wd_in),
      .o_rdata (rd_out)
  );

endmodule
