// Proof harness of the receiver's alignment search with free lane heads

module ngp_link_rx_search_formal
  import ngp_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_enable,
    input logic [NUM_LINK_LANE-1:0]            i_head_valid,
    input logic [NUM_LINK_LANE-1:0]            i_head_align,
    input logic [NUM_LINK_LANE-1:0][      7:0] i_head_seq,
    input logic                                i_overflow,
    input logic                                i_hold
);

  logic [NUM_LINK_LANE-1:0] pop;
  logic [NUM_LINK_LANE-1:0] skip;
  logic                     column_valid;
  logic                     column_align;
  logic                     column_header;
  logic                     column_trailer;
  logic [              7:0] column_seq;
  logic [     COLUMN_W-1:0] column_data;
  logic                     release_frame;
  logic                     event_loss;
  logic                     event_cut;
  logic                     aligned;

  // The data of the heads only passes through, so it is zero here
  ngp_link_rx_search u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_head_valid    (i_head_valid),
      .i_head_align    (i_head_align),
      .i_head_seq      (i_head_seq),
      .i_head_data     ('0),
      .i_overflow      (i_overflow),
      .o_pop           (pop),
      .o_skip          (skip),
      .i_hold          (i_hold),
      .o_column_valid  (column_valid),
      .o_column_align  (column_align),
      .o_column_header (column_header),
      .o_column_trailer(column_trailer),
      .o_column_seq    (column_seq),
      .o_column_data   (column_data),
      .o_release       (release_frame),
      .o_event_loss    (event_loss),
      .o_event_cut     (event_cut),
      .o_aligned       (aligned)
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

  // Heads of the last cycle
  logic       all_valid;
  logic       all_align;
  logic       any_align;
  logic       same_seq;
  logic       all_valid_r;
  logic       all_align_r;
  logic       any_align_r;
  logic       same_seq_r;
  logic [7:0] seq_r;
  logic       whole_pop_r;
  logic       whole_skip_r;

  assign all_valid = &i_head_valid;
  assign all_align = &i_head_align;
  assign any_align = |i_head_align;
  assign same_seq = i_head_seq[1] == i_head_seq[0] && i_head_seq[2] == i_head_seq[0] &&
      i_head_seq[3] == i_head_seq[0];

  always_ff @(posedge i_clk) begin
    all_valid_r <= all_valid;
    all_align_r <= all_align;
    any_align_r <= any_align;
    same_seq_r  <= same_seq;
    seq_r       <= i_head_seq[0];
    whole_pop_r <= pop == '1;
    whole_skip_r <= skip != '0;
  end

  // Frame watch on the columns passed on: data columns since the last ALIGN
  // column, and whether a frame is open
  localparam int COUNT_W = $clog2(FRAME_DATA_COLUMNS + 1);

  logic [COUNT_W-1:0] data_count_r;
  logic               frame_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_count_r <= '0;
      frame_open_r <= 1'b0;
    end else if (column_valid && column_align) begin
      data_count_r <= '0;
      frame_open_r <= 1'b1;
    end else if (event_loss || release_frame) begin
      data_count_r <= '0;
      frame_open_r <= 1'b0;
    end else if (column_valid) begin
      data_count_r <= data_count_r + 1'b1;
      frame_open_r <= !column_trailer;
    end
  end

  // Properties
  always_comb begin
    if (started_r && past_rst_n_r) begin
      p_pop_only_present : assert ((pop & ~i_head_valid) == '0);
      p_column_whole : assert (!column_valid || (all_valid_r && whole_pop_r));
      p_column_not_mixed : assert (!column_valid || all_align_r || !any_align_r);
      p_align_column_one_number : assert (!(column_valid && column_align) || (all_align_r && same_seq_r));
      p_align_number_passed : assert (!(column_valid && column_align) || column_seq == seq_r);
      p_data_column_all_data : assert (!(column_valid && !column_align) || !any_align_r);
      p_aligned_pops_whole : assert (!aligned || pop == '0 || pop == '1);
      p_skip_searching : assert (skip == '0 || (!aligned && (skip & ~pop) == '0));
      p_skip_not_on_lock : assert (!(column_valid && column_align) || !whole_skip_r);
      p_data_inside_frame : assert (!(column_valid && !column_align) || frame_open_r);
      p_header_first : assert (!(column_valid && !column_align) || column_header == (data_count_r == '0));
      p_release_inside_frame : assert (!release_frame || (frame_open_r && data_count_r != '0 &&
          !(column_valid && !column_align)));
      p_early_align_releases : assert (!(column_valid && column_align && frame_open_r &&
          data_count_r != '0) || release_frame);
      p_trailer_last : assert (!(column_valid && !column_align) ||
          column_trailer == (data_count_r == COUNT_W'(FRAME_DATA_COLUMNS - 1)));
    end
  end

endmodule
