// Concurrent twins of the register slave proof, bound into every instance

module ngp_ctrl_sva
  import ngp_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_regs_awvalid,
    input logic                  o_regs_awready,
    input logic                  i_regs_wvalid,
    input logic                  o_regs_wready,
    input logic [           1:0] o_regs_bresp,
    input logic                  o_regs_bvalid,
    input logic                  i_regs_bready,
    input logic                  i_regs_arvalid,
    input logic                  o_regs_arready,
    input logic [REG_DATA_W-1:0] o_regs_rdata,
    input logic [           1:0] o_regs_rresp,
    input logic                  o_regs_rvalid,
    input logic                  i_regs_rready
);

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;

  assign aw_take = i_regs_awvalid && o_regs_awready;
  assign w_take  = i_regs_wvalid && o_regs_wready;
  assign b_take  = o_regs_bvalid && i_regs_bready;
  assign ar_take = i_regs_arvalid && o_regs_arready;
  assign r_take  = o_regs_rvalid && i_regs_rready;

  // Open requests, dropped by a reset
  int writes_open;
  int reads_open;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(aw_take) - int'(b_take);
      reads_open  <= reads_open + int'(ar_take) - int'(r_take);
    end
  end

  // The checks start at the first reset
  bit checks_on_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  logic checks_off;

  assign checks_off = !i_rst_n || !checks_on_r;

  // Write channel
  a_write_whole :
  assert property (@(posedge i_clk) disable iff (checks_off) aw_take == w_take);

  a_one_write_open :
  assert property (@(posedge i_clk) disable iff (checks_off) writes_open <= 1);

  a_b_only_for_request :
  assert property (@(posedge i_clk) disable iff (checks_off) o_regs_bvalid |-> writes_open == 1);

  a_b_after_write :
  assert property (@(posedge i_clk) disable iff (checks_off) aw_take |=> o_regs_bvalid);

  a_b_held :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_regs_bvalid && !i_regs_bready |=> o_regs_bvalid && $stable(o_regs_bresp));

  // Read channel
  a_one_read_open :
  assert property (@(posedge i_clk) disable iff (checks_off) reads_open <= 1);

  a_r_only_for_request :
  assert property (@(posedge i_clk) disable iff (checks_off) o_regs_rvalid |-> reads_open == 1);

  a_r_after_read :
  assert property (@(posedge i_clk) disable iff (checks_off) ar_take |=> o_regs_rvalid);

  a_r_held :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_regs_rvalid && !i_regs_rready |=> o_regs_rvalid && $stable(o_regs_rdata) &&
                   $stable(o_regs_rresp));

  // Reset
  a_idle_in_reset :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
                   !i_rst_n |-> !o_regs_awready && !o_regs_wready && !o_regs_arready &&
                   !o_regs_bvalid && !o_regs_rvalid);

endmodule

bind ngp_ctrl ngp_ctrl_sva u_ctrl_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_regs_awvalid(i_regs_awvalid),
    .o_regs_awready(o_regs_awready),
    .i_regs_wvalid (i_regs_wvalid),
    .o_regs_wready (o_regs_wready),
    .o_regs_bresp  (o_regs_bresp),
    .o_regs_bvalid (o_regs_bvalid),
    .i_regs_bready (i_regs_bready),
    .i_regs_arvalid(i_regs_arvalid),
    .o_regs_arready(o_regs_arready),
    .o_regs_rdata  (o_regs_rdata),
    .o_regs_rresp  (o_regs_rresp),
    .o_regs_rvalid (o_regs_rvalid),
    .i_regs_rready (i_regs_rready)
);
