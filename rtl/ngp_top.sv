// Nagpur-BF top level
//
// Control issues the schedule tag and holds the registers; the beamformer turns
// input samples into rows of beam sums, fed with delays and weights by the model
// engine; the aligner holds the rows for the chain position and adds upstream
// frames; the tail requantizes them into beam packets, and the link transmitter
// sends them to the next chip. Each consumer of the schedule gets the tag
// through a fixed delay, set from the unit latencies.
module ngp_top
  import ngp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_clk,
    input logic i_rx_rst_n,
    input logic i_tx_clk,
    input logic i_tx_rst_n,

    input  logic i_sync,
    output logic o_irq,

    // Input stream
    input  logic               i_in_tvalid,
    output logic               o_in_tready,
    input  logic [ AXIS_W-1:0] i_in_tdata,
    input  logic [TUSER_W-1:0] i_in_tuser,
    input  logic               i_in_tlast,

    // Beam packets
    output logic              o_out_tvalid,
    input  logic              i_out_tready,
    output logic [AXIS_W-1:0] o_out_tdata,
    output logic              o_out_tlast,

    // Link lanes
    input  logic [NUM_LINK_LANE*LANE_WORD_W-1:0] i_rx_data,
    input  logic [            NUM_LINK_LANE-1:0] i_rx_ctrl,
    input  logic [            NUM_LINK_LANE-1:0] i_rx_valid,
    output logic [NUM_LINK_LANE*LANE_WORD_W-1:0] o_tx_data,
    output logic [            NUM_LINK_LANE-1:0] o_tx_ctrl,
    output logic [            NUM_LINK_LANE-1:0] o_tx_valid,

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

    // Model-table slave
    input  logic [  TBL_ID_W-1:0] i_tbl_awid,
    input  logic [TBL_ADDR_W-1:0] i_tbl_awaddr,
    input  logic [           7:0] i_tbl_awlen,
    input  logic [           2:0] i_tbl_awsize,
    input  logic [           1:0] i_tbl_awburst,
    input  logic                  i_tbl_awvalid,
    output logic                  o_tbl_awready,
    input  logic [TBL_DATA_W-1:0] i_tbl_wdata,
    input  logic [           7:0] i_tbl_wstrb,
    input  logic                  i_tbl_wlast,
    input  logic                  i_tbl_wvalid,
    output logic                  o_tbl_wready,
    output logic [  TBL_ID_W-1:0] o_tbl_bid,
    output logic [           1:0] o_tbl_bresp,
    output logic                  o_tbl_bvalid,
    input  logic                  i_tbl_bready,
    input  logic [  TBL_ID_W-1:0] i_tbl_arid,
    input  logic [TBL_ADDR_W-1:0] i_tbl_araddr,
    input  logic [           7:0] i_tbl_arlen,
    input  logic [           2:0] i_tbl_arsize,
    input  logic [           1:0] i_tbl_arburst,
    input  logic                  i_tbl_arvalid,
    output logic                  o_tbl_arready,
    output logic [  TBL_ID_W-1:0] o_tbl_rid,
    output logic [TBL_DATA_W-1:0] o_tbl_rdata,
    output logic [           1:0] o_tbl_rresp,
    output logic                  o_tbl_rlast,
    output logic                  o_tbl_rvalid,
    input  logic                  i_tbl_rready
);

  // Tag delays from the schedule issued SCHED_LEAD ticks ahead of the timebase
  localparam int INGEST_TAG_DELAY = SCHED_LEAD + INGEST_READ_LAG;
  localparam int ENGINE_TAG_DELAY = SCHED_LEAD + LANE_LAG - ENGINE_LAT;

  // Cycles from the buffer read to its underrun event. The clamp event's lag
  // is CLAMP_LAG of the package, which an assertion in the beamformer checks.
  localparam int UNDERRUN_LAG = INGEST_LAT;
  localparam int RUNNING_HISTORY = UNDERRUN_LAG > CLAMP_LAG ?
      (UNDERRUN_LAG > BF_SAT_LAG ? UNDERRUN_LAG : BF_SAT_LAG) :
      (CLAMP_LAG > BF_SAT_LAG ? CLAMP_LAG : BF_SAT_LAG);

  // Cycles from a schedule tag to the last stage that counts an event of it
  localparam int SETTLE_CYCLES = INGEST_TAG_DELAY + INGEST_LAT + BF_LAT;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  // Control
  logic [TICK_W-1:0] tb;
  logic tb_running;
  logic running;
  logic accept;
  logic [TICK_W-1:0] start_tick;
  tag_t sched;
  role_e role;
  logic [3:0] position;
  width_e width;
  logic epoch_pending;
  logic [TICK_W-1:0] epoch_tick;
  logic [MODE_W-1:0] mode_active;
  logic [MODE_W-1:0] mode_shadow;
  logic [NUM_ANT_4BIT-1:0][DELAY_W-1:0] delay_active;
  logic [NUM_ANT_4BIT-1:0][DELAY_W-1:0] delay_shadow;
  logic [NUM_COEF-1:0][COEF_W-1:0] coef_active;
  logic [NUM_COEF-1:0][COEF_W-1:0] coef_shadow;
  logic [2*NUM_BEAM-1:0][20:0] scale_active;
  logic [2*NUM_BEAM-1:0][20:0] scale_shadow;
  logic [16:0] pwr_samples;
  logic epoch_passed;
  logic switch_arm;
  logic [TICK_W-1:0] switch_tick;
  logic [TICK_W-1:0] switch_arm_tb;
  logic switch_pending;
  logic switch_late;
  logic active_bank;
  logic table_valid;
  probe_req_t probe_req;
  probe_capture_t probe_capture;
  sk_ctrl_t sk_ctrl_active;
  sk_ctrl_t sk_ctrl_shadow;
  sk_bounds_t sk_bounds;
  sk_capture_req_t sk_capture_req;
  sk_report_t sk_report;
  sk_capture_t sk_capture;
  events_t events;

  // Datapath
  tag_t ingest_tag;
  tag_t engine_tag;
  lane_load_t lane_load;
  tag_t row_tag;
  row_t row;
  frame_info_t row_frame;
  tag_t aligned_tag;
  row_t aligned_row;
  frame_info_t aligned_frame;
  logic in_late;
  logic in_early;
  logic in_ts;
  logic [$clog2(NUM_ANT_4BIT+1)-1:0] underrun;
  logic [NUM_ANT_4BIT-1:0] sk_flag;
  ingest_out_t sk_data;
  logic [$clog2(NUM_LANE_PAIR+1)-1:0] clamp;
  logic [$clog2(NUM_AP_4BIT+1)-1:0] bf_sat;
  logic [NUM_AP_4BIT-1:0][COUNTER_W-1:0] power;
  logic [NUM_ANT_4BIT-1:0][COUNTER_W-1:0] flagcnt;
  logic [2*NUM_BEAM-1:0][COUNTER_W-1:0] sat_cnt;
  logic up_missing;
  logic up_stale;
  logic up_full;
  logic up_mode;
  logic up_match;
  logic frame_out;
  logic up_stale_status;
  logic pkt_drop;
  logic pkt_sent;
  logic tx_drop;
  logic tail_enable;

  // Link domains
  logic up_valid;
  up_word_t up_word;
  logic up_flush;
  logic up_ready;
  logic rx_aligned;
  logic rx_crc;
  logic rx_align;
  logic [2:0] rx_lane_ovf;
  logic rx_in_reset;
  logic tx_in_reset;
  logic unused_tb_running;

  ngp_ctrl u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_regs_awaddr    (i_regs_awaddr),
      .i_regs_awprot    (i_regs_awprot),
      .i_regs_awvalid   (i_regs_awvalid),
      .o_regs_awready   (o_regs_awready),
      .i_regs_wdata     (i_regs_wdata),
      .i_regs_wstrb     (i_regs_wstrb),
      .i_regs_wvalid    (i_regs_wvalid),
      .o_regs_wready    (o_regs_wready),
      .o_regs_bresp     (o_regs_bresp),
      .o_regs_bvalid    (o_regs_bvalid),
      .i_regs_bready    (i_regs_bready),
      .i_regs_araddr    (i_regs_araddr),
      .i_regs_arprot    (i_regs_arprot),
      .i_regs_arvalid   (i_regs_arvalid),
      .o_regs_arready   (o_regs_arready),
      .o_regs_rdata     (o_regs_rdata),
      .o_regs_rresp     (o_regs_rresp),
      .o_regs_rvalid    (o_regs_rvalid),
      .i_regs_rready    (i_regs_rready),
      .i_sync           (i_sync),
      .o_irq            (o_irq),
      .o_tb             (tb),
      .o_tb_running     (tb_running),
      .o_running        (running),
      .o_accept         (accept),
      .o_start_tick     (start_tick),
      .o_sched          (sched),
      .o_role           (role),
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
      .i_sk_report      (sk_report),
      .i_sk_capture     (sk_capture),
      .o_switch_arm     (switch_arm),
      .o_switch_tick    (switch_tick),
      .o_switch_arm_tb  (switch_arm_tb),
      .i_switch_pending (switch_pending),
      .i_switch_late    (switch_late),
      .i_active_bank    (active_bank),
      .i_table_valid    (table_valid),
      .o_probe          (probe_req),
      .i_probe          (probe_capture),
      .i_events         (events),
      .i_power          (power),
      .i_flagcnt        (flagcnt),
      .i_sat_cnt        (sat_cnt),
      .i_up_stale_status(up_stale_status),
      .i_rx_aligned     (rx_aligned),
      .i_rx_in_reset    (rx_in_reset),
      .i_tx_in_reset    (tx_in_reset)
  );

  // Schedule delays
  ngp_tag_delay #(
      .DELAY(INGEST_TAG_DELAY)
  ) u_ingest_tag_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  (sched),
      .o_tag  (ingest_tag)
  );

  ngp_tag_delay #(
      .DELAY(ENGINE_TAG_DELAY)
  ) u_engine_tag_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  (sched),
      .o_tag  (engine_tag)
  );

  // Beamformer
  ngp_beamformer u_beamformer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_in_tvalid    (i_in_tvalid),
      .o_in_tready    (o_in_tready),
      .i_in_tdata     (i_in_tdata),
      .i_in_tuser     (i_in_tuser),
      .i_in_tlast     (i_in_tlast),
      .i_width        (width),
      .i_tb           (tb),
      .i_accept       (accept),
      .i_epoch_pending(epoch_pending),
      .i_epoch_tick   (epoch_tick),
      .i_mode_active  (mode_active),
      .i_mode_shadow  (mode_shadow),
      .i_delay_active (delay_active),
      .i_delay_shadow (delay_shadow),
      .i_coef_active  (coef_active),
      .i_coef_shadow  (coef_shadow),
      .i_pwr_samples  (pwr_samples),
      .i_tag          (ingest_tag),
      .i_load         (lane_load),
      .i_probe        (probe_req),
      .i_sk_flag      (sk_flag),
      .o_sk_data      (sk_data),
      .o_row_tag      (row_tag),
      .o_row          (row),
      .o_frame        (row_frame),
      .o_in_late      (in_late),
      .o_in_early     (in_early),
      .o_in_ts        (in_ts),
      .o_underrun     (underrun),
      .o_clamp        (clamp),
      .o_bf_sat       (bf_sat),
      .o_power        (power),
      .o_flagcnt      (flagcnt),
      .o_probe        (probe_capture)
  );

  // Spectral-kurtosis flagging, on the ingest's read tag
  ngp_sk u_sk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_width        (width),
      .i_running      (running),
      .i_epoch_pending(epoch_pending),
      .i_tag          (ingest_tag),
      .i_data         (sk_data),
      .i_ctrl_active  (sk_ctrl_active),
      .i_ctrl_shadow  (sk_ctrl_shadow),
      .i_bounds       (sk_bounds),
      .i_capture_req  (sk_capture_req),
      .o_flag         (sk_flag),
      .o_report       (sk_report),
      .o_capture      (sk_capture)
  );

  // Model engine and phasor
  ngp_model_engine u_model_engine (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_width         (width),
      .i_tbl_awid      (i_tbl_awid),
      .i_tbl_awaddr    (i_tbl_awaddr),
      .i_tbl_awlen     (i_tbl_awlen),
      .i_tbl_awsize    (i_tbl_awsize),
      .i_tbl_awburst   (i_tbl_awburst),
      .i_tbl_awvalid   (i_tbl_awvalid),
      .o_tbl_awready   (o_tbl_awready),
      .i_tbl_wdata     (i_tbl_wdata),
      .i_tbl_wstrb     (i_tbl_wstrb),
      .i_tbl_wlast     (i_tbl_wlast),
      .i_tbl_wvalid    (i_tbl_wvalid),
      .o_tbl_wready    (o_tbl_wready),
      .o_tbl_bid       (o_tbl_bid),
      .o_tbl_bresp     (o_tbl_bresp),
      .o_tbl_bvalid    (o_tbl_bvalid),
      .i_tbl_bready    (i_tbl_bready),
      .i_tbl_arid      (i_tbl_arid),
      .i_tbl_araddr    (i_tbl_araddr),
      .i_tbl_arlen     (i_tbl_arlen),
      .i_tbl_arsize    (i_tbl_arsize),
      .i_tbl_arburst   (i_tbl_arburst),
      .i_tbl_arvalid   (i_tbl_arvalid),
      .o_tbl_arready   (o_tbl_arready),
      .o_tbl_rid       (o_tbl_rid),
      .o_tbl_rdata     (o_tbl_rdata),
      .o_tbl_rresp     (o_tbl_rresp),
      .o_tbl_rlast     (o_tbl_rlast),
      .o_tbl_rvalid    (o_tbl_rvalid),
      .i_tbl_rready    (i_tbl_rready),
      .i_tag           (engine_tag),
      .i_epoch_pending (epoch_pending),
      .i_epoch_tick    (epoch_tick),
      .i_mode_active   (mode_active),
      .i_mode_shadow   (mode_shadow),
      .i_running       (running),
      .i_start_tick    (start_tick),
      .i_switch_arm    (switch_arm),
      .i_switch_tick   (switch_tick),
      .i_switch_arm_tb (switch_arm_tb),
      .o_switch_pending(switch_pending),
      .o_switch_late   (switch_late),
      .o_active_bank   (active_bank),
      .o_table_valid   (table_valid),
      .o_load          (lane_load)
  );

  // Link receiver
  ngp_link_rx u_link_rx (
      .i_rx_clk        (i_rx_clk),
      .i_rx_rst_n      (i_rx_rst_n),
      .i_rx_data       (i_rx_data),
      .i_rx_ctrl       (i_rx_ctrl),
      .i_rx_valid      (i_rx_valid),
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_role          (role),
      .i_position      (position),
      .o_up_valid      (up_valid),
      .o_up_word       (up_word),
      .o_up_flush      (up_flush),
      .i_up_ready      (up_ready),
      .o_aligned       (rx_aligned),
      .o_event_crc     (rx_crc),
      .o_event_align   (rx_align),
      .o_event_lane_ovf(rx_lane_ovf)
  );

  // Reduction aligner
  ngp_aligner u_aligner (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_role           (role),
      .i_position       (position),
      .i_width          (width),
      .i_running        (running),
      .i_start_tick     (start_tick),
      .i_row_tag        (row_tag),
      .i_row            (row),
      .i_frame          (row_frame),
      .i_up_valid       (up_valid),
      .i_up_word        (up_word),
      .i_up_flush       (up_flush),
      .o_up_ready       (up_ready),
      .o_row_tag        (aligned_tag),
      .o_row            (aligned_row),
      .o_frame          (aligned_frame),
      .o_up_missing     (up_missing),
      .o_up_stale       (up_stale),
      .o_up_full        (up_full),
      .o_up_mode        (up_mode),
      .o_up_match       (up_match),
      .o_frame_out      (frame_out),
      .o_up_stale_status(up_stale_status)
  );

  // Tail output. The aligner clears run on the rows that leave it from the
  // stop cycle on, and the tail takes the stop from that bit alone, as the
  // link transmitter does. Do not gate it with running here: a row on the
  // tail's input left the aligner a cycle earlier, so the row that left just
  // before the stop, and the frame it ends, would be lost.
  assign tail_enable = role == ROLE_SINGLE || role == ROLE_TAIL;

  ngp_tail u_tail (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable_out   (tail_enable),
      .i_position     (position),
      .i_width        (width),
      .i_row_tag      (aligned_tag),
      .i_row          (aligned_row),
      .i_frame        (aligned_frame),
      .i_scale_active (scale_active),
      .i_scale_shadow (scale_shadow),
      .i_epoch_pending(epoch_pending),
      .i_epoch_tick   (epoch_tick),
      .o_epoch_passed (epoch_passed),
      .o_out_tvalid   (o_out_tvalid),
      .i_out_tready   (i_out_tready),
      .o_out_tdata    (o_out_tdata),
      .o_out_tlast    (o_out_tlast),
      .o_sat_cnt      (sat_cnt),
      .o_pkt_drop     (pkt_drop),
      .o_pkt_sent     (pkt_sent)
  );

  // Running and settled in the cycle in which each counted sample or row
  // reached its stage. The tags were issued ahead of the timebase, so samples
  // and rows of later ticks are still in the pipeline at a stop and must not
  // count. They reach the buffer read and the lanes for up to SETTLE_CYCLES
  // cycles after it, and a load restarts the run in the next cycle, so we
  // count only once the run has lasted that long. A new run's first tag with
  // run set comes about 1000 cycles after its start.
  logic [SETTLE_W-1:0] run_age_r;
  logic settled;
  logic [RUNNING_HISTORY-1:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_age_r <= '0;
    end else if (!running) begin
      run_age_r <= '0;
    end else if (!settled) begin
      run_age_r <= run_age_r + 1'b1;
    end
  end

  assign settled = running && run_age_r == SETTLE_W'(SETTLE_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= {settled_r[RUNNING_HISTORY-2:0], settled};
    end
  end

  // Events into the counters
  always_comb begin
    events = '0;
    events.in_late = in_late;
    events.in_early = in_early;
    events.in_ts = in_ts;
    events.underrun = settled_r[UNDERRUN_LAG-1] ? underrun : '0;
    events.clamp = settled_r[CLAMP_LAG-1] ? clamp : '0;
    events.bf_sat = settled_r[BF_SAT_LAG-1] ? bf_sat : '0;
    events.rx_crc = rx_crc;
    events.rx_align = rx_align;
    events.rx_lane_ovf = rx_lane_ovf;
    events.up_missing = up_missing;
    events.up_stale = up_stale;
    events.up_full = up_full;
    events.up_mode = up_mode;
    events.up_match = up_match;
    events.frame_out = frame_out;
    events.tx_drop = tx_drop;
    events.pkt_drop = pkt_drop;
    events.pkt_sent = pkt_sent;
  end

  // Link domains: reset state seen in the core
  ngp_sync #(
      .WIDTH      (2),
      .STAGES     (2),
      .RESET_VALUE(2'b00)
  ) u_link_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async({~i_rx_rst_n, ~i_tx_rst_n}),
      .o_sync ({rx_in_reset, tx_in_reset})
  );

  assign unused_tb_running = tb_running;

  // Link transmitter
  ngp_link_tx u_link_tx (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_role    (role),
      .i_position(position),
      .i_width   (width),
      .i_row_tag (aligned_tag),
      .i_row     (aligned_row),
      .i_frame   (aligned_frame),
      .o_tx_drop (tx_drop),
      .i_tx_clk  (i_tx_clk),
      .i_tx_rst_n(i_tx_rst_n),
      .o_tx_data (o_tx_data),
      .o_tx_ctrl (o_tx_ctrl),
      .o_tx_valid(o_tx_valid)
  );

  // Assertions
