// Proof harness of the deframer's framing and verdict, with a free stand-in
// for the CRC unit. With CRC_HALF defined only the CRC half of the verdict is
// proved.

module ngp_link_rx_frame_formal
  import ngp_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic [         3:0] i_position,
    input logic                i_column_valid,
    input logic                i_column_align,
    input logic [         7:0] i_column_seq,
    input logic [COLUMN_W-1:0] i_column_data,
    input logic                i_release
);

  localparam int COUNT_W = $clog2(FRAME_DATA_COLUMNS + 1);

  logic     word_valid;
  up_word_t word;
  logic     event_check;
  logic     column_header;
  logic     column_trailer;

  ngp_link_rx_frame u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_position      (i_position),
      .i_column_valid  (i_column_valid),
      .i_column_align  (i_column_align),
      .i_column_header (column_header),
      .i_column_trailer(column_trailer),
      .i_column_seq    (i_column_seq),
      .i_column_data   (i_column_data),
      .i_release       (i_release),
      .o_valid         (word_valid),
      .o_word          (word),
      .o_event_check   (event_check)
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

  // Columns as the search passes them on (proved in link_rx_search): data
  // columns only inside a frame opened by an ALIGN column, the header first
  // and the trailer 50th, and a release only after a header and before the
  // trailer, never with a data column but always with an ALIGN column there.
  // The position changes only while the chip is stopped.
  logic [COUNT_W-1:0] in_count_r;
  logic               in_open_r;
  logic               data_column;

  assign data_column = i_column_valid && !i_column_align;
  assign column_header = data_column && in_count_r == '0;
  assign column_trailer = data_column && in_count_r == COUNT_W'(FRAME_DATA_COLUMNS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r <= '0;
      in_open_r  <= 1'b0;
    end else if (i_column_valid && i_column_align) begin
      in_count_r <= '0;
      in_open_r  <= 1'b1;
    end else if (i_release) begin
      in_count_r <= '0;
      in_open_r  <= 1'b0;
    end else if (data_column) begin
      in_count_r <= column_trailer ? '0 : in_count_r + 1'b1;
      in_open_r  <= !column_trailer;
    end
  end

  logic [3:0] position_r;

  always_ff @(posedge i_clk) begin
    position_r <= i_position;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!data_column || in_open_r);
      assume (!i_release || (in_open_r && in_count_r != '0 && !data_column));
      assume (!(i_column_valid && i_column_align && in_open_r && in_count_r != '0) || i_release);
    end
    if (started_r && past_rst_n_r) begin
      assume (i_position == position_r);
    end
  end

  // Own header check, from the field layout of the specification: reserved
  // bits zero, chips summed 1 to 15 and the sender one position below
  logic       header_good;
  logic [4:0] chips;
  logic [3:0] sender;

  assign chips = i_column_data[70:66];
  assign sender = i_column_data[76:73];
  assign header_good = i_column_data[COLUMN_W-1:78] == '0 && chips >= 5'd1 && chips <= 5'd15 &&
      5'(sender) + 5'd1 == 5'(i_position);

  // Expected words: the frame's number and header verdict as the columns
  // arrive, and the order of the words that leave
  logic [7:0] align_seq_r;
  logic [7:0] frame_seq_r;
  logic       frame_good_r;
  logic [7:0] verdict_seq_r;
  logic       verdict_good_r;

  always_ff @(posedge i_clk) begin
    if (i_column_valid && i_column_align) begin
      align_seq_r <= i_column_seq;
    end
    if (column_header) begin
      frame_seq_r  <= align_seq_r;
      frame_good_r <= header_good;
    end
    if (column_trailer) begin
      verdict_seq_r  <= frame_seq_r;
      verdict_good_r <= frame_good_r;
    end
  end

  localparam int OUT_COUNT_W = $clog2(FRAME_DATA_COLUMNS + 2);

  logic [OUT_COUNT_W-1:0] out_count_r;
  logic                   out_open_r;
  logic                   verdict;

  assign verdict = word_valid && word.kind == UP_VERDICT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
      out_open_r  <= 1'b0;
    end else if (word_valid) begin
      if (word.kind == UP_HEADER) begin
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

  // Properties
`ifndef CRC_HALF
  always_comb begin
    if (started_r && past_rst_n_r) begin
      p_header_opens : assert (!(word_valid && word.kind == UP_HEADER) || !out_open_r);
      p_words_inside_frame : assert (!(word_valid && word.kind != UP_HEADER) || out_open_r);
      p_payload_count : assert (!(word_valid && word.kind == UP_PAYLOAD) ||
          (out_count_r >= OUT_COUNT_W'(1) && out_count_r <= OUT_COUNT_W'(PAYLOAD_COLUMNS)));
      p_trailer_count : assert (!(word_valid && word.kind == UP_TRAILER) ||
          out_count_r == OUT_COUNT_W'(FRAME_DATA_COLUMNS - 1));
      p_commit_whole : assert (!(verdict && word.commit) ||
          out_count_r == OUT_COUNT_W'(FRAME_DATA_COLUMNS));
      p_commit_good_header : assert (!(verdict && word.commit) || verdict_good_r);
      p_commit_own_number : assert (!(verdict && word.commit) || word.seq == verdict_seq_r);
    end
  end
`else
  // CRC half. The unit must get the frame's data columns from the header on,
  // the trailer with its CRC field zero, and a commit must leave three cycles
  // after the trailer, when the unit's output of the cycle before equals the
  // trailer's CRC field stepped over 32 zero bits. The unit's own proof
  // (crc32) makes that output valid and the CRC of the header, the payload
  // and the first 60 bytes of the trailer, stepped the same way, and the
  // step is invertible.
  logic                crc_valid;
  logic                crc_first;
  logic [COLUMN_W-1:0] crc_data;
  logic [COLUMN_W-1:0] frame_crc_data;
  logic [        31:0] field_stepped_r;
  logic [         2:0] trailer_age_r;
  logic [        31:0] out_crc_r;

  assign crc_valid = u_dut.u_crc.i_valid;
  assign crc_first = u_dut.u_crc.i_first;
  assign crc_data = u_dut.u_crc.i_data;
  assign frame_crc_data = column_trailer ? {{CRC_W{1'b0}}, i_column_data[COLUMN_W-CRC_W-1:0]} : i_column_data;

  always_ff @(posedge i_clk) begin
    trailer_age_r <= {trailer_age_r[1:0], column_trailer};
    out_crc_r     <= u_dut.u_crc.o_crc;
    if (column_trailer) begin
      field_stepped_r <= ngp_crc32_reference_pkg::crc_bits(~i_column_data[COLUMN_W-1-:CRC_W], '0, CRC_W);
    end
  end

  always_comb begin
    if (started_r && past_rst_n_r) begin
      p_crc_columns : assert (crc_valid == data_column && (!data_column ||
          (crc_first == column_header && crc_data == frame_crc_data)));
      p_commit_crc : assert (!(verdict && word.commit) ||
          (trailer_age_r[2] && ~out_crc_r == field_stepped_r));
    end
  end
`endif

endmodule

// Stand-in for the CRC unit: free outputs in every cycle
module ngp_crc32
  import ngp_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic                i_first,
    input  logic                i_short,
    input  logic [COLUMN_W-1:0] i_data,
    output logic                o_valid,
    output logic [   CRC_W-1:0] o_crc
);

  // Free values, made free before the proof script optimizes, so each is
  // one signal
  logic             free_valid;
  logic [CRC_W-1:0] free_crc;
  logic             unused;

  assign o_valid = free_valid;
  assign o_crc   = free_crc;
  assign unused  = ^{i_clk, i_rst_n, i_valid, i_first, i_short, i_data};

endmodule
