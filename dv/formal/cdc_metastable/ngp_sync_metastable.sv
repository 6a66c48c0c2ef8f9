// Proof model of ngp_sync in which the first stage may resolve each bit that
// changed in the solver step before its edge to the old value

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

  // The proof script turns flops on global_clk into flops on the solver step.
  // A flop on i_clk takes its input from the step before its edge, so a bit
  // that changed in that step is the one still settling. Each such bit is
  // taken old or new on its own, and a pointer that jumps to zero can be
  // taken as a mix that it never held.
  logic             global_clk;
  logic [WIDTH-1:0] async_step_r = RESET_VALUE;
  (* anyseq *) logic [WIDTH-1:0] take_old;
  logic [WIDTH-1:0] capture;
  logic [WIDTH-1:0] sync_r[STAGES];

  always_ff @(posedge global_clk) begin
    async_step_r <= i_async;
  end

  assign capture = (i_async & ~take_old) | (async_step_r & take_old);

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

endmodule
