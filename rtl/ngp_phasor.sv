// Phasor: CORDIC rotation of theta and the calibration gain multiplies.
//
// We run the 16 CORDIC iterations one per stage on 22-bit x and y, fold the
// quadrant back in, round to 18 bits and then multiply by the gains of both
// polarizations, each multiply in its own stage. The side bus is delayed with
// the data so that callers can carry the fields of the pair along.

module ngp_phasor
  import ngp_pkg::*;
#(
    parameter int SIDE_W = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic    [PHASE_W-1:0] i_theta,
    input  gain_t                 i_gain_x,
    input  gain_t                 i_gain_y,
    input  logic    [ SIDE_W-1:0] i_side,
    output logic                  o_valid,
    output weight_t               o_weight_x,
    output weight_t               o_weight_y,
    output logic    [ SIDE_W-1:0] o_side
);

  localparam int ITERATIONS = 16;
  localparam int XY_W = 22;
  localparam int Z_W = 26;
  localparam int QUADRANT_W = 2;
  localparam int FOLD_W = XY_W + 1;
  localparam int PRODUCT_W = WEIGHT_W + GAIN_W;
  localparam int WSUM_W = PRODUCT_W + 1;
  localparam int FOLD_SHIFT = 2;
  localparam int GAIN_SHIFT = 14;
  localparam logic signed [XY_W-1:0] X_START = XY_W'(159188);

  // Stages: iterations, fold, multiply, sum
  localparam int LATENCY = ITERATIONS + 3;

  localparam logic signed [WEIGHT_W-1:0] WEIGHT_MAX = {1'b0, {(WEIGHT_W - 1) {1'b1}}};
  localparam logic signed [WEIGHT_W-1:0] WEIGHT_MIN = {1'b1, {(WEIGHT_W - 1) {1'b0}}};

  // Arc tangents in units of 2^-24 turn
  function automatic logic signed [Z_W-1:0] atan_step(input int index);
    case (index)
      0: return Z_W'(2097152);
      1: return Z_W'(1238021);
      2: return Z_W'(654136);
      3: return Z_W'(332050);
      4: return Z_W'(166669);
      5: return Z_W'(83416);
      6: return Z_W'(41718);
      7: return Z_W'(20860);
      8: return Z_W'(10430);
      9: return Z_W'(5215);
      10: return Z_W'(2608);
      11: return Z_W'(1304);
      12: return Z_W'(652);
      13: return Z_W'(326);
      14: return Z_W'(163);
      default: return Z_W'(81);
    endcase
  endfunction

  // Saturate a wider signed value to a weight
  function automatic logic signed [WEIGHT_W-1:0] sat_weight(input logic signed [FOLD_W-1:0] value);
    if (value > FOLD_W'(WEIGHT_MAX)) begin
      return WEIGHT_MAX;
    end else if (value < FOLD_W'(WEIGHT_MIN)) begin
      return WEIGHT_MIN;
    end
    return WEIGHT_W'(value);
  endfunction

  function automatic logic signed [WEIGHT_W-1:0] sat_sum(input logic signed [WSUM_W-1:0] value);
    logic signed [WSUM_W-GAIN_SHIFT-1:0] shifted;
    shifted = (WSUM_W - GAIN_SHIFT)'(value >>> GAIN_SHIFT);
    if (shifted > (WSUM_W - GAIN_SHIFT)'(WEIGHT_MAX)) begin
      return WEIGHT_MAX;
    end else if (shifted < (WSUM_W - GAIN_SHIFT)'(WEIGHT_MIN)) begin
      return WEIGHT_MIN;
    end
    return WEIGHT_W'(shifted);
  endfunction

  logic                         valid_r    [     LATENCY];
  logic        [    SIDE_W-1:0] side_r     [     LATENCY];

  logic signed [      XY_W-1:0] x_r        [  ITERATIONS];
  logic signed [      XY_W-1:0] y_r        [  ITERATIONS];
  logic signed [       Z_W-1:0] z_r        [  ITERATIONS];
  logic        [QUADRANT_W-1:0] quadrant_r [  ITERATIONS];
  gain_t                        gain_x_r   [ITERATIONS+1];
  gain_t                        gain_y_r   [ITERATIONS+1];

  logic signed [    FOLD_W-1:0] cos_round;
  logic signed [    FOLD_W-1:0] sin_round;
  logic signed [  WEIGHT_W-1:0] cos_r;
  logic signed [  WEIGHT_W-1:0] sin_r;

  logic signed [ PRODUCT_W-1:0] x_cos_re_r;
  logic signed [ PRODUCT_W-1:0] x_sin_im_r;
  logic signed [ PRODUCT_W-1:0] x_cos_im_r;
  logic signed [ PRODUCT_W-1:0] x_sin_re_r;
  logic signed [ PRODUCT_W-1:0] y_cos_re_r;
  logic signed [ PRODUCT_W-1:0] y_sin_im_r;
  logic signed [ PRODUCT_W-1:0] y_cos_im_r;
  logic signed [ PRODUCT_W-1:0] y_sin_re_r;

  logic signed [    WSUM_W-1:0] x_re_sum;
  logic signed [    WSUM_W-1:0] x_im_sum;
  logic signed [    WSUM_W-1:0] y_re_sum;
  logic signed [    WSUM_W-1:0] y_im_sum;
  weight_t                      weight_x_r;
  weight_t                      weight_y_r;

  // Valid and side pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < LATENCY; stage++) begin
        valid_r[stage] <= 1'b0;
      end
    end else begin
      valid_r[0] <= i_valid;
      for (int stage = 1; stage < LATENCY; stage++) begin
        valid_r[stage] <= valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= i_side;
    for (int stage = 1; stage < LATENCY; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  // CORDIC iterations
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    logic signed [      XY_W-1:0] x_in;
    logic signed [      XY_W-1:0] y_in;
    logic signed [       Z_W-1:0] z_in;
    logic        [QUADRANT_W-1:0] quadrant_in;

    if (i == 0) begin : g_start
      assign x_in = X_START;
      assign y_in = '0;
      assign z_in = Z_W'(i_theta[PHASE_W-QUADRANT_W-1:0]);
      assign quadrant_in = i_theta[PHASE_W-1-:QUADRANT_W];
    end else begin : g_chain
      assign x_in = x_r[i-1];
      assign y_in = y_r[i-1];
      assign z_in = z_r[i-1];
      assign quadrant_in = quadrant_r[i-1];
    end

    always_ff @(posedge i_clk) begin
      if (z_in >= 0) begin
        x_r[i] <= x_in - (y_in >>> i);
        y_r[i] <= y_in + (x_in >>> i);
        z_r[i] <= z_in - atan_step(i);
      end else begin
        x_r[i] <= x_in + (y_in >>> i);
        y_r[i] <= y_in - (x_in >>> i);
        z_r[i] <= z_in + atan_step(i);
      end
      quadrant_r[i] <= quadrant_in;
    end
  end

  // Gains wait for the multiply stage
  always_ff @(posedge i_clk) begin
    gain_x_r[0] <= i_gain_x;
    gain_y_r[0] <= i_gain_y;
    for (int stage = 1; stage <= ITERATIONS; stage++) begin
      gain_x_r[stage] <= gain_x_r[stage-1];
      gain_y_r[stage] <= gain_y_r[stage-1];
    end
  end

  // Quadrant fold and rounding
  // A negated term is rounded as ~v + 3, which equals -v + 2, so the fold and
  // the rounding share one adder.
  always_comb begin
    logic signed [FOLD_W-1:0] x_wide;
    logic signed [FOLD_W-1:0] y_wide;
    x_wide = FOLD_W'(x_r[ITERATIONS-1]);
    y_wide = FOLD_W'(y_r[ITERATIONS-1]);
    case (quadrant_r[ITERATIONS-1])
      2'd0: begin
        cos_round = (x_wide + FOLD_W'(2)) >>> FOLD_SHIFT;
        sin_round = (y_wide + FOLD_W'(2)) >>> FOLD_SHIFT;
      end
      2'd1: begin
        cos_round = (~y_wide + FOLD_W'(3)) >>> FOLD_SHIFT;
        sin_round = (x_wide + FOLD_W'(2)) >>> FOLD_SHIFT;
      end
      2'd2: begin
        cos_round = (~x_wide + FOLD_W'(3)) >>> FOLD_SHIFT;
        sin_round = (~y_wide + FOLD_W'(3)) >>> FOLD_SHIFT;
      end
      default: begin
        cos_round = (y_wide + FOLD_W'(2)) >>> FOLD_SHIFT;
        sin_round = (~x_wide + FOLD_W'(3)) >>> FOLD_SHIFT;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    cos_r <= sat_weight(cos_round);
    sin_r <= sat_weight(sin_round);
  end

  // Gain products
  always_ff @(posedge i_clk) begin
    x_cos_re_r <= cos_r * gain_x_r[ITERATIONS].re;
    x_sin_im_r <= sin_r * gain_x_r[ITERATIONS].im;
    x_cos_im_r <= cos_r * gain_x_r[ITERATIONS].im;
    x_sin_re_r <= sin_r * gain_x_r[ITERATIONS].re;
    y_cos_re_r <= cos_r * gain_y_r[ITERATIONS].re;
    y_sin_im_r <= sin_r * gain_y_r[ITERATIONS].im;
    y_cos_im_r <= cos_r * gain_y_r[ITERATIONS].im;
    y_sin_re_r <= sin_r * gain_y_r[ITERATIONS].re;
  end

  // Complex sums, rounding and saturation
  localparam logic signed [WSUM_W-1:0] GAIN_HALF = WSUM_W'(1) <<< (GAIN_SHIFT - 1);

  assign x_re_sum = WSUM_W'(x_cos_re_r) - WSUM_W'(x_sin_im_r) + GAIN_HALF;
  assign x_im_sum = WSUM_W'(x_cos_im_r) + WSUM_W'(x_sin_re_r) + GAIN_HALF;
  assign y_re_sum = WSUM_W'(y_cos_re_r) - WSUM_W'(y_sin_im_r) + GAIN_HALF;
  assign y_im_sum = WSUM_W'(y_cos_im_r) + WSUM_W'(y_sin_re_r) + GAIN_HALF;

  always_ff @(posedge i_clk) begin
    weight_x_r.re <= sat_sum(x_re_sum);
    weight_x_r.im <= sat_sum(x_im_sum);
    weight_y_r.re <= sat_sum(y_re_sum);
    weight_y_r.im <= sat_sum(y_im_sum);
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_side = side_r[LATENCY-1];
  assign o_weight_x = weight_x_r;
  assign o_weight_y = weight_y_r;

  // Assertions
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));

  a_weight_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_weight_x, o_weight_y}
  ));

  // The rotated vector stays near 2^18 in magnitude, far inside 22 bits
  a_cordic_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   valid_r[ITERATIONS-1] |->
                   x_r[ITERATIONS-1] < XY_W'(1 << 19) && x_r[ITERATIONS-1] > -XY_W'(1 << 19) &&
                   y_r[ITERATIONS-1] < XY_W'(1 << 19) && y_r[ITERATIONS-1] > -XY_W'(1 << 19));

endmodule
