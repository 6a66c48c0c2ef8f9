// Spectral-kurtosis sums of every AP and their holding stage
//
// Each half buffer feeds two accumulator slots. With 8-bit input slot 0 takes
// the half's own AP and slot 1 stays at zero, and with 4-bit input the two
// slots take the two polarizations of the half's antenna, so slot 1 is built
// for 4-bit values only. At the end of a block the sums and the per-antenna
// untested marks move to the holding stage, two rotating chains that the
// comparator reads at their heads.
module ngp_sk_accumulate
  import ngp_pkg::*;
#(
    localparam int NUM_HALF   = NUM_ANT * BRANCH_HALVES,
    localparam int SMALL_S1_W = SK_M_LOG2_MAX + 8,
    localparam int SMALL_S2_W = SK_M_LOG2_MAX + 15
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  width_e                         i_width,
    input  ingest_out_t                    i_data,
    input  logic                           i_sample,
    input  logic                           i_first,
    input  logic                           i_last,
    input  logic        [             1:0] i_shift,
    output logic        [     SK_S1_W-1:0] o_head_s1 [2],
    output logic        [     SK_S2_W-1:0] o_head_s2 [2],
    output logic        [NUM_ANT_4BIT-1:0] o_untested,
    output logic                           o_held
);

  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int SMALL_SQUARE_W = 2 * SAMPLE_4BIT_W - 1;
  localparam int SMALL_POWER_W = 2 * SAMPLE_4BIT_W;
  localparam int POWER_SQUARE_W = 2 * SK_POWER_W - 1;
  localparam int SMALL_POWER_SQUARE_W = 2 * SMALL_POWER_W - 1;

  // The strobe and missing flag are not needed, because the block markers
  // come only on sample ticks and a missing sample is flagged
  logic unused_data;

  assign unused_data = ^{i_data.strobe, i_data.missing_any};

  // Values of each slot
  logic signed [     SAMPLE_W-1:0] re_big       [NUM_HALF];
  logic signed [     SAMPLE_W-1:0] im_big       [NUM_HALF];
  logic signed [SAMPLE_4BIT_W-1:0] re_small     [NUM_HALF];
  logic signed [SAMPLE_4BIT_W-1:0] im_small     [NUM_HALF];
  logic        [ NUM_ANT_4BIT-1:0] antenna_flag;

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int h = 0; h < BRANCH_HALVES; h++) begin
        if (i_width == WIDTH_4BIT) begin
          re_big[2*a+h] = SAMPLE_W'($signed(i_data.sample[2*a].re[SAMPLE_4BIT_W*h+:SAMPLE_4BIT_W]));
          im_big[2*a+h] = SAMPLE_W'($signed(i_data.sample[2*a].im[SAMPLE_4BIT_W*h+:SAMPLE_4BIT_W]));
          re_small[2*a+h] = i_data.sample[2*a+1].re[SAMPLE_4BIT_W*h+:SAMPLE_4BIT_W];
          im_small[2*a+h] = i_data.sample[2*a+1].im[SAMPLE_4BIT_W*h+:SAMPLE_4BIT_W];
          antenna_flag[a+NUM_ANT*h] = i_data.flag[2*a][h];
        end else begin
          re_big[2*a+h] = i_data.sample[2*a+h].re;
          im_big[2*a+h] = i_data.sample[2*a+h].im;
          re_small[2*a+h] = '0;
          im_small[2*a+h] = '0;
          antenna_flag[a+NUM_ANT*h] = h == 0 ? i_data.flag[2*a][0] : 1'b0;
        end
      end
    end
  end

  // Block markers along the stages
  logic [1:0] sample_r;
  logic [1:0] first_r;
  logic [2:0] last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r <= '0;
      first_r  <= '0;
      last_r   <= '0;
    end else begin
      sample_r <= {sample_r[0], i_sample};
      first_r  <= {first_r[0], i_first};
      last_r   <= {last_r[1:0], i_last};
    end
  end

  // Powers
  logic [      SQUARE_W-1:0] re_square      [NUM_HALF];
  logic [      SQUARE_W-1:0] im_square      [NUM_HALF];
  logic [SMALL_SQUARE_W-1:0] re_small_square[NUM_HALF];
  logic [SMALL_SQUARE_W-1:0] im_small_square[NUM_HALF];
  logic [    SK_POWER_W-1:0] power_r        [NUM_HALF];
  logic [ SMALL_POWER_W-1:0] small_power_r  [NUM_HALF];
  logic [  NUM_ANT_4BIT-1:0] power_flag_r;

  always_comb begin
    for (int s = 0; s < NUM_HALF; s++) begin
      re_square[s] = SQUARE_W'(re_big[s] * re_big[s]);
      im_square[s] = SQUARE_W'(im_big[s] * im_big[s]);
      re_small_square[s] = SMALL_SQUARE_W'(re_small[s] * re_small[s]);
      im_small_square[s] = SMALL_SQUARE_W'(im_small[s] * im_small[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_HALF; s++) begin
      power_r[s] <= SK_POWER_W'(re_square[s]) + SK_POWER_W'(im_square[s]);
      small_power_r[s] <= SMALL_POWER_W'(re_small_square[s]) + SMALL_POWER_W'(im_small_square[s]);
    end
    power_flag_r <= antenna_flag;
  end

  // Squared powers and S1
  logic [      POWER_SQUARE_W-1:0] power_square_r      [NUM_HALF];
  logic [SMALL_POWER_SQUARE_W-1:0] small_power_square_r[NUM_HALF];
  logic [             SK_S1_W-1:0] s1_r                [NUM_HALF];
  logic [          SMALL_S1_W-1:0] small_s1_r          [NUM_HALF];
  logic [        NUM_ANT_4BIT-1:0] untested_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_HALF; s++) begin
      power_square_r[s] <= POWER_SQUARE_W'(power_r[s] * power_r[s]);
      small_power_square_r[s] <= SMALL_POWER_SQUARE_W'(small_power_r[s] * small_power_r[s]);
      if (first_r[0]) begin
        s1_r[s] <= SK_S1_W'(power_r[s]);
        small_s1_r[s] <= SMALL_S1_W'(small_power_r[s]);
      end else if (sample_r[0]) begin
        s1_r[s] <= s1_r[s] + SK_S1_W'(power_r[s]);
        small_s1_r[s] <= small_s1_r[s] + SMALL_S1_W'(small_power_r[s]);
      end
    end
    if (first_r[0]) begin
      untested_r <= power_flag_r;
    end else if (sample_r[0]) begin
      untested_r <= untested_r | power_flag_r;
    end
  end

  // S2
  logic [   SK_S2_W-1:0] s2_r      [NUM_HALF];
  logic [SMALL_S2_W-1:0] small_s2_r[NUM_HALF];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_HALF; s++) begin
      if (first_r[1]) begin
        s2_r[s] <= SK_S2_W'(power_square_r[s]);
        small_s2_r[s] <= SMALL_S2_W'(small_power_square_r[s]);
      end else if (sample_r[1]) begin
        s2_r[s] <= s2_r[s] + SK_S2_W'(power_square_r[s]);
        small_s2_r[s] <= small_s2_r[s] + SMALL_S2_W'(small_power_square_r[s]);
      end
    end
  end

  // Holding stage
  // S1 and the marks are final a cycle before S2, and each is copied in the
  // cycle after its last update, because the next block's first sample may
  // already be replacing it in that cycle.
  logic [     SK_S1_W-1:0] hold_s1_r       [NUM_HALF];
  logic [     SK_S2_W-1:0] hold_s2_r       [NUM_HALF];
  logic [  SMALL_S1_W-1:0] hold_small_s1_r [NUM_HALF];
  logic [  SMALL_S2_W-1:0] hold_small_s2_r [NUM_HALF];
  logic [NUM_ANT_4BIT-1:0] hold_untested_r;

  always_ff @(posedge i_clk) begin
    if (last_r[1]) begin
      hold_s1_r <= s1_r;
      hold_small_s1_r <= small_s1_r;
      hold_untested_r <= untested_r;
    end else if (i_shift[0]) begin
      for (int s = 0; s < NUM_HALF; s++) begin
        hold_s1_r[s] <= hold_s1_r[(s+1)%NUM_HALF];
      end
    end else if (i_shift[1]) begin
      for (int s = 0; s < NUM_HALF; s++) begin
        hold_small_s1_r[s] <= hold_small_s1_r[(s+1)%NUM_HALF];
      end
    end

    if (last_r[2]) begin
      hold_s2_r <= s2_r;
      hold_small_s2_r <= small_s2_r;
    end else if (i_shift[0]) begin
      for (int s = 0; s < NUM_HALF; s++) begin
        hold_s2_r[s] <= hold_s2_r[(s+1)%NUM_HALF];
      end
    end else if (i_shift[1]) begin
      for (int s = 0; s < NUM_HALF; s++) begin
        hold_small_s2_r[s] <= hold_small_s2_r[(s+1)%NUM_HALF];
      end
    end
  end

  assign o_head_s1[0] = hold_s1_r[0];
  assign o_head_s2[0] = hold_s2_r[0];
  assign o_head_s1[1] = SK_S1_W'(hold_small_s1_r[0]);
  assign o_head_s2[1] = SK_S2_W'(hold_small_s2_r[0]);
  assign o_untested = hold_untested_r;
  assign o_held = last_r[2];

  // Assertions
`ifndef SYNTHESIS
  a_no_shift_while_holding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (last_r[1] || last_r[2]) |-> i_shift == '0)
  else $error("holding stage loaded while the comparator reads it");

  a_one_chain_shifts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(&i_shift))
  else $error("both holding chains shift in one cycle");
`endif

endmodule