`ifndef SYNTHESIS
  a_no_tready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_tready);
  a_tready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_in_tready);
  // The output valid is a register, so it is low from the edge after the one
  // that first samples the reset
  a_no_out_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_out_tvalid);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_tvalid && !i_out_tready |=> o_out_tvalid && $stable(
      o_out_tdata
  ) && $stable(
      o_out_tlast
  ));

  // Stop rule at the outputs. A frame that the aligner counts out reaches its
  // role's output whole, and no other frame does. In the tail it is closed or
  // was refused a slot at its first row, and the link transmitter ends it.
  localparam int TAIL_WRITER_LAG = 4;

  logic tail_role;
  logic link_role;

  assign tail_role = role == ROLE_SINGLE || role == ROLE_TAIL;
  assign link_role = role == ROLE_HEAD || role == ROLE_MIDDLE;

  a_tail_takes_emitted_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_out && tail_role |-> ##TAIL_WRITER_LAG (u_tail.finish || !u_tail.writing_r));

  a_tail_closes_only_emitted_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* TAIL_WRITER_LAG] ##1 u_tail.finish |-> $past(
      frame_out && tail_role, TAIL_WRITER_LAG
  ));

  a_link_takes_emitted_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_out && link_role |=> u_link_tx.last);

  a_link_ends_only_emitted_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && u_link_tx.last |-> $past(
      frame_out && link_role
  ));
`endif

endmodule
