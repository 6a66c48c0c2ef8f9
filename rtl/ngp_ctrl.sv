// Control: register file, interrupts, counters, table switch arm, probe and the
// SK registers.
//
// The AXI4-Lite slave decodes every register here and answers refused writes
// with SLVERR. The timebase, schedule tag, epochs and staged settings sit in
// ngp_ctrl_time, which takes the decoded writes. Register reads are registered
// one cycle after the address handshake.
module ngp_ctrl
  import ngp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register slave
    input  logic [REG_ADDR_W-1:0] i_regs_awaddr,
    input  logic [           2:0] i_regs_awprot,
    input  logic                  i_regs_awvalid,
    output logic                  o_regs_awready,
    input  logic [REG_DATA_W-1:0] i_regs_wdata,
    input  logic [           3:0] i_regs_wstrb,
    input  logic                  i_regs_wvalid,
    output logic                  o_regs_wready,
    output logic [           1:0] o_regs_bresp,
    output logic                  o_regs_bvalid,
    input  logic                  i_regs_bready,
    input  logic [REG_ADDR_W-1:0] i_regs_araddr,
    input  logic [           2:0] i_regs_arprot,
    input  logic                  i_regs_arvalid,
    output logic                  o_regs_arready,
    output logic [REG_DATA_W-1:0] o_regs_rdata,
    output logic [           1:0] o_regs_rresp,
    output logic                  o_regs_rvalid,
    input  logic                  i_regs_rready,

    input  logic i_sync,
    output logic o_irq,

    // Timebase and run state
    output logic   [TICK_W-1:0] o_tb,
    output logic                o_tb_running,
    output logic                o_running,
    output logic                o_accept,
    output logic   [TICK_W-1:0] o_start_tick,
    output tag_t                o_sched,
    output role_e               o_role,
    output logic   [       3:0] o_position,
    output width_e              o_width,

    // Staged settings
    output logic                                 o_epoch_pending,
    output logic [      TICK_W-1:0]              o_epoch_tick,
    output logic [      MODE_W-1:0]              o_mode_active,
    output logic [      MODE_W-1:0]              o_mode_shadow,
    output logic [NUM_ANT_4BIT-1:0][DELAY_W-1:0] o_delay_active,
    output logic [NUM_ANT_4BIT-1:0][DELAY_W-1:0] o_delay_shadow,
    output logic [    NUM_COEF-1:0][ COEF_W-1:0] o_coef_active,
    output logic [    NUM_COEF-1:0][ COEF_W-1:0] o_coef_shadow,
    output logic [  2*NUM_BEAM-1:0][       20:0] o_scale_active,
    output logic [  2*NUM_BEAM-1:0][       20:0] o_scale_shadow,
    output logic [            16:0]              o_pwr_samples,
    input  logic                                 i_epoch_passed,

    // Spectral-kurtosis flagging
    output sk_ctrl_t        o_sk_ctrl_active,
    output sk_ctrl_t        o_sk_ctrl_shadow,
    output sk_bounds_t      o_sk_bounds,
    output sk_capture_req_t o_sk_capture_req,
    input  sk_report_t      i_sk_report,
    input  sk_capture_t     i_sk_capture,

    // Table switch
    output logic              o_switch_arm,
    output logic [TICK_W-1:0] o_switch_tick,
    output logic [TICK_W-1:0] o_switch_arm_tb,
    input  logic              i_switch_pending,
    input  logic              i_switch_late,
    input  logic              i_active_bank,
    input  logic              i_table_valid,

    // Probe
    output probe_req_t     o_probe,
    input  probe_capture_t i_probe,

    // Events and unit-held counters
    input events_t                                   i_events,
    input logic    [ NUM_AP_4BIT-1:0][COUNTER_W-1:0] i_power,
    input logic    [NUM_ANT_4BIT-1:0][COUNTER_W-1:0] i_flagcnt,
    input logic    [  2*NUM_BEAM-1:0][COUNTER_W-1:0] i_sat_cnt,
    input logic                                      i_up_stale_status,
    input logic                                      i_rx_aligned,
    input logic                                      i_rx_in_reset,
    input logic                                      i_tx_in_reset
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [31:0] ID_VALUE = PKT_MAGIC;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;
  localparam logic [16:0] PWR_SAMPLES_RESET = 17'd1024;

  // Register addresses
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_TB_LOAD_LO = 12'h018;
  localparam logic [11:0] ADDR_TB_LOAD_HI = 12'h01C;
  localparam logic [11:0] ADDR_TB_ARM = 12'h020;
  localparam logic [11:0] ADDR_TB_LO = 12'h024;
  localparam logic [11:0] ADDR_TB_HI = 12'h028;
  localparam logic [11:0] ADDR_EPOCH_LO = 12'h030;
  localparam logic [11:0] ADDR_EPOCH_HI = 12'h034;
  localparam logic [11:0] ADDR_EPOCH_ARM = 12'h038;
  localparam logic [11:0] ADDR_MODE = 12'h040;
  localparam logic [11:0] ADDR_MODE_ACTIVE = 12'h044;
  localparam logic [11:0] ADDR_PWR_SAMPLES = 12'h048;
  localparam logic [11:0] ADDR_SWITCH_LO = 12'h050;
  localparam logic [11:0] ADDR_SWITCH_HI = 12'h054;
  localparam logic [11:0] ADDR_SWITCH_ARM = 12'h058;
  localparam logic [11:0] ADDR_PROBE_SEL = 12'h060;
  localparam logic [11:0] ADDR_PROBE_TICK_LO = 12'h064;
  localparam logic [11:0] ADDR_PROBE_TICK_HI = 12'h068;
  localparam logic [11:0] ADDR_PROBE_ARM = 12'h06C;
  localparam logic [11:0] ADDR_PROBE_STATE = 12'h070;
  localparam logic [11:0] ADDR_PROBE_MU = 12'h074;
  localparam logic [11:0] ADDR_PROBE_WX_I = 12'h078;
  localparam logic [11:0] ADDR_PROBE_WX_Q = 12'h07C;
  localparam logic [11:0] ADDR_PROBE_WY_I = 12'h080;
  localparam logic [11:0] ADDR_PROBE_WY_Q = 12'h084;
  localparam logic [11:0] ADDR_DELAY_BASE = 12'h300;
  localparam logic [11:0] ADDR_FARROW_BASE = 12'h400;
  localparam logic [11:0] ADDR_SCALE_BASE = 12'h500;
  localparam logic [11:0] ADDR_SK_CTRL = 12'h800;
  localparam logic [11:0] ADDR_SK_CTRL_ACTIVE = 12'h804;
  localparam logic [11:0] ADDR_SK_R_LOW = 12'h808;
  localparam logic [11:0] ADDR_SK_R_HIGH = 12'h80C;
  localparam logic [11:0] ADDR_SK_FLOOR = 12'h810;
  localparam logic [11:0] ADDR_SK_FLAGGED = 12'h814;
  localparam logic [11:0] ADDR_SK_CAP_SEL = 12'h818;
  localparam logic [11:0] ADDR_SK_CAP_TICK_LO = 12'h81C;
  localparam logic [11:0] ADDR_SK_CAP_TICK_HI = 12'h820;
  localparam logic [11:0] ADDR_SK_CAP_ARM = 12'h824;
  localparam logic [11:0] ADDR_SK_CAP_STATE = 12'h828;
  localparam logic [11:0] ADDR_SK_CAP_S1 = 12'h82C;
  localparam logic [11:0] ADDR_SK_CAP_S2_LO = 12'h830;
  localparam logic [11:0] ADDR_SK_CAP_S2_HI = 12'h834;
  localparam logic [11:0] ADDR_SK_CAP_BLOCK_LO = 12'h838;
  localparam logic [11:0] ADDR_SK_CAP_BLOCK_HI = 12'h83C;

  // SK register fields and reset values
  localparam int SK_M_LSB = 8;
  localparam sk_bounds_t SK_BOUNDS_RESET = '{
      r_low: SK_BOUND_W'(SK_R_LOW_RESET),
      r_high: SK_BOUND_W'(SK_R_HIGH_RESET),
      floor: SK_FLOOR_W'(SK_FLOOR_RESET)
  };

  // CTRL fields
  localparam int CTRL_ROLE_LSB = 2;
  localparam int CTRL_POSITION_LSB = 8;
  localparam int CTRL_WIDTH_BIT = 12;

  // Counter indices, address 0x100 + 4 * index
  localparam int CNT_IN_LATE = 0;
  localparam int CNT_IN_EARLY = 1;
  localparam int CNT_IN_TS = 2;
  localparam int CNT_UNDERRUN = 3;
  localparam int CNT_CLAMP = 4;
  localparam int CNT_RX_CRC = 5;
  localparam int CNT_RX_ALIGN = 6;
  localparam int CNT_RX_LANE_OVF = 7;
  localparam int CNT_UP_MISSING = 8;
  localparam int CNT_UP_STALE = 9;
  localparam int CNT_UP_FULL = 10;
  localparam int CNT_UP_MODE = 11;
  localparam int CNT_UP_MATCH = 12;
  localparam int CNT_TX_DROP = 13;
  localparam int CNT_PKT_DROP = 14;
  localparam int CNT_PKT_SENT = 15;
  localparam int CNT_FRAMES = 16;
  localparam int CNT_BF_SAT = 17;
  localparam int NUM_COUNTER = 18;

  // Timebase, run state and staged settings
  logic enable_r;
  role_e role_r;
  logic [3:0] position_r;
  width_e width_r;
  logic [TICK_W-1:0] tb;
  logic tb_running;
  logic tb_armed;
  logic [TICK_W-1:0] tb_load;
  logic running;
  logic epoch_pending;
  logic [TICK_W-1:0] epoch_tick;
  logic epoch_arm_ok;
  logic [MODE_W-1:0] mode_active;
  logic [MODE_W-1:0] mode_written;
  logic [NUM_ANT_4BIT-1:0][DELAY_W-1:0] delay_written;
  logic [NUM_COEF-1:0][COEF_W-1:0] coef_written;
  logic [2*NUM_BEAM-1:0][20:0] scale_written;
  logic [16:0] pwr_samples_r;
  logic [31:0] tb_hi_capture_r;

  // Spectral-kurtosis registers
  sk_ctrl_t sk_ctrl_written;
  sk_ctrl_t sk_ctrl_active;
  sk_bounds_t sk_bounds_r;
  logic [SK_AP_W-1:0] sk_cap_sel_r;
  logic [TICK_W-1:0] sk_cap_tick_r;
  logic sk_cap_arm_r;
  logic sk_cap_armed_r;
  sk_capture_t sk_capture_r;
  logic [NUM_ANT_4BIT-1:0] sk_flagged_r;
  logic [NUM_ANT_4BIT-1:0][COUNTER_W-1:0] sk_cnt_r;
  logic [SK_M_LOG2_W-1:0] sk_m_written;
  logic sk_m_ok;
  logic sk_cap_take;

  // Switch, probe, interrupts, counters
  logic [TICK_W-1:0] switch_tick_r;
  logic [TICK_W-1:0] switch_arm_tb_r;
  logic switch_arm_r;
  probe_req_t probe_r;
  probe_capture_t probe_capture_r;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [NUM_IRQ-1:0] irq_event;
  logic irq_r;
  logic [NUM_COUNTER-1:0][COUNTER_W-1:0] counter_r;
  logic [NUM_COUNTER-1:0][COUNTER_W-1:0] counter_step;

  // Register access
  logic write_fire;
  logic read_fire;
  logic [11:0] write_addr;
  logic [11:0] read_addr;
  logic [31:0] write_data;
  logic write_error;
  logic read_error;
  logic [31:0] read_data;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic rvalid_r;
  logic [1:0] rresp_r;
  logic [31:0] rdata_r;
  logic staged_write_ok;

  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_tb_load_lo;
  logic write_tb_load_hi;
  logic write_tb_arm;
  logic write_epoch_lo;
  logic write_epoch_hi;
  logic write_epoch_arm;
  logic write_mode;
  logic write_pwr_samples;
  logic write_switch_lo;
  logic write_switch_hi;
  logic write_switch_arm;
  logic write_probe_sel;
  logic write_probe_tick_lo;
  logic write_probe_tick_hi;
  logic write_probe_arm;
  logic write_delay;
  logic write_farrow;
  logic write_scale;
  logic write_sk_ctrl;
  logic write_sk_r_low;
  logic write_sk_r_high;
  logic write_sk_floor;
  logic write_sk_cap_sel;
  logic write_sk_cap_tick_lo;
  logic write_sk_cap_tick_hi;
  logic write_sk_cap_arm;
  logic switch_arm_ok;
  logic ctrl_write_ok;
  logic unused_inputs;

  // Handshakes: a write takes its address and data together, one at a time
  assign o_regs_awready = i_rst_n && !bvalid_r && i_regs_awvalid && i_regs_wvalid;
  assign o_regs_wready = o_regs_awready;
  assign o_regs_arready = i_rst_n && !rvalid_r;
  assign write_fire = o_regs_awready;
  assign read_fire = o_regs_arready && i_regs_arvalid;
  // Addresses above the map decode to 0xFFC, which is unmapped
  assign write_addr = i_regs_awaddr[REG_ADDR_W-1:12] == '0 ? {i_regs_awaddr[11:2], 2'b00} : 12'hFFC;
  assign read_addr = {i_regs_araddr[11:2], 2'b00};
  assign write_data = i_regs_wdata;

  // Write decode
  assign write_ctrl = write_fire && write_addr == ADDR_CTRL;
  assign write_irq_status = write_fire && write_addr == ADDR_IRQ_STATUS;
  assign write_irq_enable = write_fire && write_addr == ADDR_IRQ_ENABLE;
  assign write_tb_load_lo = write_fire && write_addr == ADDR_TB_LOAD_LO;
  assign write_tb_load_hi = write_fire && write_addr == ADDR_TB_LOAD_HI;
  assign write_tb_arm = write_fire && write_addr == ADDR_TB_ARM;
  assign write_epoch_lo = write_fire && write_addr == ADDR_EPOCH_LO;
  assign write_epoch_hi = write_fire && write_addr == ADDR_EPOCH_HI;
  assign write_epoch_arm = write_fire && write_addr == ADDR_EPOCH_ARM;
  assign write_mode = write_fire && write_addr == ADDR_MODE;
  assign write_pwr_samples = write_fire && write_addr == ADDR_PWR_SAMPLES;
  assign write_switch_lo = write_fire && write_addr == ADDR_SWITCH_LO;
  assign write_switch_hi = write_fire && write_addr == ADDR_SWITCH_HI;
  assign write_switch_arm = write_fire && write_addr == ADDR_SWITCH_ARM;
  assign write_probe_sel = write_fire && write_addr == ADDR_PROBE_SEL;
  assign write_probe_tick_lo = write_fire && write_addr == ADDR_PROBE_TICK_LO;
  assign write_probe_tick_hi = write_fire && write_addr == ADDR_PROBE_TICK_HI;
  assign write_probe_arm = write_fire && write_addr == ADDR_PROBE_ARM;
  assign write_delay = write_fire && write_addr[11:7] == ADDR_DELAY_BASE[11:7];
  assign write_farrow = write_fire && write_addr[11:7] == ADDR_FARROW_BASE[11:7];
  assign write_scale = write_fire && write_addr[11:8] == ADDR_SCALE_BASE[11:8];
  assign write_sk_ctrl = write_fire && write_addr == ADDR_SK_CTRL;
  assign write_sk_r_low = write_fire && write_addr == ADDR_SK_R_LOW;
  assign write_sk_r_high = write_fire && write_addr == ADDR_SK_R_HIGH;
  assign write_sk_floor = write_fire && write_addr == ADDR_SK_FLOOR;
  assign write_sk_cap_sel = write_fire && write_addr == ADDR_SK_CAP_SEL;
  assign write_sk_cap_tick_lo = write_fire && write_addr == ADDR_SK_CAP_TICK_LO;
  assign write_sk_cap_tick_hi = write_fire && write_addr == ADDR_SK_CAP_TICK_HI;
  assign write_sk_cap_arm = write_fire && write_addr == ADDR_SK_CAP_ARM;

  // Write checks
  assign staged_write_ok = !epoch_pending;
  assign switch_arm_ok = !i_switch_pending && !switch_arm_r;
  assign sk_m_written = write_data[SK_M_LSB+:SK_M_LOG2_W];
  assign sk_m_ok = sk_m_written >= SK_M_LOG2_W'(SK_M_LOG2_MIN) &&
      sk_m_written <= SK_M_LOG2_W'(SK_M_LOG2_MAX);
  assign ctrl_write_ok = !enable_r || (write_data[CTRL_ROLE_LSB+:2] == role_r &&
      write_data[CTRL_POSITION_LSB+:4] == position_r && write_data[CTRL_WIDTH_BIT] == width_r);

  always_comb begin
    write_error = 1'b0;
    if (write_fire) begin
      casez (write_addr)
        ADDR_CTRL: write_error = !ctrl_write_ok;
        ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_TB_LOAD_LO, ADDR_TB_LOAD_HI, ADDR_TB_ARM,
            ADDR_PWR_SAMPLES, ADDR_SWITCH_LO, ADDR_SWITCH_HI, ADDR_PROBE_SEL,
            ADDR_PROBE_TICK_LO, ADDR_PROBE_TICK_HI, ADDR_PROBE_ARM, ADDR_SK_R_LOW, ADDR_SK_R_HIGH,
            ADDR_SK_FLOOR, ADDR_SK_CAP_SEL, ADDR_SK_CAP_TICK_LO, ADDR_SK_CAP_TICK_HI,
            ADDR_SK_CAP_ARM:
        write_error = 1'b0;
        ADDR_SK_CTRL: write_error = !staged_write_ok || !sk_m_ok;
        ADDR_EPOCH_LO, ADDR_EPOCH_HI, ADDR_MODE: write_error = !staged_write_ok;
        ADDR_EPOCH_ARM: write_error = write_data[0] && !epoch_arm_ok;
        ADDR_SWITCH_ARM: write_error = write_data[0] && !switch_arm_ok;
        12'b0011_0???_????: write_error = !staged_write_ok;
        12'b0100_0???_????: write_error = !staged_write_ok;
        12'b0101_????_????: write_error = !staged_write_ok;
        default: write_error = 1'b1;
      endcase
    end
  end

  // Write response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
    end else if (write_fire) begin
      bvalid_r <= 1'b1;
      bresp_r  <= write_error ? RESP_SLVERR : RESP_OKAY;
    end else if (i_regs_bready) begin
      bvalid_r <= 1'b0;
    end
  end

  assign o_regs_bvalid = bvalid_r && i_rst_n;
  assign o_regs_bresp  = bresp_r;

  // Role, position, width and enable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r   <= 1'b0;
      role_r     <= ROLE_SINGLE;
      position_r <= '0;
      width_r    <= WIDTH_8BIT;
    end else if (write_ctrl && !write_error) begin
      enable_r   <= write_data[0];
      role_r     <= role_e'(write_data[CTRL_ROLE_LSB+:2]);
      position_r <= write_data[CTRL_POSITION_LSB+:4];
      width_r    <= width_e'(write_data[CTRL_WIDTH_BIT]);
    end
  end

  // Timebase, schedule and staged settings
  ngp_ctrl_time u_time (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sync            (i_sync),
      .i_enable          (enable_r),
      .i_write_addr      (write_addr[7:2]),
      .i_write_data      (write_data),
      .i_write_tb_load_lo(write_tb_load_lo),
      .i_write_tb_load_hi(write_tb_load_hi),
      .i_write_tb_arm    (write_tb_arm),
      .i_write_epoch_lo  (write_epoch_lo),
      .i_write_epoch_hi  (write_epoch_hi),
      .i_write_epoch_arm (write_epoch_arm),
      .i_write_mode      (write_mode),
      .i_write_delay     (write_delay),
      .i_write_farrow    (write_farrow),
      .i_write_scale     (write_scale),
      .i_write_sk_ctrl   (write_sk_ctrl && sk_m_ok),
      .o_tb              (tb),
      .o_tb_running      (tb_running),
      .o_tb_armed        (tb_armed),
      .o_tb_load         (tb_load),
      .o_running         (running),
      .o_accept          (o_accept),
      .o_start_tick      (o_start_tick),
      .o_sched           (o_sched),
      .o_epoch_pending   (epoch_pending),
      .o_epoch_tick      (epoch_tick),
      .o_epoch_arm_ok    (epoch_arm_ok),
      .o_mode_active     (mode_active),
      .o_mode_shadow     (o_mode_shadow),
      .o_mode_written    (mode_written),
      .o_delay_active    (o_delay_active),
      .o_delay_shadow    (o_delay_shadow),
      .o_delay_written   (delay_written),
      .o_coef_active     (o_coef_active),
      .o_coef_shadow     (o_coef_shadow),
      .o_coef_written    (coef_written),
      .o_scale_active    (o_scale_active),
      .o_scale_shadow    (o_scale_shadow),
      .o_scale_written   (scale_written),
      .o_sk_ctrl_active  (sk_ctrl_active),
      .o_sk_ctrl_shadow  (o_sk_ctrl_shadow),
      .o_sk_ctrl_written (sk_ctrl_written),
      .i_epoch_passed    (i_epoch_passed)
  );

  // Power integration length
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pwr_samples_r <= PWR_SAMPLES_RESET;
    end else if (write_pwr_samples) begin
      pwr_samples_r <= write_data[16:0];
    end
  end

  // Table switch arm
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_tick_r <= '0;
      switch_arm_tb_r <= '0;
      switch_arm_r <= 1'b0;
    end else begin
      switch_arm_r <= write_switch_arm && write_data[0] && switch_arm_ok;
      if (write_switch_arm && write_data[0] && switch_arm_ok) begin
        switch_arm_tb_r <= tb;
      end
      if (write_switch_lo) begin
        switch_tick_r[31:0] <= write_data;
      end
      if (write_switch_hi) begin
        switch_tick_r[63:32] <= write_data;
      end
    end
  end

  // Delay probe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r <= '0;
      probe_capture_r <= '0;
    end else begin
      if (write_probe_sel) begin
        probe_r.antenna <= write_data[3:0];
        probe_r.slot <= write_data[5:4];
      end
      if (write_probe_tick_lo) begin
        probe_r.tick[31:0] <= write_data;
      end
      if (write_probe_tick_hi) begin
        probe_r.tick[63:32] <= write_data;
      end
      if (i_probe.done && probe_r.armed) begin
        probe_capture_r <= i_probe;
      end
      if (write_probe_arm && write_data[0]) begin
        probe_r.armed <= 1'b1;
        if (!(i_probe.done && probe_r.armed)) begin
          probe_capture_r.done <= 1'b0;
        end
      end else if (i_probe.done) begin
        probe_r.armed <= 1'b0;
      end
    end
  end

  // Spectral-kurtosis bounds and capture. The report fields arrive a cycle
  // before the first read that must see them, so each is taken into a
  // register here.
  assign sk_cap_take = i_sk_capture.done && sk_cap_armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sk_bounds_r <= SK_BOUNDS_RESET;
      sk_cap_sel_r <= '0;
      sk_cap_tick_r <= '0;
      sk_cap_arm_r <= 1'b0;
      sk_cap_armed_r <= 1'b0;
      sk_capture_r <= '0;
      sk_flagged_r <= '0;
    end else begin
      if (write_sk_r_low) begin
        sk_bounds_r.r_low <= write_data[SK_BOUND_W-1:0];
      end
      if (write_sk_r_high) begin
        sk_bounds_r.r_high <= write_data[SK_BOUND_W-1:0];
      end
      if (write_sk_floor) begin
        sk_bounds_r.floor <= write_data[SK_FLOOR_W-1:0];
      end
      if (write_sk_cap_sel) begin
        sk_cap_sel_r <= write_data[SK_AP_W-1:0];
      end
      if (write_sk_cap_tick_lo) begin
        sk_cap_tick_r[31:0] <= write_data;
      end
      if (write_sk_cap_tick_hi) begin
        sk_cap_tick_r[63:32] <= write_data;
      end
      if (sk_cap_take) begin
        sk_capture_r <= i_sk_capture;
      end
      sk_cap_arm_r <= write_sk_cap_arm && write_data[0];
      if (write_sk_cap_arm && write_data[0]) begin
        sk_cap_armed_r <= 1'b1;
        // An arm in the cycle a capture is taken keeps the capture's sums
        // and clears done, like any other arm
        sk_capture_r.done <= 1'b0;
      end else if (sk_cap_take) begin
        sk_cap_armed_r <= 1'b0;
      end
      sk_flagged_r <= i_sk_report.flagged;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sk_cnt_r <= '0;
    end else if (i_sk_report.report) begin
      for (int a = 0; a < NUM_ANT_4BIT; a++) begin
        sk_cnt_r[a] <= sk_cnt_r[a] + COUNTER_W'(i_sk_report.out_of_band[a]);
      end
    end
  end

  // Interrupt status, a new event wins over a clear in the same cycle
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_IN_LATE] = i_events.in_late;
    irq_event[IRQ_IN_EARLY] = i_events.in_early;
    irq_event[IRQ_IN_TS] = i_events.in_ts;
    irq_event[IRQ_CLAMP] = i_events.clamp != '0;
    irq_event[IRQ_SWITCH_LATE] = i_switch_late;
    irq_event[IRQ_RX_ALIGN] = i_events.rx_align;
    irq_event[IRQ_RX_CRC] = i_events.rx_crc;
    irq_event[IRQ_UP_MISSING] = i_events.up_missing;
    irq_event[IRQ_TX_DROP] = i_events.tx_drop;
    irq_event[IRQ_PKT_DROP] = i_events.pkt_drop;
    irq_event[IRQ_SK_FLAG] = i_sk_report.report && i_sk_report.out_of_band != '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~(write_irq_status ? write_data[NUM_IRQ-1:0] : '0)) |
          irq_event;
      if (write_irq_enable) begin
        irq_enable_r <= write_data[NUM_IRQ-1:0];
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Counters
  always_comb begin
    counter_step = '0;
    counter_step[CNT_IN_LATE] = COUNTER_W'(i_events.in_late);
    counter_step[CNT_IN_EARLY] = COUNTER_W'(i_events.in_early);
    counter_step[CNT_IN_TS] = COUNTER_W'(i_events.in_ts);
    counter_step[CNT_UNDERRUN] = COUNTER_W'(i_events.underrun);
    counter_step[CNT_CLAMP] = COUNTER_W'(i_events.clamp);
    counter_step[CNT_RX_CRC] = COUNTER_W'(i_events.rx_crc);
    counter_step[CNT_RX_ALIGN] = COUNTER_W'(i_events.rx_align);
    counter_step[CNT_RX_LANE_OVF] = COUNTER_W'(i_events.rx_lane_ovf);
    counter_step[CNT_UP_MISSING] = COUNTER_W'(i_events.up_missing);
    counter_step[CNT_UP_STALE] = COUNTER_W'(i_events.up_stale);
    counter_step[CNT_UP_FULL] = COUNTER_W'(i_events.up_full);
    counter_step[CNT_UP_MODE] = COUNTER_W'(i_events.up_mode);
    counter_step[CNT_UP_MATCH] = COUNTER_W'(i_events.up_match);
    counter_step[CNT_TX_DROP] = COUNTER_W'(i_events.tx_drop);
    counter_step[CNT_PKT_DROP] = COUNTER_W'(i_events.pkt_drop);
    counter_step[CNT_PKT_SENT] = COUNTER_W'(i_events.pkt_sent);
    counter_step[CNT_FRAMES] = COUNTER_W'(i_events.frame_out);
    counter_step[CNT_BF_SAT] = COUNTER_W'(i_events.bf_sat);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_r <= '0;
    end else begin
      for (int i = 0; i < NUM_COUNTER; i++) begin
        counter_r[i] <= counter_r[i] + counter_step[i];
      end
    end
  end

  // Read multiplexer
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    casez (read_addr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_VERSION: read_data = VERSION_VALUE;
      ADDR_CTRL: read_data = {19'd0, width_r, position_r, 4'd0, role_r, 1'b0, enable_r};
      ADDR_STATUS:
      read_data = {
        21'd0,
        i_tx_in_reset,
        i_rx_in_reset,
        i_up_stale_status,
        i_rx_aligned,
        i_table_valid,
        i_active_bank,
        i_switch_pending,
        epoch_pending,
        tb_armed,
        running,
        tb_running
      };
      ADDR_IRQ_STATUS: read_data = 32'(irq_status_r);
      ADDR_IRQ_ENABLE: read_data = 32'(irq_enable_r);
      ADDR_TB_LOAD_LO: read_data = tb_load[31:0];
      ADDR_TB_LOAD_HI: read_data = tb_load[63:32];
      ADDR_TB_ARM: read_data = {31'd0, tb_armed};
      ADDR_TB_LO: read_data = tb[31:0];
      ADDR_TB_HI: read_data = tb_hi_capture_r;
      ADDR_EPOCH_LO: read_data = epoch_tick[31:0];
      ADDR_EPOCH_HI: read_data = epoch_tick[63:32];
      ADDR_EPOCH_ARM: read_data = '0;
      ADDR_MODE: read_data = 32'(mode_written);
      ADDR_MODE_ACTIVE: read_data = 32'(mode_active);
      ADDR_PWR_SAMPLES: read_data = 32'(pwr_samples_r);
      ADDR_SWITCH_LO: read_data = switch_tick_r[31:0];
      ADDR_SWITCH_HI: read_data = switch_tick_r[63:32];
      ADDR_SWITCH_ARM: read_data = '0;
      ADDR_PROBE_SEL: read_data = {26'd0, probe_r.slot, probe_r.antenna};
      ADDR_PROBE_TICK_LO: read_data = probe_r.tick[31:0];
      ADDR_PROBE_TICK_HI: read_data = probe_r.tick[63:32];
      ADDR_PROBE_ARM: read_data = '0;
      ADDR_PROBE_STATE:
      read_data = {
        probe_capture_r.done,
        probe_r.armed,
        17'd0,
        probe_capture_r.ctx,
        probe_capture_r.clamped,
        probe_capture_r.table_valid,
        probe_capture_r.offset
      };
      ADDR_PROBE_MU: read_data = 32'(probe_capture_r.mu);
      ADDR_PROBE_WX_I: read_data = 32'(signed'(probe_capture_r.weight_x.re));
      ADDR_PROBE_WX_Q: read_data = 32'(signed'(probe_capture_r.weight_x.im));
      ADDR_PROBE_WY_I: read_data = 32'(signed'(probe_capture_r.weight_y.re));
      ADDR_PROBE_WY_Q: read_data = 32'(signed'(probe_capture_r.weight_y.im));
      12'b0001_0???_??00: begin
        if (read_addr[6:2] < 5'(NUM_COUNTER)) begin
          read_data = counter_r[read_addr[6:2]];
        end else begin
          read_error = 1'b1;
        end
      end
      12'b0010_0???_??00: read_data = i_power[read_addr[6:2]];
      12'b0010_1???_??00: read_data = i_flagcnt[read_addr[6:2]];
      12'b0011_0???_??00: read_data = 32'(delay_written[read_addr[6:2]]);
      12'b0100_0???_??00: read_data = 32'(signed'(coef_written[read_addr[6:2]]));
      12'b0101_????_??00: read_data = 32'(scale_written[read_addr[7:2]]);
      12'b0110_????_??00: read_data = i_sat_cnt[read_addr[7:2]];
      12'b0111_0???_??00: read_data = i_power[{1'b1, read_addr[6:2]}];
      ADDR_SK_CTRL: read_data = {19'd0, sk_ctrl_written.m_log2, 7'd0, sk_ctrl_written.enable};
      ADDR_SK_CTRL_ACTIVE: read_data = {19'd0, sk_ctrl_active.m_log2, 7'd0, sk_ctrl_active.enable};
      ADDR_SK_R_LOW: read_data = 32'(sk_bounds_r.r_low);
      ADDR_SK_R_HIGH: read_data = 32'(sk_bounds_r.r_high);
      ADDR_SK_FLOOR: read_data = 32'(sk_bounds_r.floor);
      ADDR_SK_FLAGGED: read_data = 32'(sk_flagged_r);
      ADDR_SK_CAP_SEL: read_data = 32'(sk_cap_sel_r);
      ADDR_SK_CAP_TICK_LO: read_data = sk_cap_tick_r[31:0];
      ADDR_SK_CAP_TICK_HI: read_data = sk_cap_tick_r[63:32];
      ADDR_SK_CAP_ARM: read_data = '0;
      ADDR_SK_CAP_STATE:
      read_data = {
        sk_capture_r.done,
        sk_cap_armed_r,
        26'd0,
        sk_capture_r.outcome.floor,
        sk_capture_r.outcome.high,
        sk_capture_r.outcome.low,
        sk_capture_r.outcome.tested
      };
      ADDR_SK_CAP_S1: read_data = sk_capture_r.s1;
      ADDR_SK_CAP_S2_LO: read_data = sk_capture_r.s2[31:0];
      ADDR_SK_CAP_S2_HI: read_data = 32'(sk_capture_r.s2[SK_S2_W-1:32]);
      ADDR_SK_CAP_BLOCK_LO: read_data = sk_capture_r.block_tick[31:0];
      ADDR_SK_CAP_BLOCK_HI: read_data = sk_capture_r.block_tick[63:32];
      12'b1000_1???_??00: read_data = sk_cnt_r[read_addr[6:2]];
      default: read_error = 1'b1;
    endcase
    if (i_regs_araddr[REG_ADDR_W-1:12] != '0) begin
      read_error = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
      tb_hi_capture_r <= '0;
    end else if (read_fire) begin
      rvalid_r <= 1'b1;
      rresp_r  <= read_error ? RESP_SLVERR : RESP_OKAY;
      rdata_r  <= read_error ? '0 : read_data;
      if (read_addr == ADDR_TB_LO && !read_error) begin
        tb_hi_capture_r <= tb[63:32];
      end
    end else if (i_regs_rready) begin
      rvalid_r <= 1'b0;
    end
  end

  assign o_regs_rvalid = rvalid_r && i_rst_n;
  assign o_regs_rresp = rresp_r;
  assign o_regs_rdata = rdata_r;

  assign unused_inputs = ^{i_regs_awprot, i_regs_arprot, i_regs_wstrb, i_regs_awaddr[1:0],
                          i_regs_araddr[1:0]};

  // Outputs
  assign o_tb = tb;
  assign o_tb_running = tb_running;
  assign o_running = running;
  assign o_role = role_r;
  assign o_width = width_r;
  assign o_position = position_r;
  assign o_epoch_pending = epoch_pending;
  assign o_epoch_tick = epoch_tick;
  assign o_mode_active = mode_active;
  assign o_pwr_samples = pwr_samples_r;
  assign o_switch_arm = switch_arm_r;
  assign o_switch_tick = switch_tick_r;
  assign o_switch_arm_tb = switch_arm_tb_r;
  assign o_probe = probe_r;
  assign o_sk_ctrl_active = sk_ctrl_active;
  assign o_sk_bounds = sk_bounds_r;
  assign o_sk_capture_req = '{arm: sk_cap_arm_r, ap: sk_cap_sel_r, tick: sk_cap_tick_r};

  // Assertions
`ifndef SYNTHESIS
  property p_stable_until_ready(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  a_bresp_stable :
  assert property (p_stable_until_ready(o_regs_bvalid, i_regs_bready, o_regs_bresp));
  a_rdata_stable :
  assert property (p_stable_until_ready(o_regs_rvalid, i_regs_rready, o_regs_rdata));
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_regs_bvalid && !i_regs_bready |=> o_regs_bvalid);
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_regs_rvalid && !i_regs_rready |=> o_regs_rvalid);
  a_sk_m_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sk_ctrl_written.m_log2 >= SK_M_LOG2_W'(SK_M_LOG2_MIN) &&
      sk_ctrl_written.m_log2 <= SK_M_LOG2_W'(SK_M_LOG2_MAX) &&
      sk_ctrl_active.m_log2 >= SK_M_LOG2_W'(SK_M_LOG2_MIN) &&
      sk_ctrl_active.m_log2 <= SK_M_LOG2_W'(SK_M_LOG2_MAX));
  a_sk_capture_only_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (!$stable(
      sk_capture_r.s1
  ) || !$stable(
      sk_capture_r.block_tick
  )) |-> $past(
      sk_cap_take
  ));
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_regs_awready && !o_regs_arready);
`endif

endmodule
