// Deframer: turns aligned columns into the words of the upstream buffer.
//
// The last ALIGN column before a header gives the frame its sequence number.
// The 50 data columns after it leave as header, payload and trailer words,
// and the CRC and header checks decide the verdict word that follows the
// trailer. Words pass two stages so that the verdict, which is ready two
// cycles after the trailer, takes the free slot behind it. A frame that the
// search ends early gets a release verdict instead.
module ngp_link_rx_frame
  import ngp_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [3:0] i_position,

    // Columns from the search
    input logic                i_column_valid,
    input logic                i_column_align,
    input logic                i_column_header,
    input logic                i_column_trailer,
    input logic [         7:0] i_column_seq,
    input logic [COLUMN_W-1:0] i_column_data,
    input logic                i_release,

    // Words to the crossing
    output logic     o_valid,
    output up_word_t o_word,

    output logic o_event_check
);

  localparam int CRC_LSB = COLUMN_W - CRC_W;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;

  // The CRC state after CRC_W zero bits
  function automatic logic [CRC_W-1:0] zero_steps(logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] result;
    result = state;
    for (int count = 0; count < CRC_W; count++) begin
      result = (result >> 1) ^ (result[0] ? CRC_POLY : '0);
    end
    return result;
  endfunction

  // Frame state
  logic         [         7:0] seq_r;
  logic                        header_ok_r;
  link_header_t                header;
  logic                        header_ok;
  logic                        unused_header;
  logic                        data_column;

  // Word stages
  logic                        word_valid;
  up_word_t                    word;
  logic                        stage1_valid_r;
  up_word_t                    stage1_word_r;
  logic                        stage2_valid_r;
  up_word_t                    stage2_word_r;

  // CRC and verdict
  logic                        crc_valid;
  logic         [   CRC_W-1:0] crc;
  logic         [COLUMN_W-1:0] crc_data;
  logic         [   CRC_W-1:0] expected_state_r;
  logic         [         1:0] trailer_age_r;
  logic                        verdict_due;
  logic                        verdict_commit;
  logic         [         7:0] verdict_seq_r;
  logic                        verdict_header_ok_r;
  logic                        event_check_r;

  assign data_column = i_column_valid && !i_column_align;

  // Header checks
  assign header = link_header_t'(i_column_data);
  assign header_ok = header.reserved == '0 && header.chips != '0 && header.chips <= 5'd15 &&
      5'(header.position) + 5'd1 == 5'(i_position);
  assign unused_header = ^{header.stamp, header.mode, header.upstream_missing,
      header.input_missing, header.width};

  always_ff @(posedge i_clk) begin
    if (i_column_valid && i_column_align) begin
      seq_r <= i_column_seq;
    end
    if (i_column_header) begin
      header_ok_r <= header_ok;
    end
    if (i_column_trailer) begin
      expected_state_r <= zero_steps(~i_column_data[COLUMN_W-1:CRC_LSB]);
      verdict_seq_r <= seq_r;
      verdict_header_ok_r <= header_ok_r;
    end
  end

  // Words of the column, or the release of a cut frame
  always_comb begin
    word_valid = 1'b0;
    word = '0;
    word.seq = seq_r;
    if (i_release) begin
      word_valid = 1'b1;
      word.kind  = UP_VERDICT;
    end else if (data_column) begin
      word_valid = 1'b1;
      word.data  = i_column_data;
      if (i_column_header) begin
        word.kind = UP_HEADER;
      end else if (i_column_trailer) begin
        word.kind = UP_TRAILER;
      end else begin
        word.kind = UP_PAYLOAD;
      end
    end
  end

  // CRC over the header, the payload and the first 60 bytes of the trailer.
  // The trailer goes in as a full column with its CRC field zeroed, which
  // gives the state of the 60-byte CRC after 32 more zero bits, and we take
  // the expected field through the same 32 steps. This keeps the short-column
  // select, which reaches every data term of the CRC, off the clock path.
  assign crc_data = i_column_trailer ? {{CRC_W{1'b0}}, i_column_data[CRC_LSB-1:0]} : i_column_data;

  ngp_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(data_column),
      .i_first(i_column_header),
      .i_short(1'b0),
      .i_data (crc_data),
      .o_valid(crc_valid),
      .o_crc  (crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trailer_age_r <= '0;
    end else begin
      trailer_age_r <= {trailer_age_r[0], i_column_trailer && data_column};
    end
  end

  assign verdict_due = trailer_age_r[1];
  assign verdict_commit = ~crc == expected_state_r && verdict_header_ok_r;

  // The verdict enters stage 2 in the cycle after the trailer has left it.
  // The column after a trailer never makes a word, because a data column
  // there is a loss and a loss releases only an open frame.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= word_valid;
      stage2_valid_r <= stage1_valid_r || verdict_due;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_word_r <= word;
    if (verdict_due) begin
      stage2_word_r <= '{
          kind: UP_VERDICT,
          seq: verdict_seq_r,
          commit: verdict_commit,
          data: '0
      };
    end else begin
      stage2_word_r <= stage1_word_r;
    end
  end

  // A failed check at the verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_check_r <= 1'b0;
    end else begin
      event_check_r <= verdict_due && !verdict_commit;
    end
  end

  assign o_valid = stage2_valid_r;
  assign o_word = stage2_word_r;
  assign o_event_check = event_check_r;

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

  a_verdict_slot_free :
  assert property (@(posedge i_clk) disable iff (checks_off) verdict_due |-> !stage1_valid_r);

  a_crc_in_step :
  assert property (@(posedge i_clk) disable iff (checks_off) verdict_due |-> crc_valid);

  a_release_alone :
  assert property (@(posedge i_clk) disable iff (checks_off) i_release |-> !data_column);

  a_trailer_then_verdict :
  assert property (@(posedge i_clk) disable iff (checks_off)
      o_valid && o_word.kind == UP_TRAILER |=> o_valid && o_word.kind == UP_VERDICT);
`endif

endmodule
