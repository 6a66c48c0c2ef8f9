// Proof harness of the control unit's register slave, whole unit, free inputs

module ngp_ctrl_formal
  import ngp_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic    [     REG_ADDR_W-1:0]           i_regs_awaddr,
    input logic    [                2:0]           i_regs_awprot,
    input logic                                    i_regs_awvalid,
    input logic    [     REG_DATA_W-1:0]           i_regs_wdata,
    input logic    [                3:0]           i_regs_wstrb,
    input logic                                    i_regs_wvalid,
    input logic                                    i_regs_bready,
    input logic    [     REG_ADDR_W-1:0]           i_regs_araddr,
    input logic    [                2:0]           i_regs_arprot,
    input logic                                    i_regs_arvalid,
    input logic                                    i_regs_rready,
    input logic                                    i_sync,
    input logic                                    i_epoch_passed,
    input logic                                    i_switch_pending,
    input logic                                    i_switch_late,
    input logic                                    i_active_bank,
    input logic                                    i_table_valid,
    input probe_capture_t                          i_probe,
    input sk_report_t                              i_sk_report,
    input sk_capture_t                             i_sk_capture,
    input events_t                                 i_events,
    input logic    [    NUM_AP_4BIT-1:0][COUNTER_W-1:0] i_power,
    input logic    [   NUM_ANT_4BIT-1:0][COUNTER_W-1:0] i_flagcnt,
    input logic    [     2*NUM_BEAM-1:0][COUNTER_W-1:0] i_sat_cnt,
    input logic                                    i_up_stale_status,
    input logic                                    i_rx_aligned,
    input logic                                    i_rx_in_reset,
    input logic                                    i_tx_in_reset
);

  logic                  awready;
  logic                  wready;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  arready;
  logic [REG_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rvalid;

  ngp_ctrl u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_regs_awaddr    (i_regs_awaddr),
      .i_regs_awprot    (i_regs_awprot),
      .i_regs_awvalid   (i_regs_awvalid),
      .o_regs_awready   (awready),
      .i_regs_wdata     (i_regs_wdata),
      .i_regs_wstrb     (i_regs_wstrb),
      .i_regs_wvalid    (i_regs_wvalid),
      .o_regs_wready    (wready),
      .o_regs_bresp     (bresp),
      .o_regs_bvalid    (bvalid),
      .i_regs_bready    (i_regs_bready),
      .i_regs_araddr    (i_regs_araddr),
      .i_regs_arprot    (i_regs_arprot),
      .i_regs_arvalid   (i_regs_arvalid),
      .o_regs_arready   (arready),
      .o_regs_rdata     (rdata),
      .o_regs_rresp     (rresp),
      .o_regs_rvalid    (rvalid),
      .i_regs_rready    (i_regs_rready),
      .i_sync           (i_sync),
      .o_irq            (),
      .o_tb             (),
      .o_tb_running     (),
      .o_running        (),
      .o_accept         (),
      .o_start_tick     (),
      .o_sched          (),
      .o_role           (),
      .o_position       (),
      .o_width          (),
      .o_epoch_pending  (),
      .o_epoch_tick     (),
      .o_mode_active    (),
      .o_mode_shadow    (),
      .o_delay_active   (),
      .o_delay_shadow   (),
      .o_coef_active    (),
      .o_coef_shadow    (),
      .o_scale_active   (),
      .o_scale_shadow   (),
      .o_pwr_samples    (),
      .i_epoch_passed   (i_epoch_passed),
      .o_sk_ctrl_active (),
      .o_sk_ctrl_shadow (),
      .o_sk_bounds      (),
      .o_sk_capture_req (),
      .i_sk_report      (i_sk_report),
      .i_sk_capture     (i_sk_capture),
      .o_switch_arm     (),
      .o_switch_tick    (),
      .o_switch_arm_tb  (),
      .i_switch_pending (i_switch_pending),
      .i_switch_late    (i_switch_late),
      .i_active_bank    (i_active_bank),
      .i_table_valid    (i_table_valid),
      .o_probe          (),
      .i_probe          (i_probe),
      .i_events         (i_events),
      .i_power          (i_power),
      .i_flagcnt        (i_flagcnt),
      .i_sat_cnt        (i_sat_cnt),
      .i_up_stale_status(i_up_stale_status),
      .i_rx_aligned     (i_rx_aligned),
      .i_rx_in_reset    (i_rx_in_reset),
      .i_tx_in_reset    (i_tx_in_reset)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Requests taken and not yet answered, dropped by a reset. Two bits, so a
  // second open request would show rather than wrap.
  logic       aw_take;
  logic       w_take;
  logic       b_take;
  logic       ar_take;
  logic       r_take;
  logic [1:0] writes_open_r;
  logic [1:0] reads_open_r;

  assign aw_take = i_regs_awvalid && awready;
  assign w_take  = i_regs_wvalid && wready;
  assign b_take  = bvalid && i_regs_bready;
  assign ar_take = i_regs_arvalid && arready;
  assign r_take  = rvalid && i_regs_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writes_open_r <= '0;
      reads_open_r  <= '0;
    end else begin
      writes_open_r <= writes_open_r + 2'(aw_take) - 2'(b_take);
      reads_open_r  <= reads_open_r + 2'(ar_take) - 2'(r_take);
    end
  end

  // Previous cycle
  logic                  write_taken_r = 1'b0;
  logic                  read_taken_r = 1'b0;
  logic                  b_wait_r = 1'b0;
  logic [           1:0] b_resp_r;
  logic                  r_wait_r = 1'b0;
  logic [REG_DATA_W-1:0] r_data_r;
  logic [           1:0] r_resp_r;

  always_ff @(posedge i_clk) begin
    write_taken_r <= i_rst_n && aw_take;
    read_taken_r  <= i_rst_n && ar_take;
    b_wait_r      <= i_rst_n && bvalid && !i_regs_bready;
    b_resp_r      <= bresp;
    r_wait_r      <= i_rst_n && rvalid && !i_regs_rready;
    r_data_r      <= rdata;
    r_resp_r      <= rresp;
  end

  // Properties
  always_comb begin
    if (started_r && i_rst_n) begin
      p_write_whole : assert (aw_take == w_take);
      p_one_write_open : assert (writes_open_r <= 2'd1);
      p_b_only_for_request : assert (!bvalid || writes_open_r == 2'd1);
      p_b_after_write : assert (!write_taken_r || bvalid);
      p_b_held : assert (!b_wait_r || (bvalid && bresp == b_resp_r));
      p_one_read_open : assert (reads_open_r <= 2'd1);
      p_r_only_for_request : assert (!rvalid || reads_open_r == 2'd1);
      p_r_after_read : assert (!read_taken_r || rvalid);
      p_r_held : assert (!r_wait_r || (rvalid && rdata == r_data_r && rresp == r_resp_r));
    end
    if (!i_rst_n) begin
      p_idle_in_reset : assert (!awready && !wready && !arready && !bvalid && !rvalid);
    end
  end

endmodule
