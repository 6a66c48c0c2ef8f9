// Lane alignment search and column take.
//
// While searching we skip every lane whose head is not ALIGN, and when all
// four heads are ALIGN we skip those whose sequence number is behind
// another's, until all four carry the same number. A skip drops the head and
// every data word behind it up to the lane's next ALIGN word. That ALIGN
// column is taken and we are aligned. While aligned, a column is taken when
// all four heads are present and the frame side has room, and we follow the
// frame it belongs to. A column that mixes ALIGN and data heads, ALIGN heads
// with different numbers, a data column outside a frame and a lane overflow
// are alignment losses.
module ngp_link_rx_search
  import ngp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Lane heads
    input  logic [NUM_LINK_LANE-1:0]                  i_head_valid,
    input  logic [NUM_LINK_LANE-1:0]                  i_head_align,
    input  logic [NUM_LINK_LANE-1:0][            7:0] i_head_seq,
    input  logic [NUM_LINK_LANE-1:0][LANE_WORD_W-1:0] i_head_data,
    input  logic                                      i_overflow,
    output logic [NUM_LINK_LANE-1:0]                  o_pop,
    output logic [NUM_LINK_LANE-1:0]                  o_skip,

    // Columns to the deframer
    input  logic                i_hold,
    output logic                o_column_valid,
    output logic                o_column_align,
    output logic                o_column_header,
    output logic                o_column_trailer,
    output logic [         7:0] o_column_seq,
    output logic [COLUMN_W-1:0] o_column_data,
    output logic                o_release,
    output logic                o_event_loss,
    output logic                o_event_cut,

    output logic o_aligned
);

  localparam int SEQ_HALF = 128;
  localparam int INDEX_W = $clog2(FRAME_DATA_COLUMNS + 1);
  localparam logic [INDEX_W-1:0] TRAILER_INDEX = INDEX_W'(FRAME_DATA_COLUMNS);

  typedef enum logic {
    SEARCH,
    ALIGNED
  } state_e;

  // Where the next data column falls: a header after an ALIGN column, the
  // next column of a frame, or outside any frame
  typedef enum logic [1:0] {
    PLACE_OUTSIDE,
    PLACE_HEADER,
    PLACE_FRAME
  } place_e;

  state_e                     state_r;
  state_e                     state_nxt;
  place_e                     place_r;
  place_e                     place_nxt;
  logic   [      INDEX_W-1:0] index_r;
  logic   [      INDEX_W-1:0] index_nxt;
  logic                       all_valid;
  logic                       all_align;
  logic                       any_align;
  logic                       same_seq;
  logic   [NUM_LINK_LANE-1:0] behind;
  logic                       search_lock;
  logic                       lock;
  logic                       column_take;
  logic                       ready;
  logic                       align_column;
  logic                       data_column;
  logic                       take;
  logic                       loss;
  logic                       frame_open;
  logic                       early_align;
  logic                       header;
  logic                       trailer;
  logic                       release_frame;

  // Head classes
  assign all_valid = &i_head_valid;
  assign all_align = &i_head_align;
  assign any_align = |i_head_align;

  always_comb begin
    same_seq = 1'b1;
    for (int lane = 1; lane < NUM_LINK_LANE; lane++) begin
      same_seq &= i_head_seq[lane] == i_head_seq[0];
    end
  end

  // A lane is behind when another lane's number is ahead of it by 1 to 127.
  // Heads exactly 128 apart stall the search until the full lane overflows
  // and every lane is flushed. Counting 128 as behind both ways would pop
  // both lanes at every ALIGN instead, and on an idle link the full lane
  // would never catch up.
  always_comb begin
    for (int lane = 0; lane < NUM_LINK_LANE; lane++) begin
      behind[lane] = 1'b0;
      for (int other = 0; other < NUM_LINK_LANE; other++) begin
        logic [7:0] ahead;
        ahead = i_head_seq[other] - i_head_seq[lane];
        behind[lane] |= ahead != '0 && 32'(ahead) < SEQ_HALF;
      end
    end
  end

  // Column classes while aligned. Nothing is popped at a loss, so the search
  // starts on the same column. The pops do not look at the overflow, which
  // depends on them. An overflow flushes every lane anyway, so a column
  // popped in that cycle is simply not used.
  assign search_lock = state_r == SEARCH && all_valid && all_align && same_seq;
  assign ready = state_r == ALIGNED && all_valid && !i_hold;
  assign frame_open = place_r == PLACE_FRAME;
  assign align_column = ready && all_align && same_seq;
  assign data_column = ready && !any_align && place_r != PLACE_OUTSIDE;
  assign column_take = align_column || data_column;
  assign lock = search_lock && !i_overflow;
  assign loss = state_r == ALIGNED && (i_overflow || (ready && !column_take));
  assign take = column_take && !i_overflow;
  assign header = take && data_column && place_r == PLACE_HEADER;
  assign trailer = take && data_column && index_r == TRAILER_INDEX - 1'b1;
  assign early_align = take && align_column && frame_open;
  assign release_frame = frame_open && (loss || early_align || (state_r == ALIGNED && !i_enable));

  always_comb begin
    o_pop = '0;
    if (state_r == SEARCH) begin
      if (search_lock) begin
        o_pop = '1;
      end else if (!(|(i_head_valid & ~i_head_align))) begin
        o_pop = all_valid ? behind : '0;
      end else begin
        o_pop = i_head_valid & ~i_head_align;
      end
    end else if (column_take) begin
      o_pop = '1;
    end
  end

  // Every pop of the search is a skip, except the ALIGN column it locks on
  assign o_skip = state_r == SEARCH && !search_lock ? o_pop : '0;

  // State and frame place
  always_comb begin
    state_nxt = state_r;
    place_nxt = place_r;
    index_nxt = index_r;
    if (lock) begin
      state_nxt = ALIGNED;
      place_nxt = PLACE_HEADER;
      index_nxt = '0;
    end else if (loss) begin
      state_nxt = SEARCH;
      place_nxt = PLACE_OUTSIDE;
      index_nxt = '0;
    end else if (take && align_column) begin
      place_nxt = PLACE_HEADER;
      index_nxt = '0;
    end else if (take) begin
      place_nxt = trailer ? PLACE_OUTSIDE : PLACE_FRAME;
      index_nxt = trailer ? '0 : index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_enable) begin
      state_r <= SEARCH;
      place_r <= PLACE_OUTSIDE;
      index_r <= '0;
    end else begin
      state_r <= state_nxt;
      place_r <= place_nxt;
      index_r <= index_nxt;
    end
  end

  // Column register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_column_valid <= 1'b0;
      o_release <= 1'b0;
      o_event_loss <= 1'b0;
      o_event_cut <= 1'b0;
    end else begin
      o_column_valid <= i_enable && (lock || take);
      o_release <= release_frame;
      o_event_loss <= loss && i_enable;
      o_event_cut <= early_align && i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    o_column_align   <= lock || align_column;
    o_column_header  <= header;
    o_column_trailer <= trailer;
    o_column_seq     <= i_head_seq[0];
    o_column_data    <= i_head_data;
  end

  assign o_aligned = state_r == ALIGNED;

  // Assertions
