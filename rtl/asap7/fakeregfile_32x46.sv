// Simulation model of the ASAP7 fakeregfile_32x46 macro

module fakeregfile_32x46 (
    output logic [45:0] rdata_out,
    input logic [4:0] raddr_in,
    input logic ren_in,
    input logic [45:0] wdata_in,
    input logic [4:0] waddr_in,
    input logic wen_in,
    input logic [45:0] wmask_in,
    input logic rclk,
    input logic wclk
);

  ngp_asap7_regfile_model #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .i_wr_clk   (wclk),
      .i_wr_enable(wen_in),
      .i_wr_addr  (waddr_in),
      .i_wr_data  (wdata_in),
      .i_wr_mask  (wmask_in),
      .i_rd_clk   (rclk),
      .i_rd_enable(ren_in),
      .i_rd_addr  (raddr_in),
      .o_rd_data  (rdata_out)
  );

endmodule
