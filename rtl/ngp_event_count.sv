// Number of set bits of an event word, two registers after it. The first
// stage sums groups of GROUP bits and the second adds up the group sums.
module ngp_event_count #(
    parameter int IN_W  = 64,
    parameter int GROUP = 8,
    parameter int OUT_W = $clog2(IN_W + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [ IN_W-1:0] i_event,
    output logic [OUT_W-1:0] o_count
);

  localparam int NUM_GROUP = IN_W / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);

  // Group sums
  logic [GROUP_W-1:0] group_nxt[NUM_GROUP];
  logic [GROUP_W-1:0] group_r  [NUM_GROUP];

  always_comb begin
    for (int group = 0; group < NUM_GROUP; group++) begin
      group_nxt[group] = '0;
      for (int position = GROUP * group; position < GROUP * (group + 1); position++) begin
        group_nxt[group] += GROUP_W'(i_event[position]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int group = 0; group < NUM_GROUP; group++) begin
        group_r[group] <= '0;
      end
    end else begin
      group_r <= group_nxt;
    end
  end

  // Total
  logic [OUT_W-1:0] count_nxt;
  logic [OUT_W-1:0] count_r;

  always_comb begin
    count_nxt = '0;
    for (int group = 0; group < NUM_GROUP; group++) begin
      count_nxt += OUT_W'(group_r[group]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_count = count_r;

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (IN_W % GROUP == 0)
    else $fatal(1, "event width %0d not a multiple of the group size %0d", IN_W, GROUP);
    assert (OUT_W >= $clog2(IN_W + 1))
    else $fatal(1, "count width %0d too narrow for %0d events", OUT_W, IN_W);
  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_count) <= IN_W)
  else $error("event count above the event width");

  a_count_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> 32'(o_count) == $countones(
      $past(i_event, 2)
  ))
  else $error("event count not the set bits of two cycles before");
`endif

endmodule
