// Spectral-kurtosis compares of one AP per cycle
//
// We test S2 * 2^(m+16) against R * S1^2 for both bounds, and S1 against the
// floor, exactly. S1^2 is built from three 16 x 16 partial products and each
// bound product from four 18 x 16 ones, and the long adds and the 84-bit
// compares are split over stages so that no stage holds more than one
// multiplier or one add of about 32 bits.
module ngp_sk_compare
  import ngp_pkg::*;
#(
    parameter  int INFO_W = 1,
    localparam int LAT    = 9
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [     INFO_W-1:0] i_info,
    input  logic [    SK_S1_W-1:0] i_s1,
    input  logic [    SK_S2_W-1:0] i_s2,
    input  logic [SK_M_LOG2_W-1:0] i_m_log2,
    input  logic [ SK_BOUND_W-1:0] i_r_low,
    input  logic [ SK_BOUND_W-1:0] i_r_high,
    input  logic [    SK_S1_W-1:0] i_floor_scaled,
    output logic                   o_valid,
    output logic [     INFO_W-1:0] o_info,
    output logic                   o_low,
    output logic                   o_high,
    output logic                   o_floor,
    output logic                   o_busy
);

  localparam int DIGIT_W = 16;
  localparam int SQUARE_W = 2 * SK_S1_W;
  localparam int PART_W = SK_BOUND_W + DIGIT_W;
  localparam int PAIR_HIGH_W = PART_W + 1;
  localparam int PAIR_W = PAIR_HIGH_W + DIGIT_W;
  localparam int PAIR_TOP_W = PAIR_W - 2 * DIGIT_W;
  localparam int WIDE_W = 84;
  localparam int CHUNK_W = WIDE_W / 3;
  localparam int NUM_BOUND = 2;

  if (SK_S1_W != 2 * DIGIT_W || SQUARE_W != 4 * DIGIT_W) begin : g_width_check
    $error("the partial products assume a 32-bit S1");
  end

  // Valid and info along the stages
  logic [LAT-1:0] valid_r;
  logic [INFO_W-1:0] info_r[LAT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    info_r[0] <= i_info;
    for (int s = 1; s < LAT; s++) begin
      info_r[s] <= info_r[s-1];
    end
  end

  // S2 and the floor result wait for the bound products
  logic [SK_S2_W-1:0] s2_r[LAT-3];
  logic [LAT-2:0] floor_r;

  always_ff @(posedge i_clk) begin
    s2_r[0] <= i_s2;
    for (int s = 1; s < LAT - 3; s++) begin
      s2_r[s] <= s2_r[s-1];
    end
    floor_r <= {floor_r[LAT-3:0], i_s1 < i_floor_scaled};
  end

  // Stage 1, partial products of S1^2
  logic [2*DIGIT_W-1:0] high_high_r;
  logic [2*DIGIT_W-1:0] high_low_r;
  logic [2*DIGIT_W-1:0] low_low_r;

  always_ff @(posedge i_clk) begin
    high_high_r <= i_s1[DIGIT_W+:DIGIT_W] * i_s1[DIGIT_W+:DIGIT_W];
    high_low_r  <= i_s1[DIGIT_W+:DIGIT_W] * i_s1[0+:DIGIT_W];
    low_low_r   <= i_s1[0+:DIGIT_W] * i_s1[0+:DIGIT_W];
  end

  // Stage 2, the two halves of S1^2. The cross product counts twice, so it
  // enters shifted by 17.
  logic [  2*DIGIT_W:0] square_low_r;
  logic [2*DIGIT_W-1:0] square_high_r;

  always_ff @(posedge i_clk) begin
    square_low_r <= {1'b0, low_low_r} + {1'b0, high_low_r[2*DIGIT_W-DIGIT_W-2:0], (DIGIT_W + 1)'(0)};
    square_high_r <= high_high_r + (2 * DIGIT_W)'(high_low_r[2*DIGIT_W-1:DIGIT_W-1]);
  end

  // Stage 3, carry into the high half
  logic [SQUARE_W-1:0] square_r;

  always_ff @(posedge i_clk) begin
    square_r <= {
      square_high_r + (2 * DIGIT_W)'(square_low_r[2*DIGIT_W]), square_low_r[2*DIGIT_W-1:0]
    };
  end

  // Stage 4, bound times each digit of S1^2
  logic [SK_BOUND_W-1:0] bound[NUM_BOUND];
  logic [PART_W-1:0] part_r[NUM_BOUND][4];

  assign bound[0] = i_r_low;
  assign bound[1] = i_r_high;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BOUND; b++) begin
      for (int d = 0; d < 4; d++) begin
        part_r[b][d] <= bound[b] * square_r[DIGIT_W*d+:DIGIT_W];
      end
    end
  end

  // Stage 5, digit pairs, the upper pair weighted 2^32
  logic [PAIR_W-1:0] pair_r[NUM_BOUND][2];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BOUND; b++) begin
      for (int p = 0; p < 2; p++) begin
        pair_r[b][p] <= {
          PAIR_HIGH_W'(part_r[b][2*p+1]) + PAIR_HIGH_W'(part_r[b][2*p][PART_W-1:DIGIT_W]),
          part_r[b][2*p][DIGIT_W-1:0]
        };
      end
    end
  end

  // Stage 6, lower 32 bits of the upper pair plus the lower pair's top
  logic [2*DIGIT_W:0] join_low_r[NUM_BOUND];
  logic [PAIR_TOP_W-1:0] join_high_r[NUM_BOUND];
  logic [2*DIGIT_W-1:0] join_base_r[NUM_BOUND];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BOUND; b++) begin
      join_low_r[b] <= {1'b0, pair_r[b][1][2*DIGIT_W-1:0]} +
          (2 * DIGIT_W + 1)'(pair_r[b][0][PAIR_W-1:2*DIGIT_W]);
      join_high_r[b] <= pair_r[b][1][PAIR_W-1:2*DIGIT_W];
      join_base_r[b] <= pair_r[b][0][2*DIGIT_W-1:0];
    end
  end

  // Stage 7, both sides in full
  logic [WIDE_W-1:0] product_r[NUM_BOUND];
  logic [WIDE_W-1:0] scaled_s2_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BOUND; b++) begin
      product_r[b] <= {
        (WIDE_W - 4 * DIGIT_W)'(join_high_r[b]) + (WIDE_W - 4 * DIGIT_W)'(join_low_r[b][2*DIGIT_W]),
        join_low_r[b][2*DIGIT_W-1:0],
        join_base_r[b]
      };
    end
    scaled_s2_r <= WIDE_W'(s2_r[LAT-4]) << (6'(i_m_log2) + 6'(SK_BOUND_FRAC));
  end

  // Stage 8, compares by chunk
  logic [2:0] high_greater_r;
  logic [2:1] high_equal_r;
  logic [2:0] low_less_r;
  logic [2:1] low_equal_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 3; c++) begin
      high_greater_r[c] <= scaled_s2_r[CHUNK_W*c+:CHUNK_W] > product_r[1][CHUNK_W*c+:CHUNK_W];
      low_less_r[c] <= scaled_s2_r[CHUNK_W*c+:CHUNK_W] < product_r[0][CHUNK_W*c+:CHUNK_W];
    end
    for (int c = 1; c < 3; c++) begin
      high_equal_r[c] <= scaled_s2_r[CHUNK_W*c+:CHUNK_W] == product_r[1][CHUNK_W*c+:CHUNK_W];
      low_equal_r[c]  <= scaled_s2_r[CHUNK_W*c+:CHUNK_W] == product_r[0][CHUNK_W*c+:CHUNK_W];
    end
  end

  // Stage 9, results
  always_ff @(posedge i_clk) begin
    o_high <= high_greater_r[2] || high_equal_r[2] &&
        (high_greater_r[1] || high_equal_r[1] && high_greater_r[0]);
    o_low <= low_less_r[2] || low_equal_r[2] && (low_less_r[1] || low_equal_r[1] && low_less_r[0]);
    o_floor <= floor_r[LAT-2];
  end

  assign o_valid = valid_r[LAT-1];
  assign o_info  = info_r[LAT-1];
  assign o_busy  = |valid_r;

  // Assertions
`ifndef SYNTHESIS
  a_square_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n [* 3] ##1 valid_r[2] |-> square_r == SQUARE_W'($past(
      i_s1, 3
  )) * SQUARE_W'($past(
      i_s1, 3
  )))
  else $error("S1 squared is wrong");

  a_products_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n [* 4] ##1 valid_r[6] |->
      product_r[0] == WIDE_W'(i_r_low) * WIDE_W'($past(
      square_r, 4
  )) && product_r[1] == WIDE_W'(i_r_high) * WIDE_W'($past(
      square_r, 4
  )))
  else $error("bound product is wrong");
`endif

endmodule
