// Per-AP power and per-antenna flag counts over written input beats
module ngp_ingest_stats
  import ngp_pkg::*;
#(
    localparam int PWR_SAMPLES_W = 17
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_wr_valid,
    input  width_e                                    i_wr_width,
    input  logic   [ NUM_ANT_4BIT-1:0]                i_wr_flag,
    input  logic   [       AXIS_W-1:0]                i_wr_data,
    input  logic   [PWR_SAMPLES_W-1:0]                i_pwr_samples,
    output logic   [  NUM_AP_4BIT-1:0][COUNTER_W-1:0] o_power,
    output logic   [ NUM_ANT_4BIT-1:0][COUNTER_W-1:0] o_flagcnt
);

  localparam int AP_W = 2 * SAMPLE_W;
  localparam int AP_4BIT_W = 2 * SAMPLE_4BIT_W;
  localparam int NUM_UPPER = NUM_AP_4BIT - NUM_AP;
  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int SQUARE_4BIT_W = 2 * SAMPLE_4BIT_W - 1;
  localparam int POWER_4BIT_W = 24;

  // Squares
  // With 4-bit input AP p sits in byte p, so the first 32 APs take their
  // operands through a width mux and the upper 32 exist for 4-bit input only.
  logic                                         square_valid_r;
  width_e                                       square_width_r;
  logic   [NUM_ANT_4BIT-1:0]                    square_flag_r;
  logic   [      NUM_AP-1:0][     SQUARE_W-1:0] square_i_r;
  logic   [      NUM_AP-1:0][     SQUARE_W-1:0] square_q_r;
  logic   [   NUM_UPPER-1:0][SQUARE_4BIT_W-1:0] upper_square_i_r;
  logic   [   NUM_UPPER-1:0][SQUARE_4BIT_W-1:0] upper_square_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_valid_r <= 1'b0;
      square_flag_r  <= '0;
    end else begin
      square_valid_r <= i_wr_valid;
      square_flag_r  <= i_wr_valid ? i_wr_flag : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    square_width_r <= i_wr_width;
    for (int p = 0; p < NUM_AP; p++) begin
      logic signed [SAMPLE_W-1:0] value_i;
      logic signed [SAMPLE_W-1:0] value_q;
      if (i_wr_width == WIDTH_4BIT) begin
        value_i = SAMPLE_W'(signed'(i_wr_data[AP_4BIT_W*p+:SAMPLE_4BIT_W]));
        value_q = SAMPLE_W'(signed'(i_wr_data[AP_4BIT_W*p+SAMPLE_4BIT_W+:SAMPLE_4BIT_W]));
      end else begin
        value_i = i_wr_data[AP_W*p+:SAMPLE_W];
        value_q = i_wr_data[AP_W*p+SAMPLE_W+:SAMPLE_W];
      end
      square_i_r[p] <= SQUARE_W'(value_i * value_i);
      square_q_r[p] <= SQUARE_W'(value_q * value_q);
    end
    for (int u = 0; u < NUM_UPPER; u++) begin
      logic signed [SAMPLE_4BIT_W-1:0] value_i;
      logic signed [SAMPLE_4BIT_W-1:0] value_q;
      value_i = i_wr_data[AP_4BIT_W*(NUM_AP+u)+:SAMPLE_4BIT_W];
      value_q = i_wr_data[AP_4BIT_W*(NUM_AP+u)+SAMPLE_4BIT_W+:SAMPLE_4BIT_W];
      upper_square_i_r[u] <= SQUARE_4BIT_W'(value_i * value_i);
      upper_square_q_r[u] <= SQUARE_4BIT_W'(value_q * value_q);
    end
  end

  // Power integration
  // The sum of 65,536 beats of at most 2 * 128^2 is at most 2^31, so the
  // 32-bit accumulator never reaches the saturation value of POWER. With
  // 4-bit input a beat adds at most 2 * 8^2, so APs 32 to 63 need 24 bits.
  // The first written beat of the other width starts a new integration,
  // because a sum over both widths means nothing. POWER keeps its values
  // until that integration completes, and POWER[32] to POWER[63] update with
  // 4-bit input only.
  logic   [PWR_SAMPLES_W-1:0]                   beats_r;
  logic   [PWR_SAMPLES_W-1:0]                   beats_base;
  logic   [PWR_SAMPLES_W-1:0]                   beats_target;
  logic                                         beats_last;
  logic                                         fresh;
  width_e                                       sum_width_r;
  logic   [       NUM_AP-1:0][   COUNTER_W-1:0] sum_r;
  logic   [       NUM_AP-1:0][   COUNTER_W-1:0] sum_nxt;
  logic   [       NUM_AP-1:0][   COUNTER_W-1:0] power_r;
  logic   [    NUM_UPPER-1:0][POWER_4BIT_W-1:0] upper_sum_r;
  logic   [    NUM_UPPER-1:0][POWER_4BIT_W-1:0] upper_sum_nxt;
  logic   [    NUM_UPPER-1:0][POWER_4BIT_W-1:0] upper_power_r;

  always_comb begin
    fresh = square_width_r != sum_width_r;
    beats_base = fresh ? '0 : beats_r;
    beats_target = (i_pwr_samples == '0) ? PWR_SAMPLES_W'(1) : i_pwr_samples;
    beats_last = (beats_base + 1'b1) >= beats_target;
    for (int p = 0; p < NUM_AP; p++) begin
      sum_nxt[p] = (fresh ? '0 : sum_r[p]) + COUNTER_W'(square_i_r[p]) + COUNTER_W'(square_q_r[p]);
    end
    for (int u = 0; u < NUM_UPPER; u++) begin
      upper_sum_nxt[u] = (fresh ? '0 : upper_sum_r[u]) + POWER_4BIT_W'(upper_square_i_r[u]) +
          POWER_4BIT_W'(upper_square_q_r[u]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_r       <= '0;
      sum_width_r   <= WIDTH_8BIT;
      sum_r         <= '0;
      power_r       <= '0;
      upper_sum_r   <= '0;
      upper_power_r <= '0;
    end else if (square_valid_r) begin
      sum_width_r <= square_width_r;
      if (beats_last) begin
        beats_r     <= '0;
        sum_r       <= '0;
        upper_sum_r <= '0;
        power_r     <= sum_nxt;
        if (square_width_r == WIDTH_4BIT) begin
          upper_power_r <= upper_sum_nxt;
        end
      end else begin
        beats_r     <= beats_base + 1'b1;
        sum_r       <= sum_nxt;
        upper_sum_r <= (square_width_r == WIDTH_4BIT) ? upper_sum_nxt : '0;
      end
    end
  end

  always_comb begin
    o_power[NUM_AP-1:0] = power_r;
    for (int u = 0; u < NUM_UPPER; u++) begin
      o_power[NUM_AP+u] = COUNTER_W'(upper_power_r[u]);
    end
  end

  // Flag counts
  // With 8-bit input the write side clears the flags of antennas 16 to 31
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_flagcnt <= '0;
    end else begin
      for (int a = 0; a < NUM_ANT_4BIT; a++) begin
        o_flagcnt[a] <= o_flagcnt[a] + COUNTER_W'(square_flag_r[a]);
      end
    end
  end

  // Assertions
  a_beats_below_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    square_valid_r && !beats_last |=> beats_r != '0)
  else $error("power beat count did not advance");

  a_flags_only_on_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !square_valid_r |-> square_flag_r == '0)
  else $error("flag count without a written beat");

  a_upper_flags_4bit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    square_valid_r && square_width_r != WIDTH_4BIT |-> square_flag_r[NUM_ANT_4BIT-1:NUM_ANT] == '0)
  else $error("flag of antenna 16 to 31 with 8-bit input");

endmodule
