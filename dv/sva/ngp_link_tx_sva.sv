// Concurrent twins of the link framer proof, bound into every framer

module ngp_link_tx_sva
  import ngp_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_desc_valid,
    input logic                                 o_desc_ready,
    input link_tx_desc_t                        i_desc,
    input logic [NUM_LINK_LANE*LANE_WORD_W-1:0] o_tx_data,
    input logic [            NUM_LINK_LANE-1:0] o_tx_ctrl,
    input logic [            NUM_LINK_LANE-1:0] o_tx_valid
);

  localparam int GAP_W = $clog2(ALIGN_INTERVAL);
  localparam int FRAME_COUNT_W = $clog2(FRAME_DATA_COLUMNS + 1);
  localparam logic [GAP_W-1:0] GAP_DUE = GAP_W'(ALIGN_INTERVAL - 1);
  localparam logic [GAP_W-1:0] GAP_AFTER_RESET = GAP_W'(ALIGN_INTERVAL - 5);

  // Column classes
  logic [7:0] seq;
  logic       lanes_idle;
  logic       lanes_align;
  logic       lanes_data;
  logic       header;

  assign seq = o_tx_data[23:16];

  always_comb begin
    lanes_idle  = o_tx_ctrl == '1;
    lanes_align = o_tx_ctrl == '1;
    for (int lane = 0; lane < NUM_LINK_LANE; lane++) begin
      lanes_idle &= o_tx_data[lane*LANE_WORD_W+:LANE_WORD_W] == LANE_WORD_W'(LINK_IDLE_CODE);
      lanes_align &= o_tx_data[lane*LANE_WORD_W+:LANE_WORD_W] ==
          LANE_WORD_W'({~seq, seq, 8'(lane), LINK_ALIGN_CODE});
    end
  end

  assign lanes_data = o_tx_ctrl == '0;

  // Lane watch
  logic                     after_align_r;
  logic [FRAME_COUNT_W-1:0] frame_count_r;
  logic [        GAP_W-1:0] gap_r;
  logic [              7:0] next_seq_r;
  logic [              1:0] pending_r;
  logic                     sent_pop;

  assign header = lanes_data && after_align_r;
  assign sent_pop = i_desc_valid && o_desc_ready && !i_desc.cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_align_r <= 1'b0;
      frame_count_r <= '0;
      gap_r         <= GAP_AFTER_RESET;
      next_seq_r    <= '0;
      pending_r     <= '0;
    end else begin
      pending_r <= pending_r + 2'(sent_pop) - 2'(header);
      if (o_tx_valid == '1) begin
        after_align_r <= lanes_align;
        if (lanes_align) begin
          gap_r      <= '0;
          next_seq_r <= seq + 1'b1;
        end else begin
          gap_r <= gap_r + 1'b1;
        end
        if (lanes_data) begin
          frame_count_r <= frame_count_r == FRAME_COUNT_W'(FRAME_DATA_COLUMNS - 1) ? '0 :
              frame_count_r + 1'b1;
        end
      end
    end
  end

  // The checks start at the first reset. The lanes answer the reset of the
  // edge before, which sits in the antecedent and not in disable iff, because
  // disable iff sees a register updated at the same edge.
  bit checks_on_r;
  bit past_rst_n_r;

  initial checks_on_r = 1'b0;
  initial past_rst_n_r = 1'b0;

  always @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  // Assertions
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_tx_valid == '0);

  a_valid_out_of_reset :
  assert property (@(posedge i_clk) disable iff (!checks_on_r) i_rst_n |=> o_tx_valid == '1);

  a_column_kind :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r |-> lanes_idle || lanes_align || lanes_data);

  a_frame_starts_after_align :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && lanes_data && frame_count_r == '0 |-> after_align_r);

  a_frame_back_to_back :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && frame_count_r != '0 |-> lanes_data);

  a_align_spacing :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && gap_r == GAP_DUE |-> lanes_align);

  a_align_numbers :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && lanes_align |-> seq == next_seq_r);

  a_no_frame_without_descriptor :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && header |-> pending_r != '0);

  a_each_frame_sent_once :
  assert property (@(posedge i_clk) disable iff (!checks_on_r) past_rst_n_r |-> pending_r <= 2'd1);

endmodule

bind ngp_link_tx_framer ngp_link_tx_sva u_link_tx_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_desc_valid(i_desc_valid),
    .o_desc_ready(o_desc_ready),
    .i_desc      (i_desc),
    .o_tx_data   (o_tx_data),
    .o_tx_ctrl   (o_tx_ctrl),
    .o_tx_valid  (o_tx_valid)
);
