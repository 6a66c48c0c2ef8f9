// Evaluation pipeline of the model engine.
//
// Each issued pair gets its delay and phase state from the closed form at
// k = 0 or k = 1, or from the state RAM, which we advance by one forward
// difference per visit. The table fields come from the active bank the cycle
// after the read, and the phasor turns the phase into the lane weights.

module ngp_engine_eval
  import ngp_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Pair from the schedule
    input  logic                                i_issue,
    input  logic         [          TICK_W-1:0] i_tick,
    input  logic         [$clog2(NUM_PAIR)-1:0] i_order,
    input  logic                                i_table_valid,
    input  pair_source_e                        i_source,
    // Active bank
    output logic                                o_read,
    output logic         [$clog2(NUM_PAIR)-1:0] o_read_pair,
    input  logic         [                31:0] i_c0,
    input  logic         [                31:0] i_c1,
    input  logic         [                31:0] i_c2,
    input  logic         [                31:0] i_p0,
    input  logic         [                31:0] i_p1,
    input  gain_t                               i_gain_x,
    input  gain_t                               i_gain_y,
    // Lane shadows
    output lane_load_t                          o_load
);

  localparam int PAIR_W = $clog2(NUM_PAIR);
  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int ANT_W = $clog2(NUM_ANT);
  localparam int SLOT_W = $clog2(NUM_SLOT);
  localparam int ORDER_W = PAIR_W;
  localparam int TAU_W = 64;
  localparam int DELTA_W = 64;
  localparam int PHI_W = 40;
  localparam int STATE_W = TAU_W + DELTA_W + PHI_W;
  localparam int FIELD_W = 32;
  localparam int NEG_W = 54;

  localparam logic signed [7:0] OFFSET_MAX = 8'sd127;
  localparam logic signed [7:0] OFFSET_MIN = -8'sd128;

  // Side fields carried through the phasor
  localparam int SIDE_W = TICK_W + CTX_W + ANT_W + SLOT_W + 1 + OFFSET_W + RESIDUE_W + STEP_W;

  // Stage 4: table and state reads
  logic                         s4_issue_r;
  logic                         s4_read;
  logic         [   TICK_W-1:0] s4_tick_r;
  logic         [  ORDER_W-1:0] s4_order_r;
  logic                         s4_table_valid_r;
  pair_source_e                 s4_source_r;
  logic         [   PAIR_W-1:0] s4_pair;

  // Stage 5: table fields from the active bank
  logic                         s5_issue_r;
  logic         [   TICK_W-1:0] s5_tick_r;
  logic         [  ORDER_W-1:0] s5_order_r;
  logic                         s5_table_valid_r;
  pair_source_e                 s5_source_r;
  logic         [  STATE_W-1:0] stored;

  // Stage 6: closed-form partial sums
  logic                         s6_issue_r;
  logic         [   TICK_W-1:0] s6_tick_r;
  logic         [  ORDER_W-1:0] s6_order_r;
  logic                         s6_table_valid_r;
  pair_source_e                 s6_source_r;
  logic         [  FIELD_W-1:0] s6_c0_r;
  logic         [  FIELD_W-1:0] s6_c1_r;
  logic         [  FIELD_W-1:0] s6_c2_r;
  logic         [  FIELD_W-1:0] s6_p0_r;
  logic         [  FIELD_W-1:0] s6_p1_r;
  logic         [  STATE_W-1:0] s6_stored_r;
  gain_t                        s6_gain_x_r;
  gain_t                        s6_gain_y_r;
  logic         [  DELTA_W-1:0] c1_term;
  logic         [  DELTA_W-1:0] c2_term;

  // Stage 7: closed forms at k = 1
  logic                         s7_issue_r;
  logic         [   TICK_W-1:0] s7_tick_r;
  logic         [  ORDER_W-1:0] s7_order_r;
  logic                         s7_table_valid_r;
  pair_source_e                 s7_source_r;
  logic         [  FIELD_W-1:0] s7_c0_r;
  logic         [  DELTA_W-1:0] s7_c1_term_r;
  logic         [  DELTA_W-1:0] s7_c2_term_r;
  logic         [  DELTA_W-1:0] s7_c2_triple_r;
  logic         [  FIELD_W-1:0] s7_p0_r;
  logic         [  FIELD_W-1:0] s7_p1_r;
  logic         [  DELTA_W-1:0] s7_delta_origin_r;
  logic         [    PHI_W-1:0] s7_phi_second_r;
  logic         [  STATE_W-1:0] s7_stored_r;
  gain_t                        s7_gain_x_r;
  gain_t                        s7_gain_y_r;

  // Stage 8: state of the visit, forward differences and lane values
  logic                         s8_issue_r;
  logic         [   TICK_W-1:0] s8_tick_r;
  logic         [  ORDER_W-1:0] s8_order_r;
  logic                         s8_table_valid_r;
  pair_source_e                 s8_source_r;
  logic         [  FIELD_W-1:0] s8_c0_r;
  logic         [  DELTA_W-1:0] s8_c2_term_r;
  logic         [  FIELD_W-1:0] s8_p0_r;
  logic         [  FIELD_W-1:0] s8_p1_r;
  logic         [  DELTA_W-1:0] s8_delta_origin_r;
  logic         [    TAU_W-1:0] s8_tau_second_r;
  logic         [  DELTA_W-1:0] s8_delta_second_r;
  logic         [    PHI_W-1:0] s8_phi_second_r;
  logic         [  STATE_W-1:0] s8_stored_r;
  gain_t                        s8_gain_x_r;
  gain_t                        s8_gain_y_r;
  logic         [    TAU_W-1:0] tau;
  logic         [  DELTA_W-1:0] delta;
  logic         [    PHI_W-1:0] phi;
  logic         [   STEP_W-1:0] step;
  logic signed  [ OFFSET_W-1:0] offset;

  // Stage 9: state write-back and lane values
  logic                         s9_issue_r;
  logic         [   TICK_W-1:0] s9_tick_r;
  logic         [  ORDER_W-1:0] s9_order_r;
  logic                         s9_table_valid_r;
  logic         [  STATE_W-1:0] s9_next_r;
  logic signed  [ OFFSET_W-1:0] s9_offset_r;
  logic         [RESIDUE_W-1:0] s9_residue_r;
  logic signed  [   STEP_W-1:0] s9_step_r;
  logic         [  PHASE_W-1:0] s9_theta_r;
  gain_t                        s9_gain_x_r;
  gain_t                        s9_gain_y_r;
  logic         [   PAIR_W-1:0] s9_pair;

  // Phasor output
  logic                         phasor_valid;
  logic         [   SIDE_W-1:0] phasor_side_in;
  logic         [   SIDE_W-1:0] phasor_side;
  weight_t                      phasor_weight_x;
  weight_t                      phasor_weight_y;
  logic         [   TICK_W-1:0] out_tick;
  logic         [    CTX_W-1:0] out_ctx;
  logic         [    ANT_W-1:0] out_antenna;
  logic         [   SLOT_W-1:0] out_slot;
  logic                         out_table_valid;
  logic signed  [ OFFSET_W-1:0] out_offset;
  logic         [RESIDUE_W-1:0] out_residue;
  logic signed  [   STEP_W-1:0] out_step;

  // Pair index in the table and state RAMs: 32a + 4j + s
  function automatic logic [PAIR_W-1:0] pair_index(input logic [ORDER_W-1:0] order);
    return {order[SLOT_W+:ANT_W], order[ORDER_W-1-:CTX_W], order[SLOT_W-1:0]};
  endfunction

  // Stage 4: table and state reads

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_issue_r <= 1'b0;
    end else begin
      s4_issue_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_tick_r        <= i_tick;
    s4_order_r       <= i_order;
    s4_table_valid_r <= i_table_valid;
    s4_source_r      <= i_source;
  end

  // The table read is held low in reset here, because the table banks take
  // no reset and the pipeline behind it is known only from the first edge
  // that samples the reset
  assign s4_read = i_rst_n && s4_issue_r && s4_table_valid_r;
  assign s4_pair = pair_index(s4_order_r);

  assign o_read = s4_read;
  assign o_read_pair = s4_pair;

  ngp_ram_1r1w #(
      .DEPTH(NUM_PAIR),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk     (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_we      (s9_issue_r && s9_table_valid_r),
      .i_waddr   (s9_pair),
      .i_wdata   (s9_next_r),
      .i_rd_rst_n(i_rst_n),
      .i_re      (s4_read),
      .i_raddr   (s4_pair),
      .o_rdata   (stored)
  );

  // Stage 5: table fields, registered straight off the RAMs

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_issue_r <= 1'b0;
      s6_issue_r <= 1'b0;
      s7_issue_r <= 1'b0;
      s8_issue_r <= 1'b0;
    end else begin
      s5_issue_r <= s4_issue_r;
      s6_issue_r <= s5_issue_r;
      s7_issue_r <= s6_issue_r;
      s8_issue_r <= s7_issue_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_tick_r        <= s4_tick_r;
    s5_order_r       <= s4_order_r;
    s5_table_valid_r <= s4_table_valid_r;
    s5_source_r      <= s4_source_r;
  end

  always_ff @(posedge i_clk) begin
    s6_tick_r        <= s5_tick_r;
    s6_order_r       <= s5_order_r;
    s6_table_valid_r <= s5_table_valid_r;
    s6_source_r      <= s5_source_r;
    s6_c0_r          <= i_c0;
    s6_c1_r          <= i_c1;
    s6_c2_r          <= i_c2;
    s6_p0_r          <= i_p0;
    s6_p1_r          <= i_p1;
    s6_gain_x_r      <= i_gain_x;
    s6_gain_y_r      <= i_gain_y;
    s6_stored_r      <= stored;
  end

  // Stage 6: closed form at k = 0 and partial sums for k = 1

  // c1 << 14 and c2, sign-extended to 64 bits
  assign c1_term = {{(DELTA_W - FIELD_W - 14) {s6_c1_r[FIELD_W-1]}}, s6_c1_r, 14'd0};
  assign c2_term = {{(DELTA_W - FIELD_W) {s6_c2_r[FIELD_W-1]}}, s6_c2_r};

  always_ff @(posedge i_clk) begin
    s7_tick_r         <= s6_tick_r;
    s7_order_r        <= s6_order_r;
    s7_table_valid_r  <= s6_table_valid_r;
    s7_source_r       <= s6_source_r;
    s7_c0_r           <= s6_c0_r;
    s7_c1_term_r      <= c1_term;
    s7_c2_term_r      <= c2_term;
    s7_c2_triple_r    <= c2_term + (c2_term << 1);
    s7_p0_r           <= s6_p0_r;
    s7_p1_r           <= s6_p1_r;
    s7_delta_origin_r <= c1_term + c2_term;
    s7_phi_second_r   <= {s6_p0_r, 8'd0} + {{(PHI_W - FIELD_W) {s6_p1_r[FIELD_W-1]}}, s6_p1_r};
    s7_stored_r       <= s6_stored_r;
    s7_gain_x_r       <= s6_gain_x_r;
    s7_gain_y_r       <= s6_gain_y_r;
  end

  // Stage 7: closed forms at k = 1

  always_ff @(posedge i_clk) begin
    s8_tick_r <= s7_tick_r;
    s8_order_r <= s7_order_r;
    s8_table_valid_r <= s7_table_valid_r;
    s8_source_r <= s7_source_r;
    s8_c0_r <= s7_c0_r;
    s8_c2_term_r <= s7_c2_term_r;
    s8_p0_r <= s7_p0_r;
    s8_p1_r <= s7_p1_r;
    s8_delta_origin_r <= s7_delta_origin_r;
    s8_tau_second_r <= {
      s7_delta_origin_r[TAU_W-1:FIELD_W] + s7_c0_r, s7_delta_origin_r[FIELD_W-1:0]
    };
    s8_delta_second_r <= s7_c1_term_r + s7_c2_triple_r;
    s8_phi_second_r <= s7_phi_second_r;
    s8_stored_r <= s7_stored_r;
    s8_gain_x_r <= s7_gain_x_r;
    s8_gain_y_r <= s7_gain_y_r;
  end

  // Stage 8: state of the visit, forward differences and lane values

  always_comb begin
    case (s8_source_r)
      FROM_ORIGIN: begin
        tau   = {s8_c0_r, 32'd0};
        delta = s8_delta_origin_r;
        phi   = {s8_p0_r, 8'd0};
      end
      FROM_SECOND: begin
        tau   = s8_tau_second_r;
        delta = s8_delta_second_r;
        phi   = s8_phi_second_r;
      end
      default: begin
        {tau, delta, phi} = s8_stored_r;
      end
    endcase
  end

  // Bits 53 to 22 of -delta, with the carry of the low bits folded in
  assign step = ~delta[NEG_W-1-:STEP_W] + STEP_W'(delta[NEG_W-STEP_W-1:0] == '0);

  always_comb begin
    logic signed [15:0] whole;
    whole = tau[TAU_W-1-:16];
    if (whole > 16'(OFFSET_MAX)) begin
      offset = OFFSET_MAX;
    end else if (whole < 16'(OFFSET_MIN)) begin
      offset = OFFSET_MIN;
    end else begin
      offset = OFFSET_W'(whole);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s9_issue_r <= 1'b0;
    end else begin
      s9_issue_r <= s8_issue_r;
    end
  end

  // Fields of pairs without a valid table are sent as zero
  always_ff @(posedge i_clk) begin
    s9_tick_r <= s8_tick_r;
    s9_order_r <= s8_order_r;
    s9_table_valid_r <= s8_table_valid_r;
    s9_next_r <= {
      tau + delta,
      delta + (s8_c2_term_r << 1),
      phi + {{(PHI_W - FIELD_W) {s8_p1_r[FIELD_W-1]}}, s8_p1_r}
    };
    s9_offset_r <= s8_table_valid_r ? offset : '0;
    s9_residue_r <= s8_table_valid_r ? tau[47:16] : '0;
    s9_step_r <= s8_table_valid_r ? step : '0;
    s9_theta_r <= phi[PHI_W-1-:PHASE_W];
    s9_gain_x_r <= s8_gain_x_r;
    s9_gain_y_r <= s8_gain_y_r;
  end

  assign s9_pair = pair_index(s9_order_r);

  // Phasor and lane load

  assign phasor_side_in = {
    s9_tick_r,
    s9_order_r[ORDER_W-1-:CTX_W],
    s9_order_r[SLOT_W+:ANT_W],
    s9_order_r[SLOT_W-1:0],
    s9_table_valid_r,
    s9_offset_r,
    s9_residue_r,
    s9_step_r
  };

  ngp_phasor #(
      .SIDE_W(SIDE_W)
  ) u_phasor (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (s9_issue_r),
      .i_theta   (s9_theta_r),
      .i_gain_x  (s9_gain_x_r),
      .i_gain_y  (s9_gain_y_r),
      .i_side    (phasor_side_in),
      .o_valid   (phasor_valid),
      .o_weight_x(phasor_weight_x),
      .o_weight_y(phasor_weight_y),
      .o_side    (phasor_side)
  );

  assign {out_tick, out_ctx, out_antenna, out_slot, out_table_valid, out_offset, out_residue,
          out_step} = phasor_side;

  // Fields are sent as zero between pairs, because the pipeline behind them
  // is not reset
  always_comb begin
    o_load = '0;
    o_load.valid = phasor_valid;
    if (phasor_valid) begin
      o_load.tick = out_tick;
      o_load.ctx = out_ctx;
      o_load.antenna = out_antenna;
      o_load.slot = out_slot;
      o_load.table_valid = out_table_valid;
      o_load.offset = out_offset;
      o_load.residue = out_residue;
      o_load.step = out_step;
      o_load.weight_x = out_table_valid ? phasor_weight_x : '0;
      o_load.weight_y = out_table_valid ? phasor_weight_y : '0;
    end
  end

  // Assertions

  a_load_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_load.valid));

  a_load_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load.valid |-> !$isunknown(o_load));

endmodule
