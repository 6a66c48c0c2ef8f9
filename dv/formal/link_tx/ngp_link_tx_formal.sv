// Proof harness of the link framer. The inputs are free, and the lanes are
// watched column by column. With ALIGN_PROOF defined it checks the ALIGN
// columns by induction, and otherwise the frames and the valid.

module ngp_link_tx_formal
  import ngp_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_column_valid,
    input logic                                      i_column_flush,
    input logic                                      i_desc_valid,
    input logic                                      i_desc_cancel,
    input logic [$clog2(TX_FRAME_WORDS+1)-1:0]       i_desc_words,
    input logic                                      i_desc_flush
);

  localparam int GAP_W = $clog2(ALIGN_INTERVAL);
  localparam int FRAME_COUNT_W = $clog2(FRAME_DATA_COLUMNS + 1);
  localparam logic [GAP_W-1:0] GAP_DUE = GAP_W'(ALIGN_INTERVAL - 1);
  localparam logic [GAP_W-1:0] GAP_AFTER_RESET = GAP_W'(ALIGN_INTERVAL - 5);

  link_tx_desc_t                                  desc;
  logic                                           column_ready;
  logic                                           desc_ready;
  logic          [NUM_LINK_LANE*LANE_WORD_W-1:0] tx_data;
  logic          [            NUM_LINK_LANE-1:0] tx_ctrl;
  logic          [            NUM_LINK_LANE-1:0] tx_valid;

  // Only the cancel flag and the word count steer the framer, so the other
  // fields are zero
  always_comb begin
    desc = '0;
    desc.cancel = i_desc_cancel;
    desc.words = i_desc_words;
  end

  ngp_link_tx_framer u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_column_valid(i_column_valid),
      .o_column_ready(column_ready),
      .i_column      ('0),
      .i_column_flush(i_column_flush),
      .i_desc_valid  (i_desc_valid),
      .o_desc_ready  (desc_ready),
      .i_desc        (desc),
      .i_desc_flush  (i_desc_flush),
      .o_tx_data     (tx_data),
      .o_tx_ctrl     (tx_ctrl),
      .o_tx_valid    (tx_valid)
  );

  // Start in reset
  logic started_r = 1'b0;
  logic past_rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    past_rst_n_r <= i_rst_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Contract of the crossing FIFOs: the descriptor at the head stays unchanged
  // until it is taken, and when a FIFO stops, its valid falls and stays low
  // through the flush that follows a cycle later
  logic          waiting_r;
  logic          dropped_r;
  link_tx_desc_t desc_r;

  always_ff @(posedge i_clk) begin
    waiting_r <= i_rst_n && i_desc_valid && !desc_ready;
    dropped_r <= i_rst_n && waiting_r && !i_desc_valid;
    desc_r    <= desc;
  end

  always_comb begin
    if (started_r && i_rst_n && waiting_r && i_desc_valid) begin
      assume (desc == desc_r);
    end
    if (started_r && i_rst_n && dropped_r) begin
      assume (i_desc_flush && !i_desc_valid);
    end
    if (i_desc_flush) begin
      assume (!i_desc_valid);
    end
    if (i_column_flush) begin
      assume (!i_column_valid);
    end
  end

  // Column classes, from the control bits and the low bytes of lane 0. The
  // simulation twin checks every lane word in full.
  logic [7:0] seq;
  logic       lanes_idle;
  logic       lanes_align;
  logic       lanes_data;
  logic       header;

  assign seq = tx_data[23:16];
  assign lanes_idle = tx_ctrl == '1 && tx_data[7:0] == LINK_IDLE_CODE;
  assign lanes_align = tx_ctrl == '1 && tx_data[7:0] == LINK_ALIGN_CODE;
  assign lanes_data = tx_ctrl == '0;

  // Lane watch: frame progress, ALIGN spacing and numbers, and descriptors
  // popped without a cancel whose frame has not shown its header yet
  logic                     after_align_r;
  logic [FRAME_COUNT_W-1:0] frame_count_r;
  logic [        GAP_W-1:0] gap_r;
  logic [              7:0] next_seq_r;
  logic [              1:0] pending_r;
  logic                     sent_pop;

  assign header = lanes_data && after_align_r;
  assign sent_pop = i_desc_valid && desc_ready && !i_desc_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      after_align_r <= 1'b0;
      frame_count_r <= '0;
      gap_r         <= GAP_AFTER_RESET;
      next_seq_r    <= '0;
      pending_r     <= '0;
    end else begin
      pending_r <= pending_r + 2'(sent_pop) - 2'(header);
      if (tx_valid == '1) begin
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

  // Properties
`ifndef ALIGN_PROOF
  always_comb begin
    if (started_r && !past_rst_n_r) begin
      p_no_valid_in_reset : assert (tx_valid == '0);
    end
    if (started_r && past_rst_n_r) begin
      p_valid_out_of_reset : assert (tx_valid == '1);
      p_column_kind : assert (lanes_idle || lanes_align || lanes_data);
      p_frame_starts_after_align : assert (!(lanes_data && frame_count_r == '0) || after_align_r);
      p_frame_back_to_back : assert (lanes_data || frame_count_r == '0);
      p_no_frame_without_descriptor : assert (!header || pending_r != '0);
      p_each_frame_sent_once : assert (pending_r <= 2'd1);
    end
  end
`else
  // Helpers for the induction. The lanes show the framer's column of four
  // cycles before, so the lane watch's gap and next number equal the
  // framer's own counters four cycles back, five columns after a reset.
  localparam int SETTLE = 5;
  localparam int STAGES = 4;

  logic [      2:0]           settle_r;
  logic [STAGES-1:0][GAP_W-1:0] gap_shadow_r;
  logic [STAGES-1:0][      7:0] seq_shadow_r;
  logic                       settled;
  logic                       sending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != 3'(SETTLE)) begin
      settle_r <= settle_r + 1'b1;
    end
    gap_shadow_r <= {gap_shadow_r[STAGES-2:0], u_dut.gap_r};
    seq_shadow_r <= {seq_shadow_r[STAGES-2:0], u_dut.sequence_r};
  end

  assign settled = settle_r == 3'(SETTLE);

  // FRAMER_SEND
  assign sending = u_dut.state_r == 2'd1;

  always_comb begin
    if (started_r && past_rst_n_r) begin
      p_align_spacing : assert (gap_r != GAP_DUE || lanes_align);
      p_align_numbers : assert (!lanes_align || seq == next_seq_r);
    end
    if (started_r && i_rst_n && past_rst_n_r && settled) begin
      h_gap_four_back : assert (gap_r == gap_shadow_r[STAGES-1]);
      h_seq_four_back : assert (next_seq_r == seq_shadow_r[STAGES-1]);
    end
    if (started_r) begin
      h_settle_range : assert (settle_r <= 3'(SETTLE));
    end
    if (started_r && past_rst_n_r) begin
      h_index_in_frame : assert (!sending || (u_dut.index_r != '0 &&
          u_dut.index_r <= FRAME_COUNT_W'(FRAME_DATA_COLUMNS)));
      h_gap_in_frame : assert (!sending || u_dut.gap_r == GAP_W'(u_dut.index_r - 1'b1));
    end
  end
`endif

endmodule
