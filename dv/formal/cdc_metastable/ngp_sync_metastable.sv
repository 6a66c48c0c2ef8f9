// Proof model of ngp_sync in which the first stage may take each bit that
// changed since its last edge at the value it had there, one cycle late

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

  // The proof script makes every step with i_clk high an edge, and a flop on
  // i_clk takes its input from the step before. The harness gives each clock
  // an edge at least every other step. The first stage takes the input as it
  // stood at a free step since the step its last edge took, and each bit
  // that changed in the step before that one may still be old. A single bit
  // can so come a whole cycle late, and a word that jumps at a reset can be
  // taken as a mix. Bits of a word that changed at different steps keep
  // their order in time: we take a bit late only with every bit that changed
  // after it, because a bit that settled well before the edge is not
  // metastable. The history is packed, because the proof script turns flops
  // on global_clk into flops on the solver step, and not memories.
  logic                        global_clk;
  logic [      1:0][WIDTH-1:0] history_r = {2{RESET_VALUE}};
  logic [      2:0][WIDTH-1:0] history;
  logic                        since_edge;
  logic                        pick_step;
  logic                        back;
  logic [WIDTH-1:0]            take_old;
  logic [WIDTH-1:0]            capture;
  logic [WIDTH-1:0]            sync_r                       [STAGES];

  // Input history
  always_ff @(posedge global_clk) begin
    history_r <= {history_r[0], i_async};
  end

  assign history = {history_r, i_async};
  assign since_edge = !i_clk;

  // The value taken
  assign back = pick_step && since_edge;
  assign capture = (history[back] & ~take_old) | (history[32'(back)+1] & take_old);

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
