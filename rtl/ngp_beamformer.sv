// Beamformer datapath: ingest, branch filters, beam lanes and adder trees.
// Rows leave one register after the adder trees, where we also sum the
// per-beam counts and the input-missing flag of each frame. The lanes take a
// copy of their tag one cycle early from the ingest tag, because their
// counters run a cycle ahead of the windows.
module ngp_beamformer
  import ngp_pkg::*;
(
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    // Input stream
    input  logic                                                        i_in_tvalid,
    output logic                                                        o_in_tready,
    input  logic           [                 AXIS_W-1:0]                i_in_tdata,
    input  logic           [                TUSER_W-1:0]                i_in_tuser,
    input  logic                                                        i_in_tlast,
    // Settings
    input  width_e                                                      i_width,
    input  logic           [                 TICK_W-1:0]                i_tb,
    input  logic                                                        i_accept,
    input  logic                                                        i_epoch_pending,
    input  logic           [                 TICK_W-1:0]                i_epoch_tick,
    input  logic           [                 MODE_W-1:0]                i_mode_active,
    input  logic           [                 MODE_W-1:0]                i_mode_shadow,
    input  logic           [           NUM_ANT_4BIT-1:0][  DELAY_W-1:0] i_delay_active,
    input  logic           [           NUM_ANT_4BIT-1:0][  DELAY_W-1:0] i_delay_shadow,
    input  logic           [               NUM_COEF-1:0][   COEF_W-1:0] i_coef_active,
    input  logic           [               NUM_COEF-1:0][   COEF_W-1:0] i_coef_shadow,
    input  logic           [                       16:0]                i_pwr_samples,
    // Schedule, lane loads and probe
    input  tag_t                                                        i_tag,
    input  lane_load_t                                                  i_load,
    input  probe_req_t                                                  i_probe,
    // Spectral-kurtosis flags in, raw read samples out
    input  logic           [           NUM_ANT_4BIT-1:0]                i_sk_flag,
    output ingest_out_t                                                 o_sk_data,
    // Rows
    output tag_t                                                        o_row_tag,
    output row_t                                                        o_row,
    output frame_info_t                                                 o_frame,
    // Events and statistics
    output logic                                                        o_in_late,
    output logic                                                        o_in_early,
    output logic                                                        o_in_ts,
    output logic           [ $clog2(NUM_ANT_4BIT+1)-1:0]                o_underrun,
    output logic           [$clog2(NUM_LANE_PAIR+1)-1:0]                o_clamp,
    output logic           [  $clog2(NUM_AP_4BIT+1)-1:0]                o_bf_sat,
    output logic           [            NUM_AP_4BIT-1:0][COUNTER_W-1:0] o_power,
    output logic           [           NUM_ANT_4BIT-1:0][COUNTER_W-1:0] o_flagcnt,
    output probe_capture_t                                              o_probe
);

  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int FRAME_POS_W = $clog2(FRAME_TICKS);
  localparam int CLAMP_W = $clog2(NUM_LANE_PAIR + 1);
  localparam int SAT_W = $clog2(NUM_AP_4BIT + 1);
  localparam int COUNT_GROUP = 8;
  localparam int MISSING_DELAY = BF_LAT + LANE_LAT + TREE_LAT;

  // Ingest
  tag_t ingest_tag;
  ingest_out_t ingest_data;

  ngp_ingest u_ingest (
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
      .i_sk_flag      (i_sk_flag),
      .o_tag          (ingest_tag),
      .o_data         (ingest_data),
      .o_sk_data      (o_sk_data),
      .o_in_late      (o_in_late),
      .o_in_early     (o_in_early),
      .o_in_ts        (o_in_ts),
      .o_underrun     (o_underrun),
      .o_power        (o_power),
      .o_flagcnt      (o_flagcnt)
  );

  // Branch filters
  tag_t filter_tag[NUM_AP];
  logic [NUM_AP-1:0][BRANCH_HALVES-1:0] filter_sat;
  window_t window[NUM_AP];

  for (genvar ap = 0; ap < NUM_AP; ap++) begin : g_filter
    ngp_branch_filter u_filter (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_tag          (ingest_tag),
        .i_strobe       (ingest_data.strobe),
        .i_sample       (ingest_data.sample[ap]),
        .i_width        (i_width),
        .i_flag         (ingest_data.flag[ap]),
        .o_sat          (filter_sat[ap]),
        .i_epoch_pending(i_epoch_pending),
        .i_coef_active  (i_coef_active),
        .i_coef_shadow  (i_coef_shadow),
        .o_tag          (filter_tag[ap]),
        .o_window       (window[ap])
    );
  end

  // Lane tags
  tag_t lane_tag;
  tag_t lane_tag_next;

  assign lane_tag = filter_tag[0];

  ngp_tag_delay #(
      .DELAY(BF_LAT - 1)
  ) u_lane_tag_next (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  (ingest_tag),
      .o_tag  (lane_tag_next)
  );

  // Beam lanes
  lane_out_t [NUM_ANT-1:0] tree_lane[NUM_SLOT][NUM_POL];
  logic [NUM_ANT-1:0] tree_contrib[NUM_SLOT];
  logic [NUM_LANE_PAIR-1:0] lane_clamp;
  probe_capture_t lane_probe[NUM_LANE_PAIR];

  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_antenna
    for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_slot
      ngp_beam_lane #(
          .ANTENNA(antenna),
          .SLOT   (slot)
      ) u_lane (
          .i_clk     (i_clk),
          .i_rst_n   (i_rst_n),
          .i_tag_next(lane_tag_next),
          .i_tag     (lane_tag),
          .i_width   (i_width),
          .i_window_x(window[NUM_POL*antenna]),
          .i_window_y(window[NUM_POL*antenna+1]),
          .i_load    (i_load),
          .i_probe   (i_probe),
          .o_out_x   (tree_lane[slot][0][antenna]),
          .o_out_y   (tree_lane[slot][1][antenna]),
          .o_contrib (tree_contrib[slot][antenna]),
          .o_clamp   (lane_clamp[NUM_SLOT*antenna+slot]),
          .o_probe   (lane_probe[NUM_SLOT*antenna+slot])
      );
    end
  end

  // Adder trees
  sum_t tree_sum[NUM_SLOT][NUM_POL];
  logic [COUNT_W-1:0] tree_count[NUM_SLOT][NUM_POL];
  tag_t tree_tag;

  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_tree_slot
    for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_tree_pol
      ngp_adder_tree u_tree (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_lane   (tree_lane[slot][pol]),
          .i_contrib(tree_contrib[slot]),
          .o_sum    (tree_sum[slot][pol]),
          .o_count  (tree_count[slot][pol])
      );
    end
  end

  ngp_tag_delay #(
      .DELAY(LANE_LAT + TREE_LAT)
  ) u_tree_tag (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_tag  (lane_tag),
      .o_tag  (tree_tag)
  );

  // Missing input, carried along with the rows
  logic missing_tick;
  logic [MISSING_DELAY-1:0] missing_r;

  assign missing_tick = ingest_tag.valid && ingest_tag.run && ingest_data.strobe &&
      ingest_data.missing_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      missing_r <= '0;
    end else begin
      missing_r <= {missing_r[MISSING_DELAY-2:0], missing_tick};
    end
  end

  // Frame sums
  logic frame_first;
  logic [CTX_W-1:0] row_ctx;
  logic [NUM_BEAM-1:0][COUNT_SUM_W-1:0] count_sum_nxt;
  logic [NUM_BEAM-1:0][COUNT_SUM_W-1:0] count_sum_r;
  logic frame_missing_nxt;
  logic frame_missing_r;

  always_comb begin
    frame_first = tree_tag.tick[FRAME_POS_W-1:0] == '0;
    row_ctx = tree_tag.tick[CTX_W-1:0] & CTX_W'((1 << tree_tag.mode) - 1);
    for (int beam = 0; beam < NUM_BEAM; beam++) begin
      count_sum_nxt[beam] = frame_first ? '0 : count_sum_r[beam];
      if (beam / NUM_SLOT == int'(row_ctx)) begin
        count_sum_nxt[beam] += COUNT_SUM_W'(tree_count[beam%NUM_SLOT][0]);
      end
    end
    frame_missing_nxt = (!frame_first && frame_missing_r) || missing_r[MISSING_DELAY-1];
  end

  // Row output
  tag_t row_tag_r;
  row_t row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_tag_r <= '0;
      frame_missing_r <= 1'b0;
    end else begin
      row_tag_r <= tree_tag;
      frame_missing_r <= frame_missing_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    count_sum_r <= count_sum_nxt;
    for (int slot = 0; slot < NUM_SLOT; slot++) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        row_r[NUM_POL*slot+pol] <= tree_sum[slot][pol];
      end
    end
  end

  assign o_row_tag = row_tag_r;
  assign o_row = row_r;

  always_comb begin
    o_frame = '0;
    o_frame.input_missing = frame_missing_r;
    o_frame.upstream_missing = 1'b0;
    o_frame.chips = 5'd1;
    o_frame.count_sum = count_sum_r;
  end

  // Clamp events, counted in two stages after the lane's own register
  ngp_event_count #(
      .IN_W (NUM_LANE_PAIR),
      .GROUP(COUNT_GROUP),
      .OUT_W(CLAMP_W)
  ) u_clamp_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(lane_clamp),
      .o_count(o_clamp)
  );

  // Saturated halves, counted in two stages after the filters' own register
  ngp_event_count #(
      .IN_W (NUM_AP * BRANCH_HALVES),
      .GROUP(COUNT_GROUP),
      .OUT_W(SAT_W)
  ) u_sat_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(filter_sat),
      .o_count(o_bf_sat)
  );

  // Probe: only the selected lane pair reports, so an OR merges them
  probe_capture_t probe_nxt;
  probe_capture_t probe_r;

  always_comb begin
    probe_nxt = '0;
    for (int lane = 0; lane < NUM_LANE_PAIR; lane++) begin
      probe_nxt |= lane_probe[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r <= '0;
    end else begin
      probe_r <= probe_nxt;
    end
  end

  assign o_probe = probe_r;

  // Assertions
`ifndef SYNTHESIS
  // A frame is whole when every one of its rows was running
  logic frame_whole_nxt;
  logic frame_whole_r;
  logic frame_last;
  logic [NUM_LANE_PAIR-1:0] probe_done;
  int unsigned beams_used;
  int unsigned samples_per_frame;

  always_comb begin
    if (frame_first) begin
      frame_whole_nxt = tree_tag.valid && tree_tag.run;
    end else begin
      frame_whole_nxt = frame_whole_r && tree_tag.valid && tree_tag.run;
    end
    frame_last = o_row_tag.valid && o_row_tag.tick[FRAME_POS_W-1:0] == '1 && frame_whole_r;
    beams_used = NUM_SLOT << o_row_tag.mode;
    samples_per_frame = FRAME_TICKS >> o_row_tag.mode;
    for (int lane = 0; lane < NUM_LANE_PAIR; lane++) begin
      probe_done[lane] = lane_probe[lane].done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_whole_r <= 1'b0;
    end else begin
      frame_whole_r <= frame_whole_nxt;
    end
  end

  for (genvar beam = 0; beam < NUM_BEAM; beam++) begin : g_check_beam
    a_count_sum_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_last |-> (beam >= beams_used ? o_frame.count_sum[beam] == '0 :
                      o_frame.count_sum[beam] <= COUNT_SUM_W'(samples_per_frame * NUM_ANT)))
    else $error("count sum of beam %0d out of range", beam);
  end

  // The clamp count leaves exactly CLAMP_LAG cycles after the lanes' offset
  // checks, so the top's running history lines up with it
  logic [NUM_LANE_PAIR-1:0] clamp_checked;

  for (genvar antenna = 0; antenna < NUM_ANT; antenna++) begin : g_clamp_antenna
    for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_clamp_slot
      assign clamp_checked[NUM_SLOT*antenna+slot] = g_antenna[antenna].g_slot[slot].u_lane.clamp_nxt;
    end
  end

  a_clamp_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* CLAMP_LAG] |=> 32'(o_clamp) == $countones(
      $past(clamp_checked, CLAMP_LAG)
  ))
  else $error("clamp count out of step with CLAMP_LAG");

  // The saturation count leaves BF_SAT_LAG cycles after the coarse delay read
  // of its sample, so the top's running history lines up with it
  a_bf_sat_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* BF_SAT_LAG - INGEST_LAT] ##1 o_bf_sat != '0 |-> $past(
      ingest_data.strobe && ingest_tag.run && i_width == WIDTH_4BIT, BF_SAT_LAG - INGEST_LAT
  ))
  else $error("saturation count not %0d cycles after a running 4-bit sample", BF_SAT_LAG);

  a_probe_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(probe_done))
  else $error("more than one lane pair captured the probe");
`endif

  for (genvar ap = 1; ap < NUM_AP; ap++) begin : g_check_filter
    a_filter_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) filter_tag[ap] == filter_tag[0])
    else $error("branch filter %0d out of step", ap);
  end

  for (genvar slot = 0; slot < NUM_SLOT; slot++) begin : g_check_slot
    a_count_pol :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tree_count[slot][1] == tree_count[slot][0])
    else $error("slot %0d counts differ between polarizations", slot);
  end

  a_idle_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_tag.valid && !o_row_tag.run |-> o_row == '0)
  else $error("row not zero outside a running tick");

endmodule
