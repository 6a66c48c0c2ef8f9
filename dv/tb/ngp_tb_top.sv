// Top-level bench wrapper that gives ngp_top the port names of the cocotb drivers

module ngp_tb_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         rx_clk,
    input  logic         rx_rst_n,
    input  logic         tx_clk,
    input  logic         tx_rst_n,
    input  logic         sync,
    output logic         irq,

    input  logic         in_tvalid,
    output logic         in_tready,
    input  logic [511:0] in_tdata,
    input  logic [ 95:0] in_tuser,
    input  logic         in_tlast,

    output logic         out_tvalid,
    input  logic         out_tready,
    output logic [511:0] out_tdata,
    output logic         out_tlast,

    input  logic [511:0] rx_data,
    input  logic [  3:0] rx_ctrl,
    input  logic [  3:0] rx_valid,
    output logic [511:0] tx_data,
    output logic [  3:0] tx_ctrl,
    output logic [  3:0] tx_valid,

    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    input  logic [ 3:0] s_axi_awid,
    input  logic [15:0] s_axi_awaddr,
    input  logic [ 7:0] s_axi_awlen,
    input  logic [ 2:0] s_axi_awsize,
    input  logic [ 1:0] s_axi_awburst,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [63:0] s_axi_wdata,
    input  logic [ 7:0] s_axi_wstrb,
    input  logic        s_axi_wlast,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    output logic [ 3:0] s_axi_bid,
    output logic [ 1:0] s_axi_bresp,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    input  logic [ 3:0] s_axi_arid,
    input  logic [15:0] s_axi_araddr,
    input  logic [ 7:0] s_axi_arlen,
    input  logic [ 2:0] s_axi_arsize,
    input  logic [ 1:0] s_axi_arburst,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    output logic [ 3:0] s_axi_rid,
    output logic [63:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic        s_axi_rlast,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready
);

  // The chip can be built as a hierarchical block of its own, whose copies of the ports
  // start from random values, so its first evaluation at time 0 can see a clock edge out
  // of reset. We hold the resets low until then.
  logic started = 1'b0;
  initial #1 started = 1'b1;

  ngp_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n && started),
      .i_rx_clk      (rx_clk),
      .i_rx_rst_n    (rx_rst_n && started),
      .i_tx_clk      (tx_clk),
      .i_tx_rst_n    (tx_rst_n && started),
      .i_sync        (sync),
      .o_irq         (irq),
      .i_in_tvalid   (in_tvalid),
      .o_in_tready   (in_tready),
      .i_in_tdata    (in_tdata),
      .i_in_tuser    (in_tuser),
      .i_in_tlast    (in_tlast),
      .o_out_tvalid  (out_tvalid),
      .i_out_tready  (out_tready),
      .o_out_tdata   (out_tdata),
      .o_out_tlast   (out_tlast),
      .i_rx_data     (rx_data),
      .i_rx_ctrl     (rx_ctrl),
      .i_rx_valid    (rx_valid),
      .o_tx_data     (tx_data),
      .o_tx_ctrl     (tx_ctrl),
      .o_tx_valid    (tx_valid),
      .i_regs_awaddr (s_axil_awaddr),
      .i_regs_awprot (s_axil_awprot),
      .i_regs_awvalid(s_axil_awvalid),
      .o_regs_awready(s_axil_awready),
      .i_regs_wdata  (s_axil_wdata),
      .i_regs_wstrb  (s_axil_wstrb),
      .i_regs_wvalid (s_axil_wvalid),
      .o_regs_wready (s_axil_wready),
      .o_regs_bresp  (s_axil_bresp),
      .o_regs_bvalid (s_axil_bvalid),
      .i_regs_bready (s_axil_bready),
      .i_regs_araddr (s_axil_araddr),
      .i_regs_arprot (s_axil_arprot),
      .i_regs_arvalid(s_axil_arvalid),
      .o_regs_arready(s_axil_arready),
      .o_regs_rdata  (s_axil_rdata),
      .o_regs_rresp  (s_axil_rresp),
      .o_regs_rvalid (s_axil_rvalid),
      .i_regs_rready (s_axil_rready),
      .i_tbl_awid    (s_axi_awid),
      .i_tbl_awaddr  (s_axi_awaddr),
      .i_tbl_awlen   (s_axi_awlen),
      .i_tbl_awsize  (s_axi_awsize),
      .i_tbl_awburst (s_axi_awburst),
      .i_tbl_awvalid (s_axi_awvalid),
      .o_tbl_awready (s_axi_awready),
      .i_tbl_wdata   (s_axi_wdata),
      .i_tbl_wstrb   (s_axi_wstrb),
      .i_tbl_wlast   (s_axi_wlast),
      .i_tbl_wvalid  (s_axi_wvalid),
      .o_tbl_wready  (s_axi_wready),
      .o_tbl_bid     (s_axi_bid),
      .o_tbl_bresp   (s_axi_bresp),
      .o_tbl_bvalid  (s_axi_bvalid),
      .i_tbl_bready  (s_axi_bready),
      .i_tbl_arid    (s_axi_arid),
      .i_tbl_araddr  (s_axi_araddr),
      .i_tbl_arlen   (s_axi_arlen),
      .i_tbl_arsize  (s_axi_arsize),
      .i_tbl_arburst (s_axi_arburst),
      .i_tbl_arvalid (s_axi_arvalid),
      .o_tbl_arready (s_axi_arready),
      .o_tbl_rid     (s_axi_rid),
      .o_tbl_rdata   (s_axi_rdata),
      .o_tbl_rresp   (s_axi_rresp),
      .o_tbl_rlast   (s_axi_rlast),
      .o_tbl_rvalid  (s_axi_rvalid),
      .i_tbl_rready  (s_axi_rready)
  );

  // A valid stays up with a stable payload until it is taken

  a_regs_aw: assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable({s_axil_awaddr, s_axil_awprot}));
  a_regs_w: assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable({s_axil_wdata, s_axil_wstrb}));
  a_regs_b: assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_regs_ar: assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable({s_axil_araddr, s_axil_arprot}));
  a_regs_r: assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}));

  a_tbl_aw: assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid
      && $stable({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}));
  a_tbl_w: assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable({s_axi_wdata, s_axi_wstrb, s_axi_wlast}));
  a_tbl_b: assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable({s_axi_bid, s_axi_bresp}));
  a_tbl_ar: assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid
      && $stable({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}));
  a_tbl_r: assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}));

  a_in: assert property (@(posedge clk) disable iff (!rst_n)
      in_tvalid && !in_tready |=> in_tvalid && $stable({in_tdata, in_tuser, in_tlast}));
  a_out: assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !out_tready |=> out_tvalid && $stable({out_tdata, out_tlast}));

  // Quiet in reset from the first edge that samples it, except the first edge of all
  a_reset_quiet: assert property (@(posedge clk)
      1'b1 ##1 !rst_n |-> !(in_tready || s_axil_awready || s_axil_wready
      || s_axil_arready || s_axil_bvalid || s_axil_rvalid || s_axi_awready || s_axi_wready || s_axi_arready
      || s_axi_bvalid || s_axi_rvalid));
  // The output valid is registered, so it is quiet from the edge after the first one in reset
  a_reset_quiet_out: assert property (@(posedge clk) !rst_n |=> !out_tvalid);
  // The lane valid is a register, so it follows the transmit reset one edge late
  a_tx_quiet: assert property (@(posedge tx_clk) !tx_rst_n |=> tx_valid == '0);
  a_tx_live: assert property (@(posedge tx_clk) 1'b1 ##1 tx_rst_n |=> tx_valid == '1);

endmodule
