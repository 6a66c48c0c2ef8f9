// Testbench top for the ingest, with its pipeline constants as outputs

module ngp_tb_ingest
  import ngp_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_in_tvalid,
    output logic                                     o_in_tready,
    input  logic        [                AXIS_W-1:0] i_in_tdata,
    input  logic        [               TUSER_W-1:0] i_in_tuser,
    input  logic                                     i_in_tlast,
    input  width_e                                   i_width,
    input  logic        [                TICK_W-1:0] i_tb,
    input  logic                                     i_accept,
    input  logic                                     i_epoch_pending,
    input  logic        [                TICK_W-1:0] i_epoch_tick,
    input  logic        [                MODE_W-1:0] i_mode_active,
    input  logic        [                MODE_W-1:0] i_mode_shadow,
    input  logic        [  NUM_ANT_4BIT*DELAY_W-1:0] i_delay_active,
    input  logic        [  NUM_ANT_4BIT*DELAY_W-1:0] i_delay_shadow,
    input  logic        [                      16:0] i_pwr_samples,
    input  tag_t                                     i_tag,
    output tag_t                                     o_tag,
    output ingest_out_t                              o_data,
    output logic                                     o_in_late,
    output logic                                     o_in_early,
    output logic                                     o_in_ts,
    output logic        [$clog2(NUM_ANT_4BIT+1)-1:0] o_underrun,
    output logic        [ NUM_AP_4BIT*COUNTER_W-1:0] o_power,
    output logic        [NUM_ANT_4BIT*COUNTER_W-1:0] o_flagcnt,
    output logic        [                       7:0] o_read_lag,
    output logic        [                       7:0] o_ingest_lat
);

  assign o_read_lag   = 8'(INGEST_READ_LAG);
  assign o_ingest_lat = 8'(INGEST_LAT);

  ngp_ingest dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_in_tvalid    (i_in_tvalid),
      .o_in_tready    (o_in_tready),
      .i_in_tdata     (i_in_tdata),
      .i_in_tuser     (i_in_tuser),
      .i_in_tlast     (i_in_tlast),
      .i_width        (i_width),
      .i_tb           (i_tb),
      .i_accept       (i_accept),
      .i_epoch_pending(i_epoch_pending),
      .i_epoch_tick   (i_epoch_tick),
      .i_mode_active  (i_mode_active),
      .i_mode_shadow  (i_mode_shadow),
      .i_delay_active (i_delay_active),
      .i_delay_shadow (i_delay_shadow),
      .i_pwr_samples  (i_pwr_samples),
      .i_tag          (i_tag),
      .i_sk_flag      ('0),
      .o_tag          (o_tag),
      .o_data         (o_data),
      .o_sk_data      (),
      .o_in_late      (o_in_late),
      .o_in_early     (o_in_early),
      .o_in_ts        (o_in_ts),
      .o_underrun     (o_underrun),
      .o_power        (o_power),
      .o_flagcnt      (o_flagcnt)
  );

endmodule
