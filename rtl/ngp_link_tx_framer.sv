// Link framer: sends the frames of the transmit FIFO as lane columns, with
// IDLE and ALIGN columns between them.
//
// Columns are copied from the crossing FIFO into a local FIFO as they arrive,
// and a frame starts only when its descriptor is at the head and all its
// columns are local, so a core reset that empties the crossing FIFO never cuts
// a frame on the link. Each column is formed, given two cycles for the CRC and
// registered at the lanes, with the CRC placed into the trailer there.
module ngp_link_tx_framer
  import ngp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frame columns from the crossing FIFO
    input  logic                i_column_valid,
    output logic                o_column_ready,
    input  logic [COLUMN_W-1:0] i_column,
    input  logic                i_column_flush,

    // Descriptors from the crossing FIFO
    input  logic          i_desc_valid,
    output logic          o_desc_ready,
    input  link_tx_desc_t i_desc,
    input  logic          i_desc_flush,

    // Lanes
    output logic [NUM_LINK_LANE*LANE_WORD_W-1:0] o_tx_data,
    output logic [            NUM_LINK_LANE-1:0] o_tx_ctrl,
    output logic [            NUM_LINK_LANE-1:0] o_tx_valid
);

  localparam int LOCAL_DEPTH = 64;
  localparam int LOCAL_COUNT_W = $clog2(LOCAL_DEPTH + 1);
  localparam int COLUMN_INDEX_W = $clog2(FRAME_DATA_COLUMNS + 1);
  localparam int WORDS_W = $clog2(TX_FRAME_WORDS + 1);
  localparam int GAP_W = $clog2(ALIGN_INTERVAL);
  localparam int SEQUENCE_W = 8;
  localparam int LANE_INDEX_W = 8;
  localparam logic [COLUMN_INDEX_W-1:0] HEADER_INDEX = COLUMN_INDEX_W'(1);
  localparam logic [COLUMN_INDEX_W-1:0] TRAILER_INDEX = COLUMN_INDEX_W'(FRAME_DATA_COLUMNS);
  localparam logic [GAP_W-1:0] GAP_LAST = GAP_W'(ALIGN_INTERVAL - 1);

  typedef enum logic [1:0] {
    FRAMER_IDLE,
    FRAMER_SEND,
    FRAMER_DISCARD
  } framer_e;

  typedef enum logic [1:0] {
    COLUMN_IDLE,
    COLUMN_ALIGN,
    COLUMN_DATA,
    COLUMN_TRAILER
  } column_e;

  function automatic logic [COLUMN_W-1:0] idle_column();
    logic [COLUMN_W-1:0] words;
    words = '0;
    for (int lane = 0; lane < NUM_LINK_LANE; lane++) begin
      words[lane*LANE_WORD_W+:8] = LINK_IDLE_CODE;
    end
    return words;
  endfunction

  function automatic logic [COLUMN_W-1:0] align_column(logic [SEQUENCE_W-1:0] number);
    logic [COLUMN_W-1:0] words;
    words = '0;
    for (int lane = 0; lane < NUM_LINK_LANE; lane++) begin
      words[lane*LANE_WORD_W+:32] = {~number, number, LANE_INDEX_W'(lane), LINK_ALIGN_CODE};
    end
    return words;
  endfunction

  localparam logic [COLUMN_W-1:0] IDLE_COLUMN = idle_column();

  // Local FIFO
  logic                                            discard_r;
  logic         [               1:0]               clear_r;
  logic                                            clearing;
  logic                                            clear;
  logic                                            local_rst_n;
  logic                                            local_wr_ready;
  logic                                            local_valid;
  logic                                            local_pop;
  logic         [      COLUMN_W-1:0]               local_column;
  logic         [ LOCAL_COUNT_W-1:0]               local_count;

  // Framer
  framer_e                                         state_r;
  framer_e                                         state_nxt;
  logic         [COLUMN_INDEX_W-1:0]               index_r;
  logic         [COLUMN_INDEX_W-1:0]               index_nxt;
  logic         [       WORDS_W-1:0]               discard_words_r;
  logic         [       WORDS_W-1:0]               discard_words_nxt;
  link_header_t                                    header_r;
  logic                                            start;
  logic                                            desc_pop;
  logic         [         GAP_W-1:0]               gap_r;
  logic         [    SEQUENCE_W-1:0]               sequence_r;
  column_e                                         kind;
  logic         [      COLUMN_W-1:0]               column;

  // Column pipeline: formed, two delay stages, lanes
  column_e                                         kind_r;
  logic                                            first_r;
  logic         [      COLUMN_W-1:0]               column_r;
  column_e      [               1:0]               delay_kind_r;
  logic         [               1:0][COLUMN_W-1:0] delay_column_r;
  logic                                            crc_valid;
  logic         [         CRC_W-1:0]               crc;
  logic         [      COLUMN_W-1:0]               lane_column;
  logic         [      COLUMN_W-1:0]               out_data_r;
  logic         [ NUM_LINK_LANE-1:0]               out_ctrl_r;
  logic         [ NUM_LINK_LANE-1:0]               out_valid_r;

  // A flush of either crossing FIFO leaves the local FIFO with columns of
  // frames whose descriptors are gone. We stop copying and clear it once the
  // frame on the link, which is whole here, has been sent.
  assign clear = discard_r && state_r != FRAMER_SEND;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= 1'b0;
      clear_r   <= '0;
    end else begin
      discard_r <= i_column_flush || i_desc_flush || (discard_r && !clear);
      clear_r   <= {clear_r[0], clear};
    end
  end

  // The clear is held for two cycles, because the local FIFO's checks that
  // span a cycle are only disabled by a reset longer than one
  assign clearing = |clear_r;
  assign local_rst_n = i_rst_n && !clearing;
  assign o_column_ready = local_wr_ready && !discard_r && !clearing;

  ngp_fifo #(
      .WIDTH(COLUMN_W),
      .DEPTH(LOCAL_DEPTH)
  ) u_local (
      .i_clk     (i_clk),
      .i_rst_n   (local_rst_n),
      .i_wr_valid(i_column_valid && !discard_r && !clearing),
      .o_wr_ready(local_wr_ready),
      .i_wr_data (i_column),
      .o_rd_valid(local_valid),
      .i_rd_ready(local_pop),
      .o_rd_data (local_column),
      .o_count   (local_count)
  );

  // Frame start and cancelled frames
  assign start = state_r == FRAMER_IDLE && !discard_r && !clearing && i_desc_valid &&
      !i_desc.cancel && local_count >= LOCAL_COUNT_W'(TX_FRAME_WORDS);

  always_comb begin
    state_nxt = state_r;
    index_nxt = index_r;
    discard_words_nxt = discard_words_r;
    desc_pop = 1'b0;
    local_pop = 1'b0;
    case (state_r)
      FRAMER_IDLE: begin
        if (start) begin
          state_nxt = FRAMER_SEND;
          index_nxt = HEADER_INDEX;
          desc_pop  = 1'b1;
        end else if (!discard_r && !clearing && i_desc_valid && i_desc.cancel) begin
          state_nxt = FRAMER_DISCARD;
          discard_words_nxt = i_desc.words;
        end
      end
      FRAMER_SEND: begin
        index_nxt = index_r + 1'b1;
        local_pop = index_r != HEADER_INDEX;
        if (index_r == TRAILER_INDEX) begin
          state_nxt = FRAMER_IDLE;
        end
      end
      default: begin
        // The descriptor of a cancelled frame leaves after its columns, so the
        // core side never counts room that still holds them.
        if (discard_r) begin
          state_nxt = FRAMER_IDLE;
        end else if (discard_words_r == '0 && i_desc_valid) begin
          state_nxt = FRAMER_IDLE;
          desc_pop  = 1'b1;
        end else if (local_valid) begin
          local_pop = 1'b1;
          discard_words_nxt = discard_words_r - 1'b1;
        end
      end
    endcase
  end

  assign o_desc_ready = desc_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FRAMER_IDLE;
      index_r <= '0;
      discard_words_r <= '0;
    end else begin
      state_r <= state_nxt;
      index_r <= index_nxt;
      discard_words_r <= discard_words_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      header_r.reserved <= '0;
      header_r.position <= i_desc.position;
      header_r.width <= i_desc.width;
      header_r.input_missing <= i_desc.input_missing;
      header_r.upstream_missing <= i_desc.upstream_missing;
      header_r.chips <= i_desc.chips;
      header_r.mode <= i_desc.mode;
      header_r.stamp <= i_desc.stamp;
    end
  end

  // Column of this cycle
  always_comb begin
    kind   = COLUMN_IDLE;
    column = local_column;
    if (start || (state_r != FRAMER_SEND && gap_r == GAP_LAST)) begin
      kind   = COLUMN_ALIGN;
      column = align_column(sequence_r);
    end else if (state_r == FRAMER_SEND) begin
      kind = index_r == TRAILER_INDEX ? COLUMN_TRAILER : COLUMN_DATA;
      if (index_r == HEADER_INDEX) begin
        column = header_r;
      end
    end
  end

  // ALIGN spacing and sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= GAP_LAST;
      sequence_r <= '0;
    end else if (kind == COLUMN_ALIGN) begin
      gap_r <= '0;
      sequence_r <= sequence_r + 1'b1;
    end else begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // Formed column and its delay for the CRC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r <= COLUMN_IDLE;
      delay_kind_r <= {COLUMN_IDLE, COLUMN_IDLE};
    end else begin
      kind_r <= kind;
      delay_kind_r <= {delay_kind_r[0], kind_r};
    end
  end

  always_ff @(posedge i_clk) begin
    first_r <= state_r == FRAMER_SEND && index_r == HEADER_INDEX;
    column_r <= column;
    delay_column_r <= {delay_column_r[0], column_r};
  end

  ngp_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(kind_r == COLUMN_DATA || kind_r == COLUMN_TRAILER),
      .i_first(first_r),
      .i_short(kind_r == COLUMN_TRAILER),
      .i_data (column_r),
      .o_valid(crc_valid),
      .o_crc  (crc)
  );

  // Lanes
  always_comb begin
    lane_column = delay_column_r[1];
    if (delay_kind_r[1] == COLUMN_IDLE) begin
      lane_column = IDLE_COLUMN;
    end else if (delay_kind_r[1] == COLUMN_TRAILER) begin
      lane_column[COLUMN_W-1-:CRC_W] = crc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_data_r  <= IDLE_COLUMN;
      out_ctrl_r  <= '1;
      out_valid_r <= '0;
    end else begin
      out_data_r  <= lane_column;
      out_ctrl_r  <= {NUM_LINK_LANE{delay_kind_r[1] == COLUMN_IDLE || delay_kind_r[1] == COLUMN_ALIGN}};
      out_valid_r <= '1;
    end
  end

  assign o_tx_data  = out_data_r;
  assign o_tx_ctrl  = out_ctrl_r;
  assign o_tx_valid = out_valid_r;

  // Assertions
