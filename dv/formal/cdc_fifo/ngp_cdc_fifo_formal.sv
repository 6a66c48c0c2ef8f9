// Proof harness of ngp_cdc_fifo on two free-running clocks. The writer's data
// is its count of accepted words, so every word carries its own place in the
// write order. The FIFO never looks at its data, so this loses no case.

module ngp_cdc_fifo_formal #(
    parameter int DEPTH_LOG2 = 2,
    parameter int TAG_WIDTH = 5,
    parameter int LEVEL_STEPS_MAX = 2,
    parameter int RESTART_EDGES = 32,
    parameter bit CHECK_ORDER = 1,
    parameter bit CHECK_RESTART = 1,
    parameter bit CLOCK_TICKS = 0,
    parameter int WR_TICK_STEPS = 0,
    parameter int RD_TICK_STEPS = 0
) (
    input logic i_wr_clk,
    input logic i_wr_rst_n,
    input logic i_wr_valid,
    input logic i_rd_clk,
    input logic i_rd_rst_n,
    input logic i_rd_ready
);

  typedef logic [TAG_WIDTH-1:0] tag_t;

  logic wr_ready;
  logic wr_flush;
  logic rd_valid;
  tag_t rd_data;
  logic rd_flush;
  tag_t pushes_r = '0;

  ngp_cdc_fifo #(
      .WIDTH     (TAG_WIDTH),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_dut (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_wr_rst_n),
      .i_wr_valid(i_wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (pushes_r),
      .o_wr_flush(wr_flush),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_rd_rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_data (rd_data),
      .o_rd_flush(rd_flush)
  );

  // Clocks
  // The proof script turns every flop on global_clk into a flop on the
  // solver's own step. Each clock level lasts one to LEVEL_STEPS_MAX steps,
  // so the two clocks keep running at any ratio and phase within that range.
  // With CLOCK_TICKS the proof script makes every step with a clock high an
  // edge of that clock, and each clock has an edge at least every other
  // step, so the ratio runs from 1:2 to 2:1 in half as many steps.
  logic       global_clk;
  logic [1:0] wr_level_steps_r = '0;
  logic [1:0] rd_level_steps_r = '0;
  logic       wr_clk_past_r = 1'b0;
  logic       rd_clk_past_r = 1'b0;
  logic [1:0] wr_level_steps;
  logic [1:0] rd_level_steps;
  logic       wr_edge;
  logic       rd_edge;

  assign wr_level_steps = i_wr_clk == wr_clk_past_r ? wr_level_steps_r + 1'b1 : '0;
  assign rd_level_steps = i_rd_clk == rd_clk_past_r ? rd_level_steps_r + 1'b1 : '0;
  assign wr_edge = i_wr_clk && (CLOCK_TICKS || !wr_clk_past_r);
  assign rd_edge = i_rd_clk && (CLOCK_TICKS || !rd_clk_past_r);

  always_ff @(posedge global_clk) begin
    wr_clk_past_r    <= i_wr_clk;
    rd_clk_past_r    <= i_rd_clk;
    wr_level_steps_r <= wr_level_steps;
    rd_level_steps_r <= rd_level_steps;
  end

  always_comb begin
    if (CLOCK_TICKS) begin
      assume (i_wr_clk || wr_clk_past_r);
      assume (i_rd_clk || rd_clk_past_r);
      if (WR_TICK_STEPS == 1) begin
        assume (i_wr_clk);
      end else if (WR_TICK_STEPS == 2) begin
        assume (i_wr_clk != wr_clk_past_r);
      end
      if (RD_TICK_STEPS == 1) begin
        assume (i_rd_clk);
      end else if (RD_TICK_STEPS == 2) begin
        assume (i_rd_clk != rd_clk_past_r);
      end
    end else begin
      assume (32'(wr_level_steps) < LEVEL_STEPS_MAX);
      assume (32'(rd_level_steps) < LEVEL_STEPS_MAX);
    end
  end

  // Power-up
  // Both resets are held until each side has taken one reset edge.
  logic wr_started_r = 1'b0;
  logic rd_started_r = 1'b0;
  logic started;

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
    if (!started) begin
      assume (!i_wr_rst_n && !i_rd_rst_n);
    end
  end

  // Write side record
  logic push;
  tag_t wr_reset_tag_r = '0;

  assign push = i_wr_rst_n && i_wr_valid && wr_ready;

  // The writer stops at the top of the tag range, so tags never wrap
  always_comb begin
    if (pushes_r == '1) begin
      assume (!i_wr_valid);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (push) begin
      pushes_r <= pushes_r + 1'b1;
    end
    if (!i_wr_rst_n) begin
      wr_reset_tag_r <= pushes_r;
    end
  end

  // Read side record
  // No word written before the floor may be read. A read reset raises it to
  // every word written so far, and a read side flush to every word written
  // before the last write reset.
  logic pop;
  tag_t floor_r = '0;
  tag_t last_tag_r = '0;
  logic popped_r = 1'b0;
  logic gap_allowed_r = 1'b1;

  assign pop = i_rd_rst_n && rd_valid && i_rd_ready;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      floor_r       <= pushes_r;
      gap_allowed_r <= 1'b1;
    end else begin
      if (rd_flush) begin
        floor_r       <= wr_reset_tag_r > floor_r ? wr_reset_tag_r : floor_r;
        gap_allowed_r <= 1'b1;
      end
      if (pop) begin
        last_tag_r    <= rd_data;
        popped_r      <= 1'b1;
        gap_allowed_r <= 1'b0;
      end
    end
  end

  // Restart record
  // Edges of each clock since the last step with either reset low, and
  // whether each side has run since. Running is the unit's own wr_run and
  // rd_run, which the ports show only once a word is there to move.
  logic                     any_reset;
  logic [RESTART_EDGES-1:0] wr_edges_r = '0;
  logic [RESTART_EDGES-1:0] rd_edges_r = '0;
  logic                     wr_ran_r = 1'b0;
  logic                     rd_ran_r = 1'b0;

  assign any_reset = !i_wr_rst_n || !i_rd_rst_n;

  always_ff @(posedge global_clk) begin
    if (any_reset) begin
      wr_edges_r <= '0;
      rd_edges_r <= '0;
      wr_ran_r   <= 1'b0;
      rd_ran_r   <= 1'b0;
    end else begin
      if (wr_edge) begin
        wr_edges_r <= {wr_edges_r[RESTART_EDGES-2:0], 1'b1};
      end
      if (rd_edge) begin
        rd_edges_r <= {rd_edges_r[RESTART_EDGES-2:0], 1'b1};
      end
      if (u_dut.wr_run) begin
        wr_ran_r <= 1'b1;
      end
      if (u_dut.rd_run) begin
        rd_ran_r <= 1'b1;
      end
    end
  end

  // Reset record
  // A side's reset takes effect at the first edge that samples it, and from
  // there the side must take nothing.
  logic wr_reset_taken_r = 1'b1;
  logic rd_reset_taken_r = 1'b1;

  always_ff @(posedge i_wr_clk) begin
    wr_reset_taken_r <= !i_wr_rst_n;
  end

  always_ff @(posedge i_rd_clk) begin
    rd_reset_taken_r <= !i_rd_rst_n;
  end

  // Properties
  always_comb begin
    if (CHECK_ORDER && started) begin
      p_none_taken_in_reset :
      assert (!(wr_reset_taken_r && wr_ready) && !(rd_reset_taken_r && rd_valid));
    end
    if (CHECK_ORDER && started && i_rd_rst_n && rd_valid) begin
      p_only_written_words : assert (rd_data < pushes_r);
      p_none_from_before_flush : assert (rd_data >= floor_r);
      p_order_none_twice : assert (!popped_r || rd_data > last_tag_r);
      p_none_lost : assert (!popped_r || gap_allowed_r || rd_data == last_tag_r + 1'b1);
    end
    if (CHECK_RESTART && started) begin
      p_both_sides_restart :
      assert (!(wr_edges_r[RESTART_EDGES-1] && rd_edges_r[RESTART_EDGES-1]) || (wr_ran_r && rd_ran_r));
    end
  end

endmodule