`ifndef SYNTHESIS
  // Simulation may start from random state, so the checks start at the first
  // reset
  bit checks_on_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  logic checks_off;

  assign checks_off = !i_rst_n || !checks_on_r;

  a_pop_present :
  assert property (@(posedge i_clk) disable iff (checks_off) (o_pop & ~i_head_valid) == '0);

  // Never aligned on, or taking, ALIGN heads with different numbers
  a_aligned_same_seq :
  assert property (@(posedge i_clk) disable iff (checks_off)
      lock || (take && align_column) |-> all_valid && all_align && same_seq);

  a_take_whole_column :
  assert property (@(posedge i_clk) disable iff (checks_off)
      state_r == ALIGNED && o_pop != '0 |-> o_pop == '1 && all_valid);

  // With all four heads present the search always pops a lane, except on
  // ALIGN heads split exactly half the sequence range
  logic half_split;

  assign half_split = all_valid && all_align && !same_seq && behind == '0;

  a_search_progress :
  assert property (@(posedge i_clk) disable iff (checks_off || !i_enable)
      state_r == SEARCH && all_valid && !half_split |-> o_pop != '0);

  a_half_split_only :
  assert property (@(posedge i_clk) disable iff (checks_off || !i_enable)
      half_split |-> i_head_seq[0] - i_head_seq[1] inside {8'd0, 8'd128} &&
      i_head_seq[0] - i_head_seq[2] inside {8'd0, 8'd128} &&
      i_head_seq[0] - i_head_seq[3] inside {8'd0, 8'd128});

  // Bounded relock. With every head ALIGN, each cycle pops the lanes behind.
  // On a link whose ALIGN numbers step by one per column, the lanes meet
  // within SEQ_HALF such cycles, unless a head turns to data or a lane runs
  // dry first. The bound has room for bit errors on ALIGN words.
  logic [8:0] align_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != SEARCH || !(all_valid && all_align)) begin
      align_run_r <= '0;
    end else if (align_run_r != '1) begin
      align_run_r <= align_run_r + 1'b1;
    end
  end

  a_relock_bounded :
  assert property (@(posedge i_clk) disable iff (checks_off || !i_enable)
      32'(align_run_r) <= 3 * SEQ_HALF);

  a_loss_to_search :
  assert property (@(posedge i_clk) disable iff (checks_off || !i_enable) loss |=> state_r == SEARCH);

  a_no_take_on_hold :
  assert property (@(posedge i_clk) disable iff (checks_off)
      state_r == ALIGNED && i_hold |-> o_pop == '0);

  a_skip_only_searching :
  assert property (@(posedge i_clk) disable iff (checks_off)
      o_skip != '0 |-> state_r == SEARCH && (o_skip & ~o_pop) == '0);

  a_index_range :
  assert property (@(posedge i_clk) disable iff (checks_off)
      index_r < TRAILER_INDEX && (place_r == PLACE_FRAME || index_r == '0));
`endif

endmodule
