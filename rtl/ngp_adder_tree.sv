// Sum and contributor count of the 16 antennas of one slot and polarization
module ngp_adder_tree
  import ngp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  lane_out_t [NUM_ANT-1:0] i_lane,
    input  logic      [NUM_ANT-1:0] i_contrib,
    output sum_t                    o_sum,
    output logic      [COUNT_W-1:0] o_count
);

  localparam int GROUP = 4;
  localparam int NUM_GROUP = NUM_ANT / GROUP;
  localparam int GROUP_W = LANE_OUT_W + $clog2(GROUP);
  localparam int GROUP_COUNT_W = $clog2(GROUP + 1);

  // Two adder levels per stage: groups of four, then the four groups
  logic signed [GROUP_W-1:0] group_re_nxt[NUM_GROUP];
  logic signed [GROUP_W-1:0] group_im_nxt[NUM_GROUP];
  logic [GROUP_COUNT_W-1:0] group_count_nxt[NUM_GROUP];
  logic signed [GROUP_W-1:0] group_re_r[NUM_GROUP];
  logic signed [GROUP_W-1:0] group_im_r[NUM_GROUP];
  logic [GROUP_COUNT_W-1:0] group_count_r[NUM_GROUP];

  always_comb begin
    for (int group = 0; group < NUM_GROUP; group++) begin
      group_re_nxt[group] = '0;
      group_im_nxt[group] = '0;
      group_count_nxt[group] = '0;
      for (int lane = GROUP * group; lane < GROUP * (group + 1); lane++) begin
        group_re_nxt[group] += GROUP_W'(i_lane[lane].re);
        group_im_nxt[group] += GROUP_W'(i_lane[lane].im);
        group_count_nxt[group] += GROUP_COUNT_W'(i_contrib[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    group_re_r <= group_re_nxt;
    group_im_r <= group_im_nxt;
    group_count_r <= group_count_nxt;
  end

  sum_t sum_nxt;
  sum_t sum_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] count_r;

  always_comb begin
    sum_nxt   = '0;
    count_nxt = '0;
    for (int group = 0; group < NUM_GROUP; group++) begin
      sum_nxt.re += SUM_W'(group_re_r[group]);
      sum_nxt.im += SUM_W'(group_im_r[group]);
      count_nxt += COUNT_W'(group_count_r[group]);
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum_nxt;
  end

  // The count is reset so that a row after reset never shows stale counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_sum   = sum_r;
  assign o_count = count_r;

  // Assertions
  // A lane still shows its last output in the first cycle after a reset of one
  // edge, with its contribution bit already cleared, so the input checks skip
  // that cycle
  for (genvar lane = 0; lane < NUM_ANT; lane++) begin : g_check
    a_idle_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && !i_contrib[lane] |-> i_lane[lane] == '0)
    else $error("antenna %0d adds a value without contributing", lane);
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(NUM_ANT))
  else $error("contributor count above %0d", NUM_ANT);

  a_empty_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_contrib == '0 |-> ##TREE_LAT o_sum == '0)
  else $error("row sum not zero without contributors");

  a_empty_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_contrib == '0 |-> ##TREE_LAT o_count == '0)
  else $error("contributor count not zero without contributors");

endmodule
