// Concurrent twins of the receiver's search, deframer and CRC proofs, bound
// into every search, deframer and CRC unit

module ngp_link_rx_sva
  import ngp_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [NUM_LINK_LANE-1:0]       i_head_valid,
    input logic [NUM_LINK_LANE-1:0]       i_head_align,
    input logic [NUM_LINK_LANE-1:0][ 7:0] i_head_seq,
    input logic [NUM_LINK_LANE-1:0]       o_pop,
    input logic [NUM_LINK_LANE-1:0]       o_skip,
    input logic                           o_column_valid,
    input logic                           o_column_align,
    input logic                           o_column_header,
    input logic                           o_column_trailer,
    input logic [                   7:0]  o_column_seq,
    input logic                           o_release,
    input logic                           o_event_loss,
    input logic                           o_aligned
);

  localparam int COUNT_W = $clog2(FRAME_DATA_COLUMNS + 1);

  // Heads of the last cycle
  logic       all_align;
  logic       any_align;
  logic       same_seq;
  logic       all_valid_r;
  logic       all_align_r;
  logic       any_align_r;
  logic       same_seq_r;
  logic [7:0] seq_r;
  logic       whole_pop_r;
  logic       any_skip_r;

  assign all_align = &i_head_align;
  assign any_align = |i_head_align;
  assign same_seq = i_head_seq[1] == i_head_seq[0] && i_head_seq[2] == i_head_seq[0] &&
      i_head_seq[3] == i_head_seq[0];

  always_ff @(posedge i_clk) begin
    all_valid_r <= &i_head_valid;
    all_align_r <= all_align;
    any_align_r <= any_align;
    same_seq_r  <= same_seq;
    seq_r       <= i_head_seq[0];
    whole_pop_r <= o_pop == '1;
    any_skip_r  <= o_skip != '0;
  end

  // Frame watch on the columns passed on
  logic [COUNT_W-1:0] data_count_r;
  logic               frame_open_r;
  logic               data_column;

  assign data_column = o_column_valid && !o_column_align;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_count_r <= '0;
      frame_open_r <= 1'b0;
    end else if (o_column_valid && o_column_align) begin
      data_count_r <= '0;
      frame_open_r <= 1'b1;
    end else if (o_event_loss || o_release) begin
      data_count_r <= '0;
      frame_open_r <= 1'b0;
    end else if (o_column_valid) begin
      data_count_r <= data_count_r + 1'b1;
      frame_open_r <= !o_column_trailer;
    end
  end

  // The checks start at the first reset, and the column checks one cycle
  // later, as the column register answers the reset of the edge before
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
  a_pop_only_present :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r |-> (o_pop & ~i_head_valid) == '0);

  a_column_whole :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_column_valid |-> all_valid_r && whole_pop_r);

  a_column_not_mixed :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_column_valid |-> all_align_r || !any_align_r);

  a_align_column_one_number :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_column_valid && o_column_align |-> all_align_r && same_seq_r && o_column_seq == seq_r);

  a_data_column_all_data :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && data_column |-> !any_align_r);

  a_skip_not_on_lock :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_column_valid && o_column_align |-> !any_skip_r);

  a_aligned_pops_whole :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_aligned |-> o_pop == '0 || o_pop == '1);

  a_data_inside_frame :
  assert property (@(posedge i_clk) disable iff (!checks_on_r) past_rst_n_r && data_column |-> frame_open_r);

  a_header_first :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && data_column |-> o_column_header == (data_count_r == '0));

  a_release_inside_frame :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_release |-> frame_open_r && data_count_r != '0 && !data_column);

  a_early_align_releases :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_column_valid && o_column_align && frame_open_r && data_count_r != '0 |-> o_release);

  a_trailer_last :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && data_column |-> o_column_trailer == (data_count_r == COUNT_W'(FRAME_DATA_COLUMNS - 1)));

endmodule

bind ngp_link_rx_search ngp_link_rx_sva u_link_rx_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_head_valid    (i_head_valid),
    .i_head_align    (i_head_align),
    .i_head_seq      (i_head_seq),
    .o_pop           (o_pop),
    .o_skip          (o_skip),
    .o_column_valid  (o_column_valid),
    .o_column_align  (o_column_align),
    .o_column_header (o_column_header),
    .o_column_trailer(o_column_trailer),
    .o_column_seq    (o_column_seq),
    .o_release       (o_release),
    .o_event_loss    (o_event_loss),
    .o_aligned       (o_aligned)
);

module ngp_link_rx_frame_sva
  import ngp_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [         3:0] i_position,
    input logic                i_column_valid,
    input logic                i_column_align,
    input logic                i_column_header,
    input logic                i_column_trailer,
    input logic [         7:0] i_column_seq,
    input logic [COLUMN_W-1:0] i_column_data,
    input logic                i_crc_valid,
    input logic                i_crc_first,
    input logic [COLUMN_W-1:0] i_crc_data,
    input logic                o_valid,
    input up_word_t            o_word
);

  localparam int OUT_COUNT_W = $clog2(FRAME_DATA_COLUMNS + 2);

  // Own header check, from the field layout of the specification
  logic       data_column;
  logic       header_good;
  logic [4:0] chips;
  logic [3:0] sender;

  assign data_column = i_column_valid && !i_column_align;
  assign chips = i_column_data[70:66];
  assign sender = i_column_data[76:73];
  assign header_good = i_column_data[COLUMN_W-1:78] == '0 && chips >= 5'd1 && chips <= 5'd15 &&
      5'(sender) + 5'd1 == 5'(i_position);

  // CRC of the frame so far, one bit at a time from the specification
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam int CRC_LSB = COLUMN_W - CRC_W;

  function automatic logic [CRC_W-1:0] crc_bits(logic [CRC_W-1:0] state, logic [COLUMN_W-1:0] data, int bits);
    logic [CRC_W-1:0] result;
    result = state;
    for (int index = 0; index < bits; index++) begin
      result = (result >> 1) ^ ((result[0] ^ data[index]) ? CRC_POLY : '0);
    end
    return result;
  endfunction

  logic [CRC_W-1:0] crc_r;

  always_ff @(posedge i_clk) begin
    if (data_column) begin
      crc_r <= crc_bits(i_column_header ? '1 : crc_r, i_column_data, COLUMN_W);
    end
  end

  // Expected number, header verdict and CRC verdict of each frame
  logic [7:0] align_seq_r;
  logic [7:0] frame_seq_r;
  logic       frame_good_r;
  logic [7:0] verdict_seq_r;
  logic       verdict_good_r;
  logic       verdict_crc_good_r;

  always_ff @(posedge i_clk) begin
    if (i_column_valid && i_column_align) begin
      align_seq_r <= i_column_seq;
    end
    if (data_column && i_column_header) begin
      frame_seq_r  <= align_seq_r;
      frame_good_r <= header_good;
    end
    if (data_column && i_column_trailer) begin
      verdict_seq_r      <= frame_seq_r;
      verdict_good_r     <= frame_good_r;
      verdict_crc_good_r <= i_column_data[COLUMN_W-1:CRC_LSB] == ~crc_bits(crc_r, i_column_data, CRC_LSB);
    end
  end

  // Order of the words that leave
  logic [OUT_COUNT_W-1:0] out_count_r;
  logic                   out_open_r;
  logic                   verdict;

  assign verdict = o_valid && o_word.kind == UP_VERDICT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
      out_open_r  <= 1'b0;
    end else if (o_valid) begin
      if (o_word.kind == UP_HEADER) begin
        out_open_r  <= 1'b1;
        out_count_r <= OUT_COUNT_W'(1);
      end else if (verdict) begin
        out_open_r  <= 1'b0;
        out_count_r <= '0;
      end else begin
        out_count_r <= out_count_r + 1'b1;
      end
    end
  end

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
  a_header_opens :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_valid && o_word.kind == UP_HEADER |-> !out_open_r);

  a_words_inside_frame :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_valid && o_word.kind != UP_HEADER |-> out_open_r);

  a_payload_count :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_valid && o_word.kind == UP_PAYLOAD |->
      out_count_r >= OUT_COUNT_W'(1) && out_count_r <= OUT_COUNT_W'(PAYLOAD_COLUMNS));

  a_trailer_count :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_valid && o_word.kind == UP_TRAILER |-> out_count_r == OUT_COUNT_W'(FRAME_DATA_COLUMNS - 1));

  a_commit_whole :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && verdict && o_word.commit |-> out_count_r == OUT_COUNT_W'(FRAME_DATA_COLUMNS));

  a_commit_good_header :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && verdict && o_word.commit |-> verdict_good_r);

  a_commit_own_number :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && verdict && o_word.commit |-> o_word.seq == verdict_seq_r);

  a_commit_crc :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && verdict && o_word.commit |-> verdict_crc_good_r);

  // The CRC unit gets the frame's data columns, the trailer with its CRC
  // field zero
  a_crc_columns :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r |-> i_crc_valid == data_column && (!data_column || (i_crc_first == i_column_header &&
      i_crc_data == (i_column_trailer ? {{CRC_W{1'b0}}, i_column_data[CRC_LSB-1:0]} : i_column_data))));

endmodule

bind ngp_link_rx_frame ngp_link_rx_frame_sva u_link_rx_frame_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_position      (i_position),
    .i_column_valid  (i_column_valid),
    .i_column_align  (i_column_align),
    .i_column_header (i_column_header),
    .i_column_trailer(i_column_trailer),
    .i_column_seq    (i_column_seq),
    .i_column_data   (i_column_data),
    .i_crc_valid     (data_column),
    .i_crc_first     (i_column_header),
    .i_crc_data      (crc_data),
    .o_valid         (o_valid),
    .o_word          (o_word)
);

// Concurrent twin of the CRC unit's proof, with short columns as well

module ngp_crc32_sva
  import ngp_pkg::*;
#(
    parameter int SHORT_BYTES = CRC_SHORT_BYTES
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_valid,
    input logic                i_first,
    input logic                i_short,
    input logic [COLUMN_W-1:0] i_data,
    input logic                o_valid,
    input logic [   CRC_W-1:0] o_crc
);

  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;

  function automatic logic [CRC_W-1:0] crc_bits(logic [CRC_W-1:0] state, logic [COLUMN_W-1:0] data, int bits);
    logic [CRC_W-1:0] result;
    result = state;
    for (int index = 0; index < bits; index++) begin
      result = (result >> 1) ^ ((result[0] ^ data[index]) ? CRC_POLY : '0);
    end
    return result;
  endfunction

  // Reference register, two cycles behind the accepted columns as the unit is
  logic                accept;
  logic                accept1_r;
  logic                accept2_r;
  logic                first1_r;
  logic                short1_r;
  logic [COLUMN_W-1:0] data1_r;
  logic                known_r;
  logic [   CRC_W-1:0] state_r;
  logic [   CRC_W-1:0] start;

  assign accept = i_valid && i_rst_n;
  assign start  = first1_r ? '1 : state_r;

  always_ff @(posedge i_clk) begin
    accept1_r <= accept;
    accept2_r <= accept1_r && i_rst_n;
    if (accept) begin
      first1_r <= i_first;
      short1_r <= i_short;
      data1_r  <= i_data;
    end
    if (accept1_r) begin
      state_r <= crc_bits(start, data1_r, short1_r ? 8 * SHORT_BYTES : COLUMN_W);
    end
  end

  bit checks_on_r;
  bit past_rst_n_r;

  initial checks_on_r = 1'b0;
  initial past_rst_n_r = 1'b0;
  initial known_r = 1'b0;

  always @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
    if (accept1_r && first1_r) begin
      known_r <= 1'b1;
    end
  end

  // Assertions
  a_crc_valid :
  assert property (@(posedge i_clk) disable iff (!checks_on_r) past_rst_n_r |-> o_valid == accept2_r);

  a_crc_value :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      past_rst_n_r && o_valid && known_r |-> o_crc == ~state_r);

endmodule

bind ngp_crc32 ngp_crc32_sva #(
    .SHORT_BYTES(SHORT_BYTES)
) u_crc32_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_first(i_first),
    .i_short(i_short),
    .i_data (i_data),
    .o_valid(o_valid),
    .o_crc  (o_crc)
);
