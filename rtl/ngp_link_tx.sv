// Link transmitter: packs aligned rows into frame columns and sends them on
// the four lanes.
//
// In the head and middle roles each frame's rows go through the 4-to-3 gearbox
// into the crossing FIFO, followed by the trailer of count sums, and its
// header fields cross in a descriptor written at the last row. Room is taken
// at the frame's second row, when the descriptor of the frame before is
// already in its FIFO. A frame without room, or cut by a flush of the FIFOs,
// is dropped whole and counted at the end of its rows.
module ngp_link_tx
  import ngp_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  role_e             i_role,
    input  logic        [3:0] i_position,
    input  width_e            i_width,
    input  tag_t              i_row_tag,
    input  row_t              i_row,
    input  frame_info_t       i_frame,
    output logic              o_tx_drop,

    input  logic                                 i_tx_clk,
    input  logic                                 i_tx_rst_n,
    output logic [NUM_LINK_LANE*LANE_WORD_W-1:0] o_tx_data,
    output logic [            NUM_LINK_LANE-1:0] o_tx_ctrl,
    output logic [            NUM_LINK_LANE-1:0] o_tx_valid
);

  localparam int INDEX_W = $clog2(FRAME_TICKS);
  localparam int WORDS_W = $clog2(TX_FRAME_WORDS + 1);
  localparam int PART_W = COLUMN_W - ROW_W;
  localparam int DATA_DEPTH_LOG2 = 7;
  localparam int DESC_DEPTH_LOG2 = 1;
  localparam int DESC_W = $bits(link_tx_desc_t);
  localparam int COUNT_SUMS_W = NUM_BEAM * COUNT_SUM_W;
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(FRAME_TICKS - 1);

  // Stage 1: registered rows
  logic                         live1_r;
  logic          [ INDEX_W-1:0] index1_r;
  logic          [  TICK_W-1:0] tick1_r;
  logic          [  MODE_W-1:0] mode1_r;
  logic          [   ROW_W-1:0] row1_r;
  frame_info_t                  frame1_r;
  logic                         unused_tag;

  // Frame tracking
  logic                         first;
  logic                         follow;
  logic                         last;
  logic                         broken;
  logic                         decide;
  logic                         room;
  logic                         accept;
  logic                         cut;
  logic                         tracking_r;
  logic          [ INDEX_W-1:0] next_index_r;
  logic                         writing_r;
  logic          [ WORDS_W-1:0] words_r;
  logic                         cancel_r;
  logic                         tail_r;
  logic                         tail_write_r;
  logic                         end_r;
  logic                         end_write_r;
  logic                         drop_r;

  // Gearbox
  logic          [   ROW_W-1:0] carry_r;
  logic          [COLUMN_W-1:0] group_column;
  logic                         push_nxt;
  logic                         push_r;
  logic                         push_payload_r;
  logic          [COLUMN_W-1:0] push_column_r;
  logic          [COLUMN_W-1:0] trailer;

  // Descriptor
  logic          [  TICK_W-1:0] stamp_r;
  logic          [  MODE_W-1:0] mode_r;
  logic          [         3:0] position_r;
  width_e                       width_r;
  logic                         desc_push;
  link_tx_desc_t                desc;

  // Crossing FIFOs
  logic                         data_wr_ready;
  logic                         data_wr_flush;
  logic                         desc_wr_ready;
  logic                         desc_wr_flush;
  logic                         column_valid;
  logic                         column_ready;
  logic          [COLUMN_W-1:0] column;
  logic                         column_flush;
  logic                         desc_valid;
  logic                         desc_ready;
  logic          [  DESC_W-1:0] desc_word;
  logic                         desc_flush;

  // Stage 1: rows of the transmitting roles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live1_r <= 1'b0;
    end else begin
      live1_r <= i_row_tag.valid && i_row_tag.run && (i_role == ROLE_HEAD || i_role == ROLE_MIDDLE);
    end
  end

  assign unused_tag = ^{i_row_tag.restart, i_row_tag.staged};

  always_ff @(posedge i_clk) begin
    index1_r <= i_row_tag.tick[INDEX_W-1:0];
    tick1_r  <= i_row_tag.tick;
    mode1_r  <= i_row_tag.mode;
    row1_r   <= i_row;
    if (i_row_tag.tick[INDEX_W-1:0] == LAST_INDEX) begin
      frame1_r <= i_frame;
    end
  end

  // Frame tracking. A row out of order or not live breaks the frame, as a stop
  // at the aligner does, and a frame broken after it took room leaves a cancel
  // descriptor for the columns it had written.
  assign first = live1_r && index1_r == '0;
  assign follow = tracking_r && live1_r && index1_r == next_index_r;
  assign last = follow && index1_r == LAST_INDEX;
  assign broken = tracking_r && !follow;
  assign decide = follow && index1_r == INDEX_W'(1);
  assign room = data_wr_ready && desc_wr_ready && !desc_push;
  assign accept = decide && room;

  // A flush, or a push that finds the FIFO stopped, cuts the frame being written
  assign cut = data_wr_flush || desc_wr_flush || (push_r && !data_wr_ready) ||
      (desc_push && !desc_wr_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      next_index_r <= '0;
      writing_r <= 1'b0;
      cancel_r <= 1'b0;
      tail_r <= 1'b0;
      tail_write_r <= 1'b0;
      end_r <= 1'b0;
      end_write_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      tracking_r   <= first || (follow && !last);
      next_index_r <= index1_r + 1'b1;
      if (accept) begin
        writing_r <= 1'b1;
      end else if (first || broken || last || cut) begin
        writing_r <= 1'b0;
      end
      cancel_r <= broken && writing_r && !cut;
      tail_r <= last;
      tail_write_r <= last && writing_r && !cut;
      end_r <= tail_r;
      end_write_r <= tail_write_r && !cut;
      drop_r <= end_r && !(end_write_r && !cut);
    end
  end

  // Payload words written for a cancel descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      words_r <= '0;
    end else if (push_r && push_payload_r && data_wr_ready) begin
      words_r <= words_r + 1'b1;
    end
  end

  assign o_tx_drop = drop_r;

  // Gearbox: rows 4g to 4g+3 fill columns 3g to 3g+2, one column on each of
  // the last three rows
  always_comb begin
    case (index1_r[1:0])
      2'd1: group_column = {row1_r[PART_W-1:0], carry_r};
      2'd2: group_column = {row1_r[2*PART_W-1:0], carry_r[2*PART_W-1:0]};
      default: group_column = {row1_r, carry_r[PART_W-1:0]};
    endcase
  end

  always_ff @(posedge i_clk) begin
    case (index1_r[1:0])
      2'd0: carry_r <= row1_r;
      2'd1: carry_r[2*PART_W-1:0] <= row1_r[ROW_W-1:PART_W];
      2'd2: carry_r[PART_W-1:0] <= row1_r[ROW_W-1:2*PART_W];
      default: begin
      end
    endcase
  end

  always_comb begin
    trailer = '0;
    trailer[COUNT_SUMS_W-1:0] = frame1_r.count_sum;
  end

  assign push_nxt = !cut && ((follow && index1_r[1:0] != 2'd0 && (writing_r || accept)) ||
      tail_write_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
    end else begin
      push_r <= push_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    push_payload_r <= !tail_write_r;
    push_column_r  <= tail_write_r ? trailer : group_column;
  end

  // Descriptor, taken from the first row and the frame fields of the last
  always_ff @(posedge i_clk) begin
    if (first) begin
      stamp_r <= tick1_r;
      mode_r <= mode1_r;
      position_r <= i_position;
      width_r <= i_width;
    end
  end

  assign desc_push = (last && writing_r) || cancel_r;

  always_comb begin
    desc = '0;
    desc.cancel = cancel_r;
    desc.words = words_r;
    desc.position = position_r;
    desc.width = width_r;
    desc.input_missing = frame1_r.input_missing;
    desc.upstream_missing = frame1_r.upstream_missing;
    desc.chips = frame1_r.chips;
    desc.mode = mode_r;
    desc.stamp = stamp_r;
  end

  // Crossing FIFOs
  ngp_cdc_fifo #(
      .WIDTH     (COLUMN_W),
      .DEPTH_LOG2(DATA_DEPTH_LOG2)
  ) u_data_fifo (
      .i_wr_clk  (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_wr_valid(push_r),
      .o_wr_ready(data_wr_ready),
      .i_wr_data (push_column_r),
      .o_wr_flush(data_wr_flush),
      .i_rd_clk  (i_tx_clk),
      .i_rd_rst_n(i_tx_rst_n),
      .o_rd_valid(column_valid),
      .i_rd_ready(column_ready),
      .o_rd_data (column),
      .o_rd_flush(column_flush)
  );

  ngp_cdc_fifo #(
      .WIDTH     (DESC_W),
      .DEPTH_LOG2(DESC_DEPTH_LOG2)
  ) u_desc_fifo (
      .i_wr_clk  (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_wr_valid(desc_push),
      .o_wr_ready(desc_wr_ready),
      .i_wr_data (desc),
      .o_wr_flush(desc_wr_flush),
      .i_rd_clk  (i_tx_clk),
      .i_rd_rst_n(i_tx_rst_n),
      .o_rd_valid(desc_valid),
      .i_rd_ready(desc_ready),
      .o_rd_data (desc_word),
      .o_rd_flush(desc_flush)
  );

  // Transmit side
  ngp_link_tx_framer u_framer (
      .i_clk         (i_tx_clk),
      .i_rst_n       (i_tx_rst_n),
      .i_column_valid(column_valid),
      .o_column_ready(column_ready),
      .i_column      (column),
      .i_column_flush(column_flush),
      .i_desc_valid  (desc_valid),
      .o_desc_ready  (desc_ready),
      .i_desc        (desc_word),
      .i_desc_flush  (desc_flush),
      .o_tx_data     (o_tx_data),
      .o_tx_ctrl     (o_tx_ctrl),
      .o_tx_valid    (o_tx_valid)
  );

  // Assertions
`ifndef SYNTHESIS
  // Simulation may start from random state, so the checks start at the first
  // reset.
  bit checks_on_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  logic checks_off;
  logic [WORDS_W-1:0] frame_words_r;

  assign checks_off = !i_rst_n || !checks_on_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      frame_words_r <= '0;
    end else if (push_r && data_wr_ready) begin
      frame_words_r <= frame_words_r + 1'b1;
    end
  end

  // At the rate of the aligner neither FIFO fills, in any mode. Fullness is
  // checked only while a crossing runs, because until its restart the other
  // side's pointer can still arrive from before a reset.
  a_data_never_full :
  assert property (@(posedge i_clk) disable iff (checks_off)
      u_data_fifo.wr_run |-> !u_data_fifo.wr_full);

  a_desc_room_at_decision :
  assert property (@(posedge i_clk) disable iff (checks_off)
      decide && u_desc_fifo.wr_run |-> !u_desc_fifo.wr_full);

  // The trailer goes in at the frame's end, after every payload column
  a_whole_frame_written :
  assert property (@(posedge i_clk) disable iff (checks_off)
      end_r && end_write_r && !cut |-> push_r && !push_payload_r &&
      frame_words_r == WORDS_W'(PAYLOAD_COLUMNS));

  a_one_descriptor :
  assert property (@(posedge i_clk) disable iff (checks_off) !(last && writing_r && cancel_r));

  a_cancel_before_trailer :
  assert property (@(posedge i_clk) disable iff (checks_off)
      cancel_r |-> words_r < WORDS_W'(TX_FRAME_WORDS));

  a_drop_pulse :
  assert property (@(posedge i_clk) disable iff (checks_off) o_tx_drop |=> !o_tx_drop);

  // Transmit clock still since the last core reset
  int   tx_edges;
  int   tx_edges_at_reset;
  logic tx_still;

  initial tx_edges = 0;

  always @(posedge i_tx_clk) begin
    tx_edges <= tx_edges + 1;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_edges_at_reset <= tx_edges;
    end
  end

  assign tx_still = tx_edges == tx_edges_at_reset;

  // Neither crossing runs against a transmit domain that stands still, so in
  // the roles that leave its clock idle nothing of it reaches the core
  a_still_domain_unseen :
  assert property (@(posedge i_clk) disable iff (checks_off)
      tx_still |-> !data_wr_ready && !desc_wr_ready && !data_wr_flush && !desc_wr_flush);

`endif

endmodule
