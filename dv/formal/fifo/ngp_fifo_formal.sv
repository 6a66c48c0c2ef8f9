// Proof harness of ngp_fifo in flops, with free inputs and resets at any time

module ngp_fifo_formal #(
    parameter int WIDTH = 2,
    parameter int DEPTH = 3
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_ready,
    input logic             i_watch
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   wr_ready;
  logic                   rd_valid;
  logic [      WIDTH-1:0] rd_data;
  logic [COUNT_WIDTH-1:0] count;

  ngp_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (i_wr_data),
      .o_rd_valid(rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (rd_data),
      .o_count   (count)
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

  // Reference count and one watched word
  logic                   push;
  logic                   pop;
  logic [COUNT_WIDTH-1:0] model_count_r;
  logic                   watch_armed_r;
  logic [      WIDTH-1:0] watch_data_r;
  logic [COUNT_WIDTH-1:0] watch_ahead_r;

  assign push = i_wr_valid && wr_ready;
  assign pop  = rd_valid && i_rd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
      watch_armed_r <= 1'b0;
      watch_ahead_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
      if (watch_armed_r && pop) begin
        if (watch_ahead_r == '0) begin
          watch_armed_r <= 1'b0;
        end else begin
          watch_ahead_r <= watch_ahead_r - 1'b1;
        end
      end
      if (!watch_armed_r && push && i_watch) begin
        watch_armed_r <= 1'b1;
        watch_data_r  <= i_wr_data;
        watch_ahead_r <= model_count_r - COUNT_WIDTH'(pop);
      end
    end
  end

  // Properties
  always_comb begin
    if (started_r && i_rst_n && past_rst_n_r) begin
      p_count_exact : assert (count == model_count_r);
      p_ready_iff_room : assert (wr_ready == (model_count_r != COUNT_WIDTH'(DEPTH)));
      p_valid_iff_words : assert (rd_valid == (model_count_r != '0));
      p_watched_word_in_order : assert (!(watch_armed_r && watch_ahead_r == '0) || rd_data == watch_data_r);
    end
    if (started_r && !past_rst_n_r) begin
      p_idle_after_reset : assert (!wr_ready && !rd_valid && count == '0);
    end
  end

endmodule
