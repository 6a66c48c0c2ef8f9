// One lane pair: antenna ANTENNA, slot SLOT, both polarizations.
// Each context runs its own modulo-1 counter, loaded from the shadow table at
// its first sample of every block. The counter works one cycle ahead of the
// window (on i_tag_next), so the offset is in a register when the window of
// its tick arrives. We then gather entry 16 + k, evaluate Horner in mu and
// apply the complex weight. With 4-bit input the gather takes the lane's half
// of the entry (half 0 in slots 0 and 1, half 1 in slots 2 and 3) and scales
// it to 20 bits. Each Horner multiply has a stage of its own, and the weight
// multiply is split over two stages by the halves of the weight.
module ngp_beam_lane
  import ngp_pkg::*;
#(
    parameter int ANTENNA = 0,
    parameter int SLOT = 0
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  tag_t           i_tag_next,
    input  tag_t           i_tag,
    input  width_e         i_width,
    input  window_t        i_window_x,
    input  window_t        i_window_y,
    input  lane_load_t     i_load,
    input  probe_req_t     i_probe,
    output lane_out_t      o_out_x,
    output lane_out_t      o_out_y,
    output logic           o_contrib,
    output logic           o_clamp,
    output probe_capture_t o_probe
);

  localparam int CTX_W = $clog2(NUM_CTX);

  localparam int ANT_W = $clog2(NUM_ANT);
  localparam int SLOT_W = $clog2(NUM_SLOT);
  localparam int BLOCK_POS_W = $clog2(SAMPLES_PER_BLOCK);
  localparam int TICK_LOW_W = BLOCK_POS_W + CTX_W;
  localparam int INDEX_W = $clog2(WINDOW_DEPTH);
  localparam int MODULO_W = OFFSET_W + RESIDUE_W;
  localparam int MU_LSB = RESIDUE_W - MU_W;

  // Horner step: a * mu with mu unsigned, then v + rnd_16 and sat_20
  localparam int HORNER_PRODUCT_W = BRANCH_W + MU_W + 1;
  localparam int HORNER_SUM_W = HORNER_PRODUCT_W + 1;
  localparam int HORNER_ROUND_W = HORNER_SUM_W - MU_W;

  // Weight: y * W, then rnd_17 and sat_16
  localparam int WEIGHT_SHIFT = 17;
  localparam int WEIGHT_PRODUCT_W = BRANCH_W + WEIGHT_W;
  localparam int WEIGHT_SUM_W = WEIGHT_PRODUCT_W + 1;
  localparam int WEIGHT_ROUND_W = WEIGHT_SUM_W - WEIGHT_SHIFT;

  // Weight halves: W = W_high * 2^9 + W_low, with W_low unsigned
  localparam int WEIGHT_LOW_W = WEIGHT_W / 2;
  localparam int WEIGHT_HIGH_W = WEIGHT_W - WEIGHT_LOW_W;
  localparam int PARTIAL_HIGH_W = BRANCH_W + WEIGHT_HIGH_W;
  localparam int PARTIAL_LOW_W = BRANCH_W + WEIGHT_LOW_W + 1;
  localparam int PART_SUM_HIGH_W = PARTIAL_HIGH_W + 1;
  localparam int PART_SUM_LOW_W = PARTIAL_LOW_W + 1;

  // Window half of a 4-bit lane
  localparam int LANE_HALF = SLOT / (NUM_SLOT / BRANCH_HALVES);
  localparam int HALF_SIGN_W = BRANCH_W - BRANCH_HALF_W - HALF_EXPAND_SHIFT;

  localparam logic [ANT_W-1:0] ANTENNA_ID = ANT_W'(ANTENNA);
  localparam logic [SLOT_W-1:0] SLOT_ID = SLOT_W'(SLOT);
  localparam logic [MU_W-1:0] MU_HALF = MU_W'(1) << (MU_W - 1);
  localparam logic signed [WEIGHT_SUM_W-1:0] WEIGHT_HALF = WEIGHT_SUM_W'(1) << (WEIGHT_SHIFT - 1);
  localparam logic signed [BRANCH_W-1:0] BRANCH_MAX = {1'b0, {(BRANCH_W - 1) {1'b1}}};
  localparam logic signed [BRANCH_W-1:0] BRANCH_MIN = {1'b1, {(BRANCH_W - 1) {1'b0}}};
  localparam logic signed [LANE_OUT_W-1:0] LANE_MAX = {1'b0, {(LANE_OUT_W - 1) {1'b1}}};
  localparam logic signed [LANE_OUT_W-1:0] LANE_MIN = {1'b1, {(LANE_OUT_W - 1) {1'b0}}};

  function automatic logic signed [BRANCH_W-1:0] horner_add(
      input logic signed [HORNER_PRODUCT_W-1:0] product, input logic signed [BRANCH_W-1:0] value);
    logic signed [  HORNER_SUM_W-1:0] sum;
    logic signed [HORNER_ROUND_W-1:0] rounded;
    // {v, 0x8000} is v * 2^16 plus the rounding half, so one add does both
    sum = HORNER_SUM_W'(product) + HORNER_SUM_W'($signed({value, MU_HALF}));
    rounded = HORNER_ROUND_W'(sum >>> MU_W);
    if (rounded > HORNER_ROUND_W'(BRANCH_MAX)) begin
      return BRANCH_MAX;
    end else if (rounded < HORNER_ROUND_W'(BRANCH_MIN)) begin
      return BRANCH_MIN;
    end
    return BRANCH_W'(rounded);
  endfunction

  // Branch value of a window field: its low 20 bits, or the lane's half times 256
  function automatic logic signed [BRANCH_W-1:0] expand(
      input logic [BRANCH_W-1:0] low, input logic [BRANCH_HALF_W-1:0] part, input logic select);
    return select ? {{HALF_SIGN_W{part[BRANCH_HALF_W-1]}}, part, {HALF_EXPAND_SHIFT{1'b0}}} : low;
  endfunction

  function automatic logic signed [LANE_OUT_W-1:0] weight_round(
      input logic signed [WEIGHT_SUM_W-1:0] sum);
    logic signed [WEIGHT_ROUND_W-1:0] rounded;
    rounded = WEIGHT_ROUND_W'(sum >>> WEIGHT_SHIFT);
    if (rounded > WEIGHT_ROUND_W'(LANE_MAX)) begin
      return LANE_MAX;
    end else if (rounded < WEIGHT_ROUND_W'(LANE_MIN)) begin
      return LANE_MIN;
    end
    return LANE_OUT_W'(rounded);
  endfunction

  // Context and block edge of the next tick
  logic [TICK_LOW_W-1:0] tick_low;
  logic [BLOCK_POS_W-1:0] block_pos;
  logic [CTX_W-1:0] ctx_mask;
  logic [CTX_W-1:0] ctx;
  logic tick_valid;
  logic block_edge;

  always_comb begin
    tick_low = i_tag_next.tick[TICK_LOW_W-1:0];
    block_pos = BLOCK_POS_W'(tick_low >> i_tag_next.mode);
    ctx_mask = CTX_W'((1 << i_tag_next.mode) - 1);
    ctx = tick_low[CTX_W-1:0] & ctx_mask;
    tick_valid = i_tag_next.valid;
    block_edge = tick_valid && block_pos == '0;
  end

  // Context tables
  logic [NUM_CTX-1:0] shadow_valid_r;
  logic [NUM_CTX-1:0] shadow_valid_nxt;
  logic signed [OFFSET_W-1:0] shadow_offset_r[NUM_CTX];
  logic [RESIDUE_W-1:0] shadow_residue_r[NUM_CTX];
  logic signed [STEP_W-1:0] shadow_step_r[NUM_CTX];
  weight_t shadow_weight_r[NUM_CTX][NUM_POL];
  logic [NUM_CTX-1:0] active_valid_r;
  logic [NUM_CTX-1:0] active_valid_nxt;
  logic signed [STEP_W-1:0] active_step_r[NUM_CTX];
  weight_t active_weight_r[NUM_CTX][NUM_POL];
  logic [MODULO_W-1:0] counter_r[NUM_CTX];

  // Table read at the edge, with the load of this cycle passed through
  logic load_hit;
  logic load_bypass;
  logic table_valid;
  logic signed [OFFSET_W-1:0] table_offset;
  logic [RESIDUE_W-1:0] table_residue;
  logic signed [STEP_W-1:0] table_step;
  weight_t table_weight[NUM_POL];

  always_comb begin
    load_hit = i_load.valid && i_load.antenna == ANTENNA_ID && i_load.slot == SLOT_ID;
    load_bypass = load_hit && i_load.ctx == ctx;
    if (load_bypass) begin
      table_valid = i_load.table_valid;
      table_offset = i_load.offset;
      table_residue = i_load.residue;
      table_step = i_load.step;
      table_weight[0] = i_load.weight_x;
      table_weight[1] = i_load.weight_y;
    end else begin
      table_valid = shadow_valid_r[ctx];
      table_offset = shadow_offset_r[ctx];
      table_residue = shadow_residue_r[ctx];
      table_step = shadow_step_r[ctx];
      table_weight = shadow_weight_r[ctx];
    end
  end

  // Modulo-1 counter
  logic [MODULO_W-1:0] counter_step;
  logic [MODULO_W-1:0] counter_nxt;

  always_comb begin
    counter_step = counter_r[ctx] - MODULO_W'(active_step_r[ctx]);
    if (block_edge) begin
      counter_nxt = {table_offset, table_residue};
    end else begin
      counter_nxt = counter_step;
    end
  end

  // The load of the previous tick is older than this edge, so the edge
  // consumes it even when both name the same context.
  always_comb begin
    shadow_valid_nxt = shadow_valid_r;
    active_valid_nxt = active_valid_r;
    if (load_hit) begin
      shadow_valid_nxt[i_load.ctx] = i_load.table_valid;
    end
    if (block_edge) begin
      shadow_valid_nxt[ctx] = 1'b0;
      active_valid_nxt[ctx] = table_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
      active_valid_r <= '0;
    end else begin
      shadow_valid_r <= shadow_valid_nxt;
      active_valid_r <= active_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_hit) begin
      shadow_offset_r[i_load.ctx] <= i_load.offset;
      shadow_residue_r[i_load.ctx] <= i_load.residue;
      shadow_step_r[i_load.ctx] <= i_load.step;
      shadow_weight_r[i_load.ctx][0] <= i_load.weight_x;
      shadow_weight_r[i_load.ctx][1] <= i_load.weight_y;
    end
    if (tick_valid) begin
      counter_r[ctx] <= counter_nxt;
    end
    if (block_edge) begin
      active_step_r[ctx]   <= table_step;
      active_weight_r[ctx] <= table_weight;
    end
  end

  // Count stage
  logic count_valid_nxt;
  logic count_valid_r;
  logic [CTX_W-1:0] count_ctx_r;
  logic signed [OFFSET_W-1:0] count_offset_r;
  logic [MU_W-1:0] count_mu_r;
  weight_t count_weight_nxt[NUM_POL];
  weight_t count_weight_r[NUM_POL];
  logic probe_hit_nxt;
  logic probe_hit_r;

  always_comb begin
    if (block_edge) begin
      count_valid_nxt  = table_valid;
      count_weight_nxt = table_weight;
    end else begin
      count_valid_nxt  = tick_valid && active_valid_r[ctx];
      count_weight_nxt = active_weight_r[ctx];
    end
    probe_hit_nxt = i_probe.armed && i_probe.antenna == ANTENNA_ID && i_probe.slot == SLOT_ID &&
        tick_valid && i_tag_next.tick == i_probe.tick;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
      probe_hit_r   <= 1'b0;
    end else begin
      count_valid_r <= count_valid_nxt;
      probe_hit_r   <= probe_hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    count_ctx_r <= ctx;
    count_offset_r <= counter_nxt[MODULO_W-1:RESIDUE_W];
    count_mu_r <= counter_nxt[RESIDUE_W-1:MU_LSB];
    count_weight_r <= count_weight_nxt;
  end

  // Window gather, in step with i_tag
  window_t window[NUM_POL];
  logic in_range;
  logic running;
  logic half_select;
  logic [INDEX_W-1:0] gather_index;
  logic gather_contrib_nxt;
  logic gather_contrib_r;
  logic clamp_nxt;
  logic clamp_r;
  window_entry_t gather_entry[NUM_POL];
  branch_t [NUM_BRANCH-1:0] gather_branch_nxt[NUM_POL];
  branch_t [NUM_BRANCH-1:0] gather_branch_r[NUM_POL];
  logic [NUM_POL-1:0] gather_flag_nxt;
  logic [NUM_POL-1:0] gather_flag_r;

  always_comb begin
    window[0] = i_window_x;
    window[1] = i_window_y;
    in_range = count_offset_r >= -OFFSET_W'(MAX_OFFSET) && count_offset_r <= OFFSET_W'(MAX_OFFSET);
    running = i_tag.valid && i_tag.run && count_valid_r;
    half_select = i_width == WIDTH_4BIT;
    gather_index = INDEX_W'(WINDOW_CENTRE) + count_offset_r[INDEX_W-1:0];
    gather_contrib_nxt = running && in_range;
    clamp_nxt = running && !in_range;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      gather_entry[pol] = window[pol][gather_index];
      if (half_select) begin
        gather_flag_nxt[pol] = gather_entry[pol].flag[LANE_HALF];
      end else begin
        gather_flag_nxt[pol] = gather_entry[pol].flag[0];
      end
      for (int r = 0; r < NUM_BRANCH; r++) begin
        branch_field_t field;
        field = gather_entry[pol].branch[r];
        gather_branch_nxt[pol][r].re = expand(
            field.re[BRANCH_W-1:0], field.re[LANE_HALF*BRANCH_HALF_W+:BRANCH_HALF_W], half_select);
        gather_branch_nxt[pol][r].im = expand(
            field.im[BRANCH_W-1:0], field.im[LANE_HALF*BRANCH_HALF_W+:BRANCH_HALF_W], half_select);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    gather_branch_r <= gather_branch_nxt;
    gather_flag_r   <= gather_flag_nxt;
  end

  // Probe capture
  probe_capture_t probe_nxt;
  probe_capture_t probe_r;

  always_comb begin
    probe_nxt = '0;
    if (probe_hit_r) begin
      probe_nxt.done = 1'b1;
      probe_nxt.ctx = count_ctx_r;
      probe_nxt.table_valid = count_valid_r;
      probe_nxt.clamped = count_valid_r && !in_range;
      // Without a table the counter holds nothing meaningful, so report zero
      if (count_valid_r) begin
        probe_nxt.offset = count_offset_r;
        probe_nxt.mu = count_mu_r;
        probe_nxt.weight_x = count_weight_r[0];
        probe_nxt.weight_y = count_weight_r[1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_r <= '0;
    end else begin
      probe_r <= probe_nxt;
    end
  end

  // Side pipelines: contribution, mu and weights
  localparam int STAGE_GATHER = 0;
  localparam int STAGE_BEAM = 6;
  localparam int STAGE_WEIGHTED = 8;
  localparam int STAGE_OUT = 9;

  if (LANE_LAT != STAGE_OUT + 1) begin : g_latency_check
    $error("LANE_LAT must equal the lane pipeline depth from i_tag");
  end

  logic contrib;
  logic [STAGE_OUT:STAGE_GATHER+1] contrib_r;
  // mu with a zero sign bit, ready for the signed multipliers
  logic signed [MU_W:0] mu_r[STAGE_GATHER:STAGE_BEAM-2];
  weight_t weight_r[STAGE_GATHER:STAGE_BEAM][NUM_POL];

  assign contrib = gather_contrib_r && gather_flag_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_contrib_r <= 1'b0;
      clamp_r <= 1'b0;
      contrib_r <= '0;
    end else begin
      gather_contrib_r <= gather_contrib_nxt;
      clamp_r <= clamp_nxt;
      contrib_r <= {contrib_r[STAGE_OUT-1:STAGE_GATHER+1], contrib};
    end
  end

  always_ff @(posedge i_clk) begin
    mu_r[STAGE_GATHER] <= {1'b0, count_mu_r};
    weight_r[STAGE_GATHER] <= count_weight_r;
    for (int stage = STAGE_GATHER + 1; stage <= STAGE_BEAM - 2; stage++) begin
      mu_r[stage] <= mu_r[stage-1];
    end
    for (int stage = STAGE_GATHER + 1; stage <= STAGE_BEAM; stage++) begin
      weight_r[stage] <= weight_r[stage-1];
    end
  end

  // Horner and weight of each polarization
  lane_out_t out_r[NUM_POL];

  for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
    branch_t v2_r;
    branch_t v1_r[1:3];
    branch_t v0_r[1:5];
    logic signed [HORNER_PRODUCT_W-1:0] product3_re_r;
    logic signed [HORNER_PRODUCT_W-1:0] product3_im_r;
    branch_t acc2_r;
    logic signed [HORNER_PRODUCT_W-1:0] product2_re_r;
    logic signed [HORNER_PRODUCT_W-1:0] product2_im_r;
    branch_t acc1_r;
    logic signed [HORNER_PRODUCT_W-1:0] product1_re_r;
    logic signed [HORNER_PRODUCT_W-1:0] product1_im_r;
    branch_t beam_r;
    weight_t weight;
    logic signed [WEIGHT_HIGH_W-1:0] weight_re_high;
    logic signed [WEIGHT_HIGH_W-1:0] weight_im_high;
    logic signed [WEIGHT_LOW_W:0] weight_re_low;
    logic signed [WEIGHT_LOW_W:0] weight_im_low;
    logic signed [PARTIAL_HIGH_W-1:0] re_re_high_r;
    logic signed [PARTIAL_HIGH_W-1:0] im_im_high_r;
    logic signed [PARTIAL_HIGH_W-1:0] re_im_high_r;
    logic signed [PARTIAL_HIGH_W-1:0] im_re_high_r;
    logic signed [PARTIAL_LOW_W-1:0] re_re_low_r;
    logic signed [PARTIAL_LOW_W-1:0] im_im_low_r;
    logic signed [PARTIAL_LOW_W-1:0] re_im_low_r;
    logic signed [PARTIAL_LOW_W-1:0] im_re_low_r;
    logic signed [PART_SUM_HIGH_W-1:0] out_re_high_r;
    logic signed [PART_SUM_HIGH_W-1:0] out_im_high_r;
    logic signed [PART_SUM_LOW_W-1:0] out_re_low_r;
    logic signed [PART_SUM_LOW_W-1:0] out_im_low_r;
    lane_out_t out_nxt;

    // Branches still to come, each held until its Horner step
    always_ff @(posedge i_clk) begin
      v2_r <= gather_branch_r[pol][2];
      v1_r[1] <= gather_branch_r[pol][1];
      v0_r[1] <= gather_branch_r[pol][0];
      for (int stage = 2; stage <= 3; stage++) begin
        v1_r[stage] <= v1_r[stage-1];
      end
      for (int stage = 2; stage <= 5; stage++) begin
        v0_r[stage] <= v0_r[stage-1];
      end
    end

    // a3 * mu
    always_ff @(posedge i_clk) begin
      product3_re_r <= gather_branch_r[pol][3].re * mu_r[0];
      product3_im_r <= gather_branch_r[pol][3].im * mu_r[0];
    end

    // a2 = sat_20(v2 + rnd_16(a3 * mu))
    always_ff @(posedge i_clk) begin
      acc2_r.re <= horner_add(product3_re_r, v2_r.re);
      acc2_r.im <= horner_add(product3_im_r, v2_r.im);
    end

    // a2 * mu
    always_ff @(posedge i_clk) begin
      product2_re_r <= acc2_r.re * mu_r[2];
      product2_im_r <= acc2_r.im * mu_r[2];
    end

    // a1 = sat_20(v1 + rnd_16(a2 * mu))
    always_ff @(posedge i_clk) begin
      acc1_r.re <= horner_add(product2_re_r, v1_r[3].re);
      acc1_r.im <= horner_add(product2_im_r, v1_r[3].im);
    end

    // a1 * mu
    always_ff @(posedge i_clk) begin
      product1_re_r <= acc1_r.re * mu_r[4];
      product1_im_r <= acc1_r.im * mu_r[4];
    end

    // y = sat_20(v0 + rnd_16(a1 * mu))
    always_ff @(posedge i_clk) begin
      beam_r.re <= horner_add(product1_re_r, v0_r[5].re);
      beam_r.im <= horner_add(product1_im_r, v0_r[5].im);
    end

    // Partial weight products, y * W_high and y * W_low
    assign weight = weight_r[STAGE_BEAM][pol];
    assign weight_re_high = weight.re[WEIGHT_W-1:WEIGHT_LOW_W];
    assign weight_im_high = weight.im[WEIGHT_W-1:WEIGHT_LOW_W];
    assign weight_re_low = $signed({1'b0, weight.re[WEIGHT_LOW_W-1:0]});
    assign weight_im_low = $signed({1'b0, weight.im[WEIGHT_LOW_W-1:0]});

    always_ff @(posedge i_clk) begin
      re_re_high_r <= beam_r.re * weight_re_high;
      im_im_high_r <= beam_r.im * weight_im_high;
      re_im_high_r <= beam_r.re * weight_im_high;
      im_re_high_r <= beam_r.im * weight_re_high;
      re_re_low_r  <= beam_r.re * weight_re_low;
      im_im_low_r  <= beam_r.im * weight_im_low;
      re_im_low_r  <= beam_r.re * weight_im_low;
      im_re_low_r  <= beam_r.im * weight_re_low;
    end

    // Complex sums of each half
    always_ff @(posedge i_clk) begin
      out_re_high_r <= PART_SUM_HIGH_W'(re_re_high_r) - PART_SUM_HIGH_W'(im_im_high_r);
      out_im_high_r <= PART_SUM_HIGH_W'(re_im_high_r) + PART_SUM_HIGH_W'(im_re_high_r);
      out_re_low_r  <= PART_SUM_LOW_W'(re_re_low_r) - PART_SUM_LOW_W'(im_im_low_r);
      out_im_low_r  <= PART_SUM_LOW_W'(re_im_low_r) + PART_SUM_LOW_W'(im_re_low_r);
    end

    // z = sat_16(rnd_17(y * W)), zero when the pair does not contribute
    always_comb begin
      out_nxt = '0;
      if (contrib_r[STAGE_WEIGHTED]) begin
        out_nxt.re = weight_round((WEIGHT_SUM_W'(out_re_high_r) <<< WEIGHT_LOW_W) +
                                  WEIGHT_SUM_W'(out_re_low_r) + WEIGHT_HALF);
        out_nxt.im = weight_round((WEIGHT_SUM_W'(out_im_high_r) <<< WEIGHT_LOW_W) +
                                  WEIGHT_SUM_W'(out_im_low_r) + WEIGHT_HALF);
      end
    end

    always_ff @(posedge i_clk) begin
      out_r[pol] <= out_nxt;
    end
  end

  assign o_out_x   = out_r[0];
  assign o_out_y   = out_r[1];
  assign o_contrib = contrib_r[STAGE_OUT];
  assign o_clamp   = clamp_r;
  assign o_probe   = probe_r;

  // Assertions
`ifndef SYNTHESIS
  // Shadow order, tracked on the window tag: a context's shadow may be
  // written only after that context has loaded it in the current block.
  logic [TICK_LOW_W-1:0] check_low;
  logic [CTX_W-1:0] check_ctx;
  logic check_start;
  logic check_edge;
  logic check_follows;
  logic [NUM_CTX-1:0] loaded_now;
  logic [NUM_CTX-1:0] loaded_r;
  logic tracking_now;
  logic tracking_r;
  logic last_valid_r;
  logic [TICK_W-1:0] last_tick_r;

  always_comb begin
    check_low = i_tag.tick[TICK_LOW_W-1:0];
    check_ctx = check_low[CTX_W-1:0] & CTX_W'((1 << i_tag.mode) - 1);
    check_edge = i_tag.valid && BLOCK_POS_W'(check_low >> i_tag.mode) == '0;
    check_start = check_edge && check_ctx == '0;
    check_follows = i_tag.valid && last_valid_r && i_tag.tick == last_tick_r + 1;
    if (check_start) begin
      loaded_now   = NUM_CTX'(1);
      tracking_now = 1'b1;
    end else begin
      loaded_now = loaded_r;
      if (check_edge) begin
        loaded_now[check_ctx] = 1'b1;
      end
      tracking_now = tracking_r && check_follows;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
      tracking_r <= 1'b0;
      last_valid_r <= 1'b0;
      last_tick_r <= '0;
    end else begin
      loaded_r <= loaded_now;
      tracking_r <= tracking_now;
      last_valid_r <= i_tag.valid;
      last_tick_r <= i_tag.tick;
    end
  end

  a_shadow_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_hit && tracking_now |-> loaded_now[i_load.ctx])
  else $error("shadow of context %0d written before it was loaded", i_load.ctx);

  // With 8-bit input a field holds its branch value sign-extended. An entry
  // that is not, yet contributes, was written by filters of the other width.
  logic gather_extended;

  always_comb begin
    gather_extended = 1'b1;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int r = 0; r < NUM_BRANCH; r++) begin
        gather_extended &= gather_entry[pol].branch[r].re == BRANCH_FIELD_W'($signed(
            gather_entry[pol].branch[r].re[BRANCH_W-1:0]
        ));
        gather_extended &= gather_entry[pol].branch[r].im == BRANCH_FIELD_W'($signed(
            gather_entry[pol].branch[r].im[BRANCH_W-1:0]
        ));
      end
    end
  end

  a_field_8bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !half_select && gather_contrib_nxt && gather_flag_nxt == '0 |-> gather_extended)
  else $error("8-bit window field not sign-extended");
`endif

  // Schedule
  a_load_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load.valid |-> i_tag.valid && i_load.tick == i_tag.tick)
  else $error("load tick does not match the lane tag");

  a_load_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load.valid |-> i_load.ctx <= CTX_W'((1 << i_tag.mode) - 1))
  else $error("load for a context beyond the current mode");

  a_tag_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_next.valid |=> i_tag == $past(
      i_tag_next
  ))
  else $error("i_tag_next does not lead i_tag by one cycle");

  // Outputs
  // The output register takes no reset and loads from the contribution bit
  // of the cycle before, also at a reset edge
  a_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$past(contrib_r[STAGE_WEIGHTED]) |-> o_out_x == '0 && o_out_y == '0)
  else $error("lane output not zero without a contribution");

  a_clamp_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_clamp |-> $past(
      i_tag.run && i_tag.valid
  ))
  else $error("clamp counted outside a running tick");

  a_probe_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_probe.done |=> !o_probe.done)
  else $error("probe done longer than one cycle");

  a_probe_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* 2] ##1 o_probe.done |-> $past(
      i_probe.antenna == ANTENNA_ID && i_probe.slot == SLOT_ID, 2
  ))
  else $error("probe captured by an unselected lane pair");

endmodule
