// Miter of ngp_cdc_fifo against a faulted copy, on two free-running clocks

module ngp_cdc_fifo_miter #(
    parameter int WIDTH = 2,
    parameter int DEPTH_LOG2 = 2,
    parameter int LEVEL_STEPS_MAX = 2
) (
    input logic             i_wr_clk,
    input logic             i_wr_rst_n,
    input logic             i_wr_valid,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_clk,
    input logic             i_rd_rst_n,
    input logic             i_rd_ready
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;

  typedef struct packed {
    logic             wr_ready;
    logic             wr_flush;
    logic             rd_valid;
    logic [WIDTH-1:0] rd_data;
    logic             rd_flush;
  } ports_t;

  ports_t product;
  ports_t faulted;

  ngp_cdc_fifo #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_product (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(product.wr_ready),
      .i_wr_data (i_wr_data),
      .o_wr_flush(product.wr_flush),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .o_rd_valid(product.rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (product.rd_data),
      .o_rd_flush(product.rd_flush)
  );

  ngp_cdc_fifo_faulted #(
      .WIDTH     (WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_faulted (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(faulted.wr_ready),
      .i_wr_data (i_wr_data),
      .o_wr_flush(faulted.wr_flush),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .o_rd_valid(faulted.rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (faulted.rd_data),
      .o_rd_flush(faulted.rd_flush)
  );

  // Clocks
  // As in the crossing FIFO's own proof, each clock level lasts one to
  // LEVEL_STEPS_MAX steps of the solver.
  logic       global_clk;
  logic [1:0] wr_level_steps_r = '0;
  logic [1:0] rd_level_steps_r = '0;
  logic       wr_clk_past_r = 1'b0;
  logic       rd_clk_past_r = 1'b0;
  logic [1:0] wr_level_steps;
  logic [1:0] rd_level_steps;

  assign wr_level_steps = i_wr_clk == wr_clk_past_r ? wr_level_steps_r + 1'b1 : '0;
  assign rd_level_steps = i_rd_clk == rd_clk_past_r ? rd_level_steps_r + 1'b1 : '0;

  always_ff @(posedge global_clk) begin
    wr_clk_past_r    <= i_wr_clk;
    rd_clk_past_r    <= i_rd_clk;
    wr_level_steps_r <= wr_level_steps;
    rd_level_steps_r <= rd_level_steps;
  end

  always_comb begin
    assume (32'(wr_level_steps) < LEVEL_STEPS_MAX);
    assume (32'(rd_level_steps) < LEVEL_STEPS_MAX);
  end

  // Power-up
  // Both copies start with the same storage, and both resets are held, with
  // no write offered, until each side has taken one reset edge. Control
  // state is compared only from there, as nothing relies on initial values.
  logic first_r = 1'b1;
  logic wr_started_r = 1'b0;
  logic rd_started_r = 1'b0;
  logic started;

  always_ff @(posedge global_clk) begin
    first_r <= 1'b0;
  end

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_started_r <= 1'b1;
    end
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_started_r <= 1'b1;
    end
  end

  assign started = wr_started_r && rd_started_r;

  always_comb begin
    if (first_r) begin
      for (int index = 0; index < DEPTH; index++) begin
        assume (u_product.g_flops.mem_r[index] == u_faulted.g_flops.mem_r[index]);
      end
    end
    if (!started) begin
      assume (!i_wr_rst_n && !i_rd_rst_n && !i_wr_valid);
    end
  end

  // Properties
  always_comb begin
    if (started) begin
      p_ports_equal : assert (product == faulted);
    end
  end

endmodule