`ifndef SYNTHESIS
  // Simulation may start from random state, so the checks start at the first
  // reset.
  bit   checks_on_r;
  logic checks_off;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  assign checks_off = !i_rst_n || !checks_on_r;
  a_local_column_ready :
  assert property (@(posedge i_clk) disable iff (checks_off) local_pop |-> local_valid);

  a_whole_frame :
  assert property (@(posedge i_clk) disable iff (checks_off)
      start |=> (kind == COLUMN_DATA) [* (FRAME_DATA_COLUMNS - 1)] ##1 kind == COLUMN_TRAILER);

  a_frame_columns_back_to_back :
  assert property (@(posedge i_clk) disable iff (checks_off)
      kind == COLUMN_DATA |=> kind == COLUMN_DATA || kind == COLUMN_TRAILER);

  a_align_spacing :
  assert property (@(posedge i_clk) disable iff (checks_off) gap_r == GAP_LAST |-> kind == COLUMN_ALIGN);

  a_desc_pop_valid :
  assert property (@(posedge i_clk) disable iff (checks_off) desc_pop |-> i_desc_valid);

  // The lanes follow the reset one cycle late, as their valid is a register
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_tx_valid == '0);

  a_valid_after_reset :
  assert property (@(posedge i_clk) disable iff (!checks_on_r) i_rst_n |=> o_tx_valid == '1);

  a_crc_with_trailer :
  assert property (@(posedge i_clk) disable iff (checks_off)
      delay_kind_r[1] == COLUMN_TRAILER |-> crc_valid);

`endif

endmodule
