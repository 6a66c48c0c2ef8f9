// Multi-flop synchronizer for status bits and gray-coded pointers

module ngp_sync #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_async,
    output logic [WIDTH-1:0] o_sync
);

  logic [WIDTH-1:0] sync_r  [STAGES];
  logic [WIDTH-1:0] capture;

  // First stage input
`ifdef SYNTHESIS
  assign capture = i_async;
`else
  // With +ngp_sync_jitter the first stage may take the input one cycle late,
  // as when its flop resolves to the old value. The whole word moves together,
  // so a gray pointer only shows values it really held, while two
  // synchronizers launched in the same cycle can still arrive a cycle apart.
  bit               jitter_enable;
  logic [WIDTH-1:0] async_prev_r;
  logic             late_r;

  initial jitter_enable = $test$plusargs("ngp_sync_jitter");

  always_ff @(posedge i_clk) begin
    async_prev_r <= i_async;
    late_r       <= jitter_enable && $urandom_range(1) == 1;
  end

  assign capture = late_r ? async_prev_r : i_async;
`endif

  // Flop chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        sync_r[stage] <= RESET_VALUE;
      end
    end else begin
      sync_r[0] <= capture;
      for (int stage = 1; stage < STAGES; stage++) begin
        sync_r[stage] <= sync_r[stage-1];
      end
    end
  end

  assign o_sync = sync_r[STAGES-1];

  // Assertions
  if (STAGES < 2) begin : g_stages_check
    $error("ngp_sync needs at least two stages");
  end

`ifndef SYNTHESIS
  a_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_sync == RESET_VALUE);
`endif

endmodule
