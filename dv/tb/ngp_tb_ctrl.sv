// Control unit bench wrapper with the port names of the cocotb drivers

module ngp_tb_ctrl
  import ngp_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic sync,
    output logic irq,

    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    // Timebase and schedule tag
    output logic [TICK_W-1:0] tb,
    output logic              tb_running,
    output logic              running,
    output logic [TICK_W-1:0] start_tick,
    output logic              sched_valid,
    output logic              sched_run,
    output logic              sched_restart,
    output logic              sched_staged,
    output logic [MODE_W-1:0] sched_mode,
    output logic [TICK_W-1:0] sched_tick,
    output logic [       1:0] role,
    output logic [       3:0] position,
    output logic              width,

    // Staged settings
    output logic                            epoch_pending,
    output logic [              TICK_W-1:0] epoch_tick,
    output logic [              MODE_W-1:0] mode_active,
    output logic [              MODE_W-1:0] mode_shadow,
    output logic [NUM_ANT_4BIT*DELAY_W-1:0] delay_active,
    output logic [NUM_ANT_4BIT*DELAY_W-1:0] delay_shadow,
    output logic [     NUM_COEF*COEF_W-1:0] coef_active,
    output logic [     NUM_COEF*COEF_W-1:0] coef_shadow,
    output logic [       2*NUM_BEAM*21-1:0] scale_active,
    output logic [       2*NUM_BEAM*21-1:0] scale_shadow,
    output logic [                    16:0] pwr_samples,
    input  logic                            epoch_passed,

    // Spectral-kurtosis flagging
    output logic                    sk_ctrl_active_enable,
    output logic [ SK_M_LOG2_W-1:0] sk_ctrl_active_m,
    output logic                    sk_ctrl_shadow_enable,
    output logic [ SK_M_LOG2_W-1:0] sk_ctrl_shadow_m,
    output logic [  SK_BOUND_W-1:0] sk_r_low,
    output logic [  SK_BOUND_W-1:0] sk_r_high,
    output logic [  SK_FLOOR_W-1:0] sk_floor,
    output logic                    sk_cap_arm,
    output logic [     SK_AP_W-1:0] sk_cap_ap,
    output logic [      TICK_W-1:0] sk_cap_tick,
    input  logic                    sk_report,
    input  logic [NUM_ANT_4BIT-1:0] sk_out_of_band,
    input  logic [NUM_ANT_4BIT-1:0] sk_flagged,
    input  logic                    sk_cap_done,
    input  logic                    sk_cap_tested,
    input  logic                    sk_cap_low,
    input  logic                    sk_cap_high,
    input  logic                    sk_cap_floor,
    input  logic [     SK_S1_W-1:0] sk_cap_s1,
    input  logic [     SK_S2_W-1:0] sk_cap_s2,
    input  logic [      TICK_W-1:0] sk_cap_block,

    // Table switch
    output logic              switch_arm,
    output logic [TICK_W-1:0] switch_tick,
    output logic [TICK_W-1:0] switch_arm_tb,
    input  logic              switch_pending,
    input  logic              switch_late,
    input  logic              active_bank,
    input  logic              table_valid,

    // Probe request and capture
    output logic                        probe_armed,
    output logic [ $clog2(NUM_ANT)-1:0] probe_antenna,
    output logic [$clog2(NUM_SLOT)-1:0] probe_slot,
    output logic [          TICK_W-1:0] probe_tick,
    input  logic                        probe_done,
    input  logic [ $clog2(NUM_CTX)-1:0] probe_ctx,
    input  logic                        probe_table_valid,
    input  logic                        probe_clamped,
    input  logic [        OFFSET_W-1:0] probe_offset,
    input  logic [            MU_W-1:0] probe_mu,
    input  logic [        WEIGHT_W-1:0] probe_wx_re,
    input  logic [        WEIGHT_W-1:0] probe_wx_im,
    input  logic [        WEIGHT_W-1:0] probe_wy_re,
    input  logic [        WEIGHT_W-1:0] probe_wy_im,

    // Events, one field per port
    input logic                               ev_in_late,
    input logic                               ev_in_early,
    input logic                               ev_in_ts,
    input logic [ $clog2(NUM_ANT_4BIT+1)-1:0] ev_underrun,
    input logic [$clog2(NUM_LANE_PAIR+1)-1:0] ev_clamp,
    input logic [  $clog2(NUM_AP_4BIT+1)-1:0] ev_bf_sat,
    input logic                               ev_rx_crc,
    input logic                               ev_rx_align,
    input logic [                        2:0] ev_rx_lane_ovf,
    input logic                               ev_up_missing,
    input logic                               ev_up_stale,
    input logic                               ev_up_full,
    input logic                               ev_up_mode,
    input logic                               ev_up_match,
    input logic                               ev_tx_drop,
    input logic                               ev_pkt_drop,
    input logic                               ev_pkt_sent,
    input logic                               ev_frame_out,

    // Unit-held counters and status
    input logic [ NUM_AP_4BIT*COUNTER_W-1:0] power,
    input logic [NUM_ANT_4BIT*COUNTER_W-1:0] flagcnt,
    input logic [  2*NUM_BEAM*COUNTER_W-1:0] sat_cnt,
    input logic                              up_stale_status,
    input logic                              rx_aligned,
    input logic                              rx_in_reset,
    input logic                              tx_in_reset
);

  tag_t sched;
  role_e role_value;
  probe_req_t probe;
  probe_capture_t capture;
  events_t events;
  sk_ctrl_t sk_ctrl_active;
  sk_ctrl_t sk_ctrl_shadow;
  sk_bounds_t sk_bounds;
  sk_capture_req_t sk_capture_req;
  sk_report_t sk_report_value;
  sk_capture_t sk_capture;

  // Structures to flat ports
  assign sched_valid = sched.valid;
  assign sched_run = sched.run;
  assign sched_restart = sched.restart;
  assign sched_staged = sched.staged;
  assign sched_mode = sched.mode;
  assign sched_tick = sched.tick;
  assign role = role_value;
  assign probe_armed = probe.armed;
  assign probe_antenna = probe.antenna;
  assign probe_slot = probe.slot;
  assign probe_tick = probe.tick;

  assign capture.done = probe_done;
  assign capture.ctx = probe_ctx;
  assign capture.table_valid = probe_table_valid;
  assign capture.clamped = probe_clamped;
  assign capture.offset = probe_offset;
  assign capture.mu = probe_mu;
  assign capture.weight_x.re = probe_wx_re;
  assign capture.weight_x.im = probe_wx_im;
  assign capture.weight_y.re = probe_wy_re;
  assign capture.weight_y.im = probe_wy_im;

  assign sk_ctrl_active_enable = sk_ctrl_active.enable;
  assign sk_ctrl_active_m = sk_ctrl_active.m_log2;
  assign sk_ctrl_shadow_enable = sk_ctrl_shadow.enable;
  assign sk_ctrl_shadow_m = sk_ctrl_shadow.m_log2;
  assign sk_r_low = sk_bounds.r_low;
  assign sk_r_high = sk_bounds.r_high;
  assign sk_floor = sk_bounds.floor;
  assign sk_cap_arm = sk_capture_req.arm;
  assign sk_cap_ap = sk_capture_req.ap;
  assign sk_cap_tick = sk_capture_req.tick;

  assign sk_report_value.report = sk_report;
  assign sk_report_value.out_of_band = sk_out_of_band;
  assign sk_report_value.flagged = sk_flagged;
  assign sk_capture.done = sk_cap_done;
  assign sk_capture.outcome.tested = sk_cap_tested;
  assign sk_capture.outcome.low = sk_cap_low;
  assign sk_capture.outcome.high = sk_cap_high;
  assign sk_capture.outcome.floor = sk_cap_floor;
  assign sk_capture.s1 = sk_cap_s1;
  assign sk_capture.s2 = sk_cap_s2;
  assign sk_capture.block_tick = sk_cap_block;

  assign events.in_late = ev_in_late;
  assign events.in_early = ev_in_early;
  assign events.in_ts = ev_in_ts;
  assign events.underrun = ev_underrun;
  assign events.clamp = ev_clamp;
  assign events.bf_sat = ev_bf_sat;
  assign events.rx_crc = ev_rx_crc;
  assign events.rx_align = ev_rx_align;
  assign events.rx_lane_ovf = ev_rx_lane_ovf;
  assign events.up_missing = ev_up_missing;
  assign events.up_stale = ev_up_stale;
  assign events.up_full = ev_up_full;
  assign events.up_mode = ev_up_mode;
  assign events.up_match = ev_up_match;
  assign events.tx_drop = ev_tx_drop;
  assign events.pkt_drop = ev_pkt_drop;
  assign events.pkt_sent = ev_pkt_sent;
  assign events.frame_out = ev_frame_out;

  ngp_ctrl dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_regs_awaddr    (s_axil_awaddr),
      .i_regs_awprot    (s_axil_awprot),
      .i_regs_awvalid   (s_axil_awvalid),
      .o_regs_awready   (s_axil_awready),
      .i_regs_wdata     (s_axil_wdata),
      .i_regs_wstrb     (s_axil_wstrb),
      .i_regs_wvalid    (s_axil_wvalid),
      .o_regs_wready    (s_axil_wready),
      .o_regs_bresp     (s_axil_bresp),
      .o_regs_bvalid    (s_axil_bvalid),
      .i_regs_bready    (s_axil_bready),
      .i_regs_araddr    (s_axil_araddr),
      .i_regs_arprot    (s_axil_arprot),
      .i_regs_arvalid   (s_axil_arvalid),
      .o_regs_arready   (s_axil_arready),
      .o_regs_rdata     (s_axil_rdata),
      .o_regs_rresp     (s_axil_rresp),
      .o_regs_rvalid    (s_axil_rvalid),
      .i_regs_rready    (s_axil_rready),
      .i_sync           (sync),
      .o_irq            (irq),
      .o_tb             (tb),
      .o_tb_running     (tb_running),
      .o_running        (running),
      .o_start_tick     (start_tick),
      .o_sched          (sched),
      .o_role           (role_value),
      .o_position       (position),
      .o_width          (width),
      .o_epoch_pending  (epoch_pending),
      .o_epoch_tick     (epoch_tick),
      .o_mode_active    (mode_active),
      .o_mode_shadow    (mode_shadow),
      .o_delay_active   (delay_active),
      .o_delay_shadow   (delay_shadow),
      .o_coef_active    (coef_active),
      .o_coef_shadow    (coef_shadow),
      .o_scale_active   (scale_active),
      .o_scale_shadow   (scale_shadow),
      .o_pwr_samples    (pwr_samples),
      .i_epoch_passed   (epoch_passed),
      .o_sk_ctrl_active (sk_ctrl_active),
      .o_sk_ctrl_shadow (sk_ctrl_shadow),
      .o_sk_bounds      (sk_bounds),
      .o_sk_capture_req (sk_capture_req),
      .i_sk_report      (sk_report_value),
      .i_sk_capture     (sk_capture),
      .o_switch_arm     (switch_arm),
      .o_switch_tick    (switch_tick),
      .o_switch_arm_tb  (switch_arm_tb),
      .i_switch_pending (switch_pending),
      .i_switch_late    (switch_late),
      .i_active_bank    (active_bank),
      .i_table_valid    (table_valid),
      .o_probe          (probe),
      .i_probe          (capture),
      .i_events         (events),
      .i_power          (power),
      .i_flagcnt        (flagcnt),
      .i_sat_cnt        (sat_cnt),
      .i_up_stale_status(up_stale_status),
      .i_rx_aligned     (rx_aligned),
      .i_rx_in_reset    (rx_in_reset),
      .i_tx_in_reset    (tx_in_reset)
  );

endmodule
