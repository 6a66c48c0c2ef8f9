// Farrow branch filters and history window of one AP
//
// The eight taps shift in a new sample on every strobe. In the next cycles we
// form the 64 products of the four branches for I and Q, add them in a
// two-stage tree, round and saturate, and shift the result into the 32-entry
// window. A restart flags every tap and window entry that is already held.
module ngp_branch_filter
  import ngp_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  tag_t                               i_tag,
    input  logic                               i_strobe,
    input  sample_t                            i_sample,
    input  width_e                             i_width,
    input  logic    [BRANCH_HALVES-1:0]        i_flag,
    output logic    [BRANCH_HALVES-1:0]        o_sat,
    input  logic    [NUM_COEF-1:0][COEF_W-1:0] i_coef_active,
    input  logic    [NUM_COEF-1:0][COEF_W-1:0] i_coef_shadow,
    output tag_t                               o_tag,
    output window_t                            o_window
);

  localparam int STAGES = 5;
  localparam int PRODUCT_W = COEF_W + SAMPLE_W;
  localparam int PAIR_W = PRODUCT_W + 1;
  localparam int HALF_W = PRODUCT_W + 2;
  localparam int TOTAL_W = PRODUCT_W + 3;
  localparam int ROUND_SHIFT = 8;
  localparam int ROUNDED_W = TOTAL_W - ROUND_SHIFT;
  localparam int HALF_TAPS = NUM_TAP / 2;
  localparam int NUM_HALF = 2;
  localparam int NUM_COMP = 2;
  localparam int COMP_I = 0;
  localparam int COMP_Q = 1;
  localparam logic signed [TOTAL_W-1:0] ROUND_BIAS = TOTAL_W'(1 << (ROUND_SHIFT - 1));
  localparam logic signed [BRANCH_W-1:0] BRANCH_MAX = {1'b0, {(BRANCH_W - 1) {1'b1}}};
  localparam logic signed [BRANCH_W-1:0] BRANCH_MIN = {1'b1, {(BRANCH_W - 1) {1'b0}}};

  if (BF_LAT != STAGES) begin : g_latency_check
    $error("BF_LAT must equal the branch filter pipeline depth");
  end

  // Tag pipeline
  tag_t [STAGES-1:0] tag_r;
  logic [STAGES-1:0] strobe_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
      strobe_r <= '0;
    end else begin
      tag_r <= {tag_r[STAGES-2:0], i_tag};
      strobe_r <= {strobe_r[STAGES-2:0], i_strobe};
    end
  end

  assign o_tag = tag_r[STAGES-1];

  // Tap line
  sample_t [NUM_TAP-1:0] tap_r;
  sample_t [NUM_TAP-1:0] tap_nxt;
  logic    [NUM_TAP-1:0] tap_flag_r;
  logic    [NUM_TAP-1:0] tap_flag_nxt;

  always_comb begin
    tap_nxt = tap_r;
    tap_flag_nxt = tap_flag_r | {NUM_TAP{i_tag.restart}};
    if (i_strobe) begin
      tap_nxt = {tap_r[NUM_TAP-2:0], i_sample};
      tap_flag_nxt = {tap_flag_nxt[NUM_TAP-2:0], i_flag[0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_flag_r <= '1;
    end else begin
      tap_flag_r <= tap_flag_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    tap_r <= tap_nxt;
  end

  // Products
  logic signed [PRODUCT_W-1:0] product_r      [NUM_COMP][NUM_BRANCH][NUM_TAP];
  logic signed [PRODUCT_W-1:0] product_nxt    [NUM_COMP][NUM_BRANCH][NUM_TAP];
  logic                        product_flag_r;

  always_comb begin
    for (int r = 0; r < NUM_BRANCH; r++) begin
      for (int k = 0; k < NUM_TAP; k++) begin
        logic signed [COEF_W-1:0] coef;
        coef = tag_r[0].staged ? i_coef_shadow[NUM_TAP*r+k] : i_coef_active[NUM_TAP*r+k];
        product_nxt[COMP_I][r][k] = coef * tap_r[k].re;
        product_nxt[COMP_Q][r][k] = coef * tap_r[k].im;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= product_nxt;
    product_flag_r <= |tap_flag_r;
  end

  // First two adder levels
  logic signed [HALF_W-1:0] half_r      [NUM_COMP][NUM_BRANCH][NUM_HALF];
  logic signed [HALF_W-1:0] half_nxt    [NUM_COMP][NUM_BRANCH][NUM_HALF];
  logic                     half_flag_r;

  always_comb begin
    for (int c = 0; c < NUM_COMP; c++) begin
      for (int r = 0; r < NUM_BRANCH; r++) begin
        for (int h = 0; h < NUM_HALF; h++) begin
          logic signed [PAIR_W-1:0] low_pair;
          logic signed [PAIR_W-1:0] high_pair;
          low_pair = PAIR_W'(product_r[c][r][HALF_TAPS*h]) +
              PAIR_W'(product_r[c][r][HALF_TAPS*h+1]);
          high_pair = PAIR_W'(product_r[c][r][HALF_TAPS*h+2]) +
              PAIR_W'(product_r[c][r][HALF_TAPS*h+3]);
          half_nxt[c][r][h] = HALF_W'(low_pair) + HALF_W'(high_pair);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    half_r <= half_nxt;
    half_flag_r <= product_flag_r;
  end

  // Final add, round and saturate
  branch_t [NUM_BRANCH-1:0] result_r;
  branch_t [NUM_BRANCH-1:0] result_nxt;
  logic                     result_flag_r;

  always_comb begin
    for (int c = 0; c < NUM_COMP; c++) begin
      for (int r = 0; r < NUM_BRANCH; r++) begin
        logic signed [  TOTAL_W-1:0] total;
        logic signed [ROUNDED_W-1:0] rounded;
        logic signed [ BRANCH_W-1:0] value;
        total   = TOTAL_W'(half_r[c][r][0]) + TOTAL_W'(half_r[c][r][1]) + ROUND_BIAS;
        rounded = ROUNDED_W'(total >>> ROUND_SHIFT);
        if (rounded > ROUNDED_W'(BRANCH_MAX)) begin
          value = BRANCH_MAX;
        end else if (rounded < ROUNDED_W'(BRANCH_MIN)) begin
          value = BRANCH_MIN;
        end else begin
          value = rounded[BRANCH_W-1:0];
        end
        if (c == COMP_I) begin
          result_nxt[r].re = value;
        end else begin
          result_nxt[r].im = value;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    result_r <= result_nxt;
    result_flag_r <= half_flag_r;
  end

  // History window
  branch_t [WINDOW_DEPTH-1:0][NUM_BRANCH-1:0] window_branch_r;
  branch_t [WINDOW_DEPTH-1:0][NUM_BRANCH-1:0] window_branch_nxt;
  logic    [WINDOW_DEPTH-1:0]                 window_flag_r;
  logic    [WINDOW_DEPTH-1:0]                 window_flag_nxt;
  logic                                       window_strobe;
  logic                                       window_restart;

  assign window_strobe  = strobe_r[STAGES-2];
  assign window_restart = tag_r[STAGES-2].restart;

  always_comb begin
    window_branch_nxt = window_branch_r;
    window_flag_nxt   = window_flag_r | {WINDOW_DEPTH{window_restart}};
    if (window_strobe) begin
      window_branch_nxt = {window_branch_r[WINDOW_DEPTH-2:0], result_r};
      window_flag_nxt   = {window_flag_nxt[WINDOW_DEPTH-2:0], result_flag_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_flag_r <= '1;
    end else begin
      window_flag_r <= window_flag_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    window_branch_r <= window_branch_nxt;
  end

  always_comb begin
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      o_window[i].flag = {BRANCH_HALVES{window_flag_r[i]}};
      for (int r = 0; r < NUM_BRANCH; r++) begin
        o_window[i].branch[r].re = BRANCH_FIELD_W'(window_branch_r[i][r].re);
        o_window[i].branch[r].im = BRANCH_FIELD_W'(window_branch_r[i][r].im);
      end
    end
  end

  // Assertions
  a_window_shifts_on_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !window_strobe |=> window_branch_r == $past(
      window_branch_r
  ))
  else $error("window moved without a strobe");

  a_window_flags_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !window_strobe && !window_restart |=> window_flag_r == $past(
      window_flag_r
  ))
  else $error("window flags changed without a strobe or restart");

  a_restart_flags_history :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_restart |=> &window_flag_r[WINDOW_DEPTH-1:1])
  else $error("restart left an older window entry unflagged");

  a_strobe_shifts_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_strobe |=> window_flag_r[WINDOW_DEPTH-1:1] ==
      ($past(
      window_flag_r[WINDOW_DEPTH-2:0]
  ) | {(WINDOW_DEPTH - 1) {$past(
      window_restart
  )}}))
  else $error("window flags did not shift with the strobe");

  // A timebase load, also one while running, gives the next tag a new tick with
  // run, restart and staged clear, so such a tag is not checked
  a_tick_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag.valid && $past(
      i_tag.valid
  ) && (i_tag.run || i_tag.restart || i_tag.staged) |-> i_tag.tick == $past(
      i_tag.tick
  ) + 1)
  else $error("tag tick did not advance by one");

  a_strobe_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_strobe |-> i_tag.valid)
  else $error("strobe without a valid tag");

  assign o_sat = '0;

endmodule
