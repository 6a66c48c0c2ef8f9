// Farrow branch filters and history window of one AP
//
// The eight taps shift in a new byte per component on every strobe. We split
// each byte into its high and low nibble and sum the nibble products of every
// branch in two trees, so that one filter serves two antennas with 4-bit
// input. With 8-bit input the trees recombine into the 20-bit branch output of
// the full byte, and with 4-bit input each tree gives an 11-bit half of the
// window field. A restart flags every tap and window entry that is already held.
module ngp_branch_filter
  import ngp_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  tag_t                                    i_tag,
    input  logic                                    i_strobe,
    input  sample_t                                 i_sample,
    input  width_e                                  i_width,
    input  logic    [BRANCH_HALVES-1:0]             i_flag,
    output logic    [BRANCH_HALVES-1:0]             o_sat,
    input  logic                                    i_epoch_pending,
    input  logic    [     NUM_COEF-1:0][COEF_W-1:0] i_coef_active,
    input  logic    [     NUM_COEF-1:0][COEF_W-1:0] i_coef_shadow,
    output tag_t                                    o_tag,
    output window_t                                 o_window
);

  localparam int STAGES = 5;
  localparam int STAGE_TAP = 0;
  localparam int STAGE_PART = 2;
  localparam int STAGE_RESULT = 3;
  localparam int NIBBLE_W = 4;
  localparam int PRODUCT_W = COEF_W + NIBBLE_W + 1;
  localparam int PAIR_W = PRODUCT_W + 1;
  localparam int PART_W = PAIR_W + 2;
  localparam int TOTAL_W = PART_W + NIBBLE_W + 1;
  localparam int ROUND_SHIFT = 8;
  localparam int ROUNDED_W = TOTAL_W - ROUND_SHIFT;
  localparam int HALF_TOTAL_W = PART_W + 1;
  localparam int HALF_ROUNDED_W = HALF_TOTAL_W - BRANCH_HALF_ROUND;
  localparam int NUM_PAIR_TAPS = NUM_TAP / 2;
  localparam int NUM_NIBBLE = 2;
  localparam int NIBBLE_LOW = 0;
  localparam int NIBBLE_HIGH = 1;
  localparam int NUM_COMP = 2;
  localparam int COMP_I = 0;
  localparam int COMP_Q = 1;
  localparam logic signed [TOTAL_W-1:0] ROUND_BIAS = TOTAL_W'(1 << (ROUND_SHIFT - 1));
  localparam logic signed [HALF_TOTAL_W-1:0] HALF_ROUND_BIAS =
      HALF_TOTAL_W'(1 << (BRANCH_HALF_ROUND - 1));
  localparam logic signed [BRANCH_W-1:0] BRANCH_MAX = {1'b0, {(BRANCH_W - 1) {1'b1}}};
  localparam logic signed [BRANCH_W-1:0] BRANCH_MIN = {1'b1, {(BRANCH_W - 1) {1'b0}}};
  localparam logic signed [BRANCH_HALF_W-1:0] HALF_MAX = {1'b0, {(BRANCH_HALF_W - 1) {1'b1}}};
  localparam logic signed [BRANCH_HALF_W-1:0] HALF_MIN = {1'b1, {(BRANCH_HALF_W - 1) {1'b0}}};

  if (BF_LAT != STAGES) begin : g_latency_check
    $error("BF_LAT must equal the branch filter pipeline depth");
  end

  if (BRANCH_FIELD_W != NUM_NIBBLE * BRANCH_HALF_W) begin : g_field_check
    $error("a window field must hold one 11-bit half per nibble");
  end

  // Nibbles of one byte, the low one signed only with 4-bit input
  function automatic logic signed [NIBBLE_W:0] nibble(input logic [SAMPLE_W-1:0] value,
                                                      input int part, input logic low_signed);
    return part == NIBBLE_HIGH ? {value[SAMPLE_W-1], value[SAMPLE_W-1:NIBBLE_W]} :
        {low_signed && value[NIBBLE_W-1], value[NIBBLE_W-1:0]};
  endfunction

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

  // Tap line. With 8-bit input the halves follow flag 0 alone, so that they
  // stay equal whatever the ingest drives on flag 1.
  logic                                           wide;
  logic    [BRANCH_HALVES-1:0]                    flag_in;
  sample_t [      NUM_TAP-1:0]                    tap_r;
  sample_t [      NUM_TAP-1:0]                    tap_nxt;
  logic    [      NUM_TAP-1:0][BRANCH_HALVES-1:0] tap_flag_r;
  logic    [      NUM_TAP-1:0][BRANCH_HALVES-1:0] tap_flag_nxt;

  assign wide = i_width == WIDTH_4BIT;
  assign flag_in = wide ? i_flag : {BRANCH_HALVES{i_flag[0]}};

  always_comb begin
    tap_nxt = tap_r;
    tap_flag_nxt = tap_flag_r | {(NUM_TAP * BRANCH_HALVES) {i_tag.restart}};
    if (i_strobe) begin
      tap_nxt = {tap_r[NUM_TAP-2:0], i_sample};
      tap_flag_nxt = {tap_flag_nxt[NUM_TAP-2:0], flag_in};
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

  // Staged coefficients in force for the tap stage
  logic tap_staged;

  ngp_staged_in_force u_tap_staged (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_epoch_pending(i_epoch_pending),
      .i_staged       (tag_r[STAGE_TAP].staged),
      .i_restart      (tag_r[STAGE_TAP].restart),
      .o_staged       (tap_staged)
  );

  // Nibble products, added in pairs of taps
  logic signed [PAIR_W-1:0] pair_r[NUM_COMP][NUM_BRANCH][NUM_NIBBLE][NUM_PAIR_TAPS];
  logic signed [PAIR_W-1:0] pair_nxt[NUM_COMP][NUM_BRANCH][NUM_NIBBLE][NUM_PAIR_TAPS];
  logic [BRANCH_HALVES-1:0] pair_flag_r;
  logic [BRANCH_HALVES-1:0] tap_flag_any;

  always_comb begin
    for (int r = 0; r < NUM_BRANCH; r++) begin
      for (int n = 0; n < NUM_NIBBLE; n++) begin
        for (int j = 0; j < NUM_PAIR_TAPS; j++) begin
          logic signed [COEF_W-1:0] coef_even;
          logic signed [COEF_W-1:0] coef_odd;
          logic signed [PRODUCT_W-1:0] even_re;
          logic signed [PRODUCT_W-1:0] odd_re;
          logic signed [PRODUCT_W-1:0] even_im;
          logic signed [PRODUCT_W-1:0] odd_im;
          coef_even = tap_staged ? i_coef_shadow[NUM_TAP*r+2*j] :
              i_coef_active[NUM_TAP*r+2*j];
          coef_odd = tap_staged ? i_coef_shadow[NUM_TAP*r+2*j+1] :
              i_coef_active[NUM_TAP*r+2*j+1];
          even_re = coef_even * nibble(tap_r[2*j].re, n, wide);
          odd_re = coef_odd * nibble(tap_r[2*j+1].re, n, wide);
          even_im = coef_even * nibble(tap_r[2*j].im, n, wide);
          odd_im = coef_odd * nibble(tap_r[2*j+1].im, n, wide);
          pair_nxt[COMP_I][r][n][j] = PAIR_W'(even_re) + PAIR_W'(odd_re);
          pair_nxt[COMP_Q][r][n][j] = PAIR_W'(even_im) + PAIR_W'(odd_im);
        end
      end
    end
    tap_flag_any = '0;
    for (int k = 0; k < NUM_TAP; k++) begin
      tap_flag_any |= tap_flag_r[k];
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= pair_nxt;
    pair_flag_r <= tap_flag_any;
  end

  // Sums of each nibble over the eight taps
  logic signed [PART_W-1:0] part_r[NUM_COMP][NUM_BRANCH][NUM_NIBBLE];
  logic signed [PART_W-1:0] part_nxt[NUM_COMP][NUM_BRANCH][NUM_NIBBLE];
  logic [BRANCH_HALVES-1:0] part_flag_r;

  always_comb begin
    for (int c = 0; c < NUM_COMP; c++) begin
      for (int r = 0; r < NUM_BRANCH; r++) begin
        for (int n = 0; n < NUM_NIBBLE; n++) begin
          part_nxt[c][r][n] = '0;
          for (int j = 0; j < NUM_PAIR_TAPS; j++) begin
            part_nxt[c][r][n] += PART_W'(pair_r[c][r][n][j]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    part_r <= part_nxt;
    part_flag_r <= pair_flag_r;
  end

  // Round and saturate: the whole byte, or each nibble as a half
  branch_field_t [   NUM_BRANCH-1:0] result_r;
  branch_field_t [   NUM_BRANCH-1:0] result_nxt;
  logic          [BRANCH_HALVES-1:0] result_flag_r;
  logic          [BRANCH_HALVES-1:0] clamped;
  logic          [BRANCH_HALVES-1:0] sat_nxt;
  logic          [BRANCH_HALVES-1:0] sat_r;

  always_comb begin
    clamped = '0;
    for (int c = 0; c < NUM_COMP; c++) begin
      for (int r = 0; r < NUM_BRANCH; r++) begin
        logic signed [       TOTAL_W-1:0] total;
        logic signed [     ROUNDED_W-1:0] rounded;
        logic signed [      BRANCH_W-1:0] value;
        logic signed [BRANCH_FIELD_W-1:0] field;
        logic signed [  HALF_TOTAL_W-1:0] half_total;
        logic signed [HALF_ROUNDED_W-1:0] half_rounded;
        logic signed [ BRANCH_HALF_W-1:0] half_value   [NUM_NIBBLE];

        total = (TOTAL_W'(part_r[c][r][NIBBLE_HIGH]) <<< NIBBLE_W) +
            TOTAL_W'(part_r[c][r][NIBBLE_LOW]) + ROUND_BIAS;
        rounded = ROUNDED_W'(total >>> ROUND_SHIFT);
        if (rounded > ROUNDED_W'(BRANCH_MAX)) begin
          value = BRANCH_MAX;
        end else if (rounded < ROUNDED_W'(BRANCH_MIN)) begin
          value = BRANCH_MIN;
        end else begin
          value = rounded[BRANCH_W-1:0];
        end

        for (int n = 0; n < NUM_NIBBLE; n++) begin
          half_total   = HALF_TOTAL_W'(part_r[c][r][n]) + HALF_ROUND_BIAS;
          half_rounded = HALF_ROUNDED_W'(half_total >>> BRANCH_HALF_ROUND);
          if (half_rounded > HALF_ROUNDED_W'(HALF_MAX)) begin
            half_value[n] = HALF_MAX;
            clamped[n] = 1'b1;
          end else if (half_rounded < HALF_ROUNDED_W'(HALF_MIN)) begin
            half_value[n] = HALF_MIN;
            clamped[n] = 1'b1;
          end else begin
            half_value[n] = half_rounded[BRANCH_HALF_W-1:0];
          end
        end

        if (wide) begin
          field = {half_value[NIBBLE_HIGH], half_value[NIBBLE_LOW]};
        end else begin
          field = BRANCH_FIELD_W'(value);
        end
        if (c == COMP_I) begin
          result_nxt[r].re = field;
        end else begin
          result_nxt[r].im = field;
        end
      end
    end
    sat_nxt = {BRANCH_HALVES{wide && strobe_r[STAGE_PART] && tag_r[STAGE_PART].run}} & clamped &
        ~part_flag_r;
  end

  always_ff @(posedge i_clk) begin
    result_r <= result_nxt;
    result_flag_r <= part_flag_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= '0;
    end else begin
      sat_r <= sat_nxt;
    end
  end

  assign o_sat = sat_r;

  // History window
  branch_field_t [WINDOW_DEPTH-1:0][   NUM_BRANCH-1:0] window_field_r;
  branch_field_t [WINDOW_DEPTH-1:0][   NUM_BRANCH-1:0] window_field_nxt;
  logic          [WINDOW_DEPTH-1:0][BRANCH_HALVES-1:0] window_flag_r;
  logic          [WINDOW_DEPTH-1:0][BRANCH_HALVES-1:0] window_flag_nxt;
  logic                                                window_strobe;
  logic                                                window_restart;

  assign window_strobe  = strobe_r[STAGE_RESULT];
  assign window_restart = tag_r[STAGE_RESULT].restart;

  always_comb begin
    window_field_nxt = window_field_r;
    window_flag_nxt  = window_flag_r | {(WINDOW_DEPTH * BRANCH_HALVES) {window_restart}};
    if (window_strobe) begin
      window_field_nxt = {window_field_r[WINDOW_DEPTH-2:0], result_r};
      window_flag_nxt  = {window_flag_nxt[WINDOW_DEPTH-2:0], result_flag_r};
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
    window_field_r <= window_field_nxt;
  end

  always_comb begin
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      o_window[i].flag   = window_flag_r[i];
      o_window[i].branch = window_field_r[i];
    end
  end

  // Assertions
  a_window_shifts_on_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !window_strobe |=> window_field_r == $past(
      window_field_r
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
  ) | {((WINDOW_DEPTH - 1) * BRANCH_HALVES) {$past(
      window_restart
  )}}))
  else $error("window flags did not shift with the strobe");

  // A timebase load, also one while running, gives the next tag a new tick with
  // run, restart and staged clear, so such a tag is not checked
  a_tick_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_tag.valid && $past(
      i_tag.valid
  ) && (i_tag.run || i_tag.restart || i_tag.staged) |-> i_tag.tick == $past(
      i_tag.tick
  ) + 1)
  else $error("tag tick did not advance by one");

  a_strobe_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_strobe |-> i_tag.valid)
  else $error("strobe without a valid tag");

  // Halves and saturation
  a_flags_equal_8bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_strobe && i_width == WIDTH_8BIT |-> i_flag[0] == i_flag[1])
  else $error("the two flags of an 8-bit sample differ");

  // Every run follows a restart, which flags both halves, and the width
  // changes only while stopped
  for (genvar i = 0; i < WINDOW_DEPTH; i++) begin : g_check_entry
    a_window_flags_equal_8bit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_width == WIDTH_8BIT && o_tag.valid && o_tag.run |->
        window_flag_r[i][0] == window_flag_r[i][1])
    else $error("the two flags of window entry %0d differ with 8-bit input", i);
  end

  a_sat_4bit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* STAGES - 1] ##1 o_sat != '0 |-> $past(
      i_width == WIDTH_4BIT && i_strobe && i_tag.run, STAGES - 1
  ))
  else $error("saturation reported outside a running 4-bit sample step");

endmodule
