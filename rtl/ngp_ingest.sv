// Input stream ingest with the coarse delay buffers
//
// The write side checks and stamps each input beat, the statistics take the
// written beats, and the coarse delay buffers hold them until the schedule
// tag reads them back. Here we also keep the buffer index offset, which
// carries the index across an epoch so that a sample written in time is never
// lost to a mode change.
module ngp_ingest
  import ngp_pkg::*;
#(
    localparam int PWR_SAMPLES_W = 17
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_in_tvalid,
    output logic                                                    o_in_tready,
    input  logic        [                AXIS_W-1:0]                i_in_tdata,
    input  logic        [               TUSER_W-1:0]                i_in_tuser,
    input  logic                                                    i_in_tlast,
    input  width_e                                                  i_width,
    input  logic        [                TICK_W-1:0]                i_tb,
    input  logic                                                    i_accept,
    input  logic                                                    i_epoch_pending,
    input  logic        [                TICK_W-1:0]                i_epoch_tick,
    input  logic        [                MODE_W-1:0]                i_mode_active,
    input  logic        [                MODE_W-1:0]                i_mode_shadow,
    input  logic        [          NUM_ANT_4BIT-1:0][  DELAY_W-1:0] i_delay_active,
    input  logic        [          NUM_ANT_4BIT-1:0][  DELAY_W-1:0] i_delay_shadow,
    input  logic        [         PWR_SAMPLES_W-1:0]                i_pwr_samples,
    input  tag_t                                                    i_tag,
    input  logic        [          NUM_ANT_4BIT-1:0]                i_sk_flag,
    output tag_t                                                    o_tag,
    output ingest_out_t                                             o_data,
    output ingest_out_t                                             o_sk_data,
    output logic                                                    o_in_late,
    output logic                                                    o_in_early,
    output logic                                                    o_in_ts,
    output logic        [$clog2(NUM_ANT_4BIT+1)-1:0]                o_underrun,
    output logic        [           NUM_AP_4BIT-1:0][COUNTER_W-1:0] o_power,
    output logic        [          NUM_ANT_4BIT-1:0][COUNTER_W-1:0] o_flagcnt
);

  localparam int INDEX_W = $clog2(COARSE_DEPTH);
  localparam int STAMP_TAG_W = 30;
  localparam int STAMP_TAG_LSB = 3;

  // The source is never stalled, and the first cycle after reset accepts
  assign o_in_tready = i_rst_n;

  // Buffer index offset
  // Entry i(s) = (s >> m) + offset. At an epoch the new offset keeps
  // i(E) unchanged. E is a multiple of 512, so the offset stays a multiple of
  // 64 and every epoch and start tick has an even index, which the mode 0
  // read pairs rely on. The new value is taken from the cycle before the
  // epoch stops pending, as the active mode changes in the same cycle.
  logic               pending_r;
  logic [INDEX_W-1:0] offset_active_r;
  logic [INDEX_W-1:0] offset_shadow_r;
  logic [INDEX_W-1:0] offset_active;
  logic [INDEX_W-1:0] offset_shadow;

  always_comb begin
    offset_active = (pending_r && !i_epoch_pending) ? offset_shadow_r : offset_active_r;
    offset_shadow = offset_active + INDEX_W'(i_epoch_tick >> i_mode_active) -
        INDEX_W'(i_epoch_tick >> i_mode_shadow);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      offset_active_r <= '0;
      offset_shadow_r <= '0;
    end else begin
      pending_r <= i_epoch_pending;
      offset_active_r <= offset_active;
      offset_shadow_r <= offset_shadow;
    end
  end

  // Input checks
  logic                      wr_valid;
  width_e                    wr_width;
  logic   [     INDEX_W-1:0] wr_index;
  logic   [ STAMP_TAG_W-1:0] wr_stamp_tag;
  logic   [NUM_ANT_4BIT-1:0] wr_flag;
  logic   [      AXIS_W-1:0] wr_data;

  ngp_ingest_write #(
      .INDEX_W(INDEX_W),
      .STAMP_TAG_W(STAMP_TAG_W),
      .STAMP_TAG_LSB(STAMP_TAG_LSB)
  ) u_write (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_in_tvalid    (i_in_tvalid),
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
      .i_offset_active(offset_active),
      .i_offset_shadow(offset_shadow),
      .o_wr_valid     (wr_valid),
      .o_wr_width     (wr_width),
      .o_wr_index     (wr_index),
      .o_wr_stamp_tag (wr_stamp_tag),
      .o_wr_flag      (wr_flag),
      .o_wr_data      (wr_data),
      .o_in_late      (o_in_late),
      .o_in_early     (o_in_early),
      .o_in_ts        (o_in_ts)
  );

  // Power and flag counts
  ngp_ingest_stats u_stats (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_valid   (wr_valid),
      .i_wr_width   (wr_width),
      .i_wr_flag    (wr_flag),
      .i_wr_data    (wr_data),
      .i_pwr_samples(i_pwr_samples),
      .o_power      (o_power),
      .o_flagcnt    (o_flagcnt)
  );

  // Buffers and read side
  ngp_coarse_delay #(
      .INDEX_W(INDEX_W),
      .STAMP_TAG_W(STAMP_TAG_W),
      .STAMP_TAG_LSB(STAMP_TAG_LSB)
  ) u_coarse_delay (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wr_valid     (wr_valid),
      .i_wr_width     (wr_width),
      .i_wr_index     (wr_index),
      .i_wr_stamp_tag (wr_stamp_tag),
      .i_wr_flag      (wr_flag),
      .i_wr_data      (wr_data),
      .i_width        (i_width),
      .i_epoch_pending(i_epoch_pending),
      .i_tag          (i_tag),
      .i_delay_active (i_delay_active),
      .i_delay_shadow (i_delay_shadow),
      .i_offset_active(offset_active),
      .i_offset_shadow(offset_shadow),
      .i_sk_flag      (i_sk_flag),
      .o_tag          (o_tag),
      .o_data         (o_data),
      .o_sk_data      (o_sk_data),
      .o_underrun     (o_underrun)
  );

  // Assertions
  a_ready_out_of_reset :
  assert property (@(posedge i_clk) o_in_tready == i_rst_n)
  else $error("TREADY low outside reset");

  a_offset_multiple_of_64 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offset_active[5:0] == '0)
  else $error("buffer index offset is not a multiple of 64");

  a_tag_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* INGEST_LAT] ##1 $past(
      i_tag.valid, INGEST_LAT
  ) && o_tag.valid |-> o_tag.tick == $past(
      i_tag.tick, INGEST_LAT
  ))
  else $error("output tag is not the input tag delayed INGEST_LAT cycles");

endmodule
