// Concurrent twins of the ngp_fifo proof, bound into every instance

module ngp_fifo_sva #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_wr_valid,
    input logic                       o_wr_ready,
    input logic [          WIDTH-1:0] i_wr_data,
    input logic                       o_rd_valid,
    input logic                       i_rd_ready,
    input logic [          WIDTH-1:0] o_rd_data,
    input logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam bit USE_RAM = DEPTH * WIDTH > 4096 && DEPTH > 2;

  logic push;
  logic pop;

  assign push = i_wr_valid && o_wr_ready;
  assign pop  = o_rd_valid && i_rd_ready;

  // Reference queue
  logic [WIDTH-1:0] model_queue[$];
  int               model_count_r;
  logic [WIDTH-1:0] model_head_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_queue.delete();
    end else begin
      if (pop && model_queue.size() != 0) begin
        void'(model_queue.pop_front());
      end
      if (push) begin
        model_queue.push_back(i_wr_data);
      end
    end
    model_count_r <= model_queue.size();
    model_head_r  <= model_queue.size() != 0 ? model_queue[0] : '0;
  end

  // The checks start at the first reset
  bit checks_on_r;
  bit past_rst_n_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  logic checks_off;

  assign checks_off = !i_rst_n || !checks_on_r;

  // Assertions
  a_count_exact :
  assert property (@(posedge i_clk) disable iff (checks_off) 32'(o_count) == model_count_r);

  a_ready_iff_room :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   past_rst_n_r |-> o_wr_ready == (model_count_r != DEPTH));

  a_valid_only_with_words :
  assert property (@(posedge i_clk) disable iff (checks_off) o_rd_valid |-> model_count_r != 0);

  // A RAM FIFO shows a word two cycles after it is written
  if (!USE_RAM) begin : g_flop_checks
    a_valid_iff_words :
    assert property (@(posedge i_clk) disable iff (checks_off)
                     past_rst_n_r |-> o_rd_valid == (model_count_r != 0));
  end

  a_head_in_order :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_rd_valid && model_count_r != 0 |-> o_rd_data == model_head_r);

  a_idle_after_reset :
  assert property (@(posedge i_clk) checks_on_r && !past_rst_n_r |-> !o_wr_ready && !o_rd_valid && o_count == '0);

endmodule

bind ngp_fifo ngp_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_wr_valid(i_wr_valid),
    .o_wr_ready(o_wr_ready),
    .i_wr_data (i_wr_data),
    .o_rd_valid(o_rd_valid),
    .i_rd_ready(i_rd_ready),
    .o_rd_data (o_rd_data),
    .o_count   (o_count)
);
