// Model engine: table banks, table switches and the block schedule.
//
// During each lane block we evaluate the pairs of the next block, one per
// cycle in tag order, and send offset, residue, step and weights to the lane
// shadows ENGINE_LAT cycles later. The first issue cycle of a block decides
// its mode, whether a pending switch lands and whether it is a new table time
// origin, and so where each pair takes its state from. The evaluation
// pipeline (ngp_engine_eval) reads the active bank and does the arithmetic.

module ngp_model_engine
  import ngp_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  width_e                      i_width,
    // AXI4 table slave
    input  logic       [  TBL_ID_W-1:0] i_tbl_awid,
    input  logic       [TBL_ADDR_W-1:0] i_tbl_awaddr,
    input  logic       [           7:0] i_tbl_awlen,
    input  logic       [           2:0] i_tbl_awsize,
    input  logic       [           1:0] i_tbl_awburst,
    input  logic                        i_tbl_awvalid,
    output logic                        o_tbl_awready,
    input  logic       [TBL_DATA_W-1:0] i_tbl_wdata,
    input  logic       [           7:0] i_tbl_wstrb,
    input  logic                        i_tbl_wlast,
    input  logic                        i_tbl_wvalid,
    output logic                        o_tbl_wready,
    output logic       [  TBL_ID_W-1:0] o_tbl_bid,
    output logic       [           1:0] o_tbl_bresp,
    output logic                        o_tbl_bvalid,
    input  logic                        i_tbl_bready,
    input  logic       [  TBL_ID_W-1:0] i_tbl_arid,
    input  logic       [TBL_ADDR_W-1:0] i_tbl_araddr,
    input  logic       [           7:0] i_tbl_arlen,
    input  logic       [           2:0] i_tbl_arsize,
    input  logic       [           1:0] i_tbl_arburst,
    input  logic                        i_tbl_arvalid,
    output logic                        o_tbl_arready,
    output logic       [  TBL_ID_W-1:0] o_tbl_rid,
    output logic       [TBL_DATA_W-1:0] o_tbl_rdata,
    output logic       [           1:0] o_tbl_rresp,
    output logic                        o_tbl_rlast,
    output logic                        o_tbl_rvalid,
    input  logic                        i_tbl_rready,
    // Schedule and staged settings
    input  tag_t                        i_tag,
    input  logic                        i_epoch_pending,
    input  logic       [    TICK_W-1:0] i_epoch_tick,
    input  logic       [    MODE_W-1:0] i_mode_active,
    input  logic       [    MODE_W-1:0] i_mode_shadow,
    input  logic                        i_running,
    input  logic       [    TICK_W-1:0] i_start_tick,
    // Table switch
    input  logic                        i_switch_arm,
    input  logic       [    TICK_W-1:0] i_switch_tick,
    input  logic       [    TICK_W-1:0] i_switch_arm_tb,
    output logic                        o_switch_pending,
    output logic                        o_switch_late,
    output logic                        o_active_bank,
    output logic                        o_table_valid,
    // Lane shadows
    output lane_load_t                  o_load
);

  localparam int WORD_W = 12;
  localparam int PAIR_W = $clog2(NUM_PAIR);
  localparam int CTX_W = $clog2(NUM_CTX);
  localparam int ORDER_W = PAIR_W;
  localparam int LENGTH_W = ORDER_W + 1;
  localparam int FIELD_W = 32;

  // Blocks since the table time origin, counted up to two
  localparam logic [1:0] AGE_ORIGIN = 2'd0;
  localparam logic [1:0] AGE_SECOND = 2'd1;
  localparam logic [1:0] AGE_LATER = 2'd2;

  function automatic logic [LENGTH_W-1:0] block_length(input logic [MODE_W-1:0] mode);
    return LENGTH_W'(SAMPLES_PER_BLOCK) << mode;
  endfunction

  // Contexts in a block of the given mode
  function automatic logic [CTX_W:0] context_count(input logic [MODE_W-1:0] mode);
    return (CTX_W + 1)'(1) << mode;
  endfunction

  // Switch state
  logic                          pending_r;
  logic         [    TICK_W-1:0] switch_tick_r;
  logic         [    TICK_W-1:0] arm_tb_r;
  logic                          active_bank_r;
  logic                          table_valid_r;
  logic                          switch_late_r;

  // Stage 1: block of the tag
  logic                          s1_valid_r;
  logic         [    TICK_W-1:0] s1_tick_r;
  logic         [    MODE_W-1:0] s1_mode_r;
  logic         [    TICK_W-1:0] tick_follow_r;
  logic         [   ORDER_W-1:0] s1_mask;
  logic         [   ORDER_W-1:0] s1_order;
  logic         [    TICK_W-1:0] s1_current;
  logic         [      TICK_W:0] s1_arm_limit;
  logic                          s1_first;

  // Stage 2: compares against the next block
  logic                          s2_valid_r;
  logic         [    TICK_W-1:0] s2_tick_r;
  logic         [    MODE_W-1:0] s2_mode_r;
  logic         [   ORDER_W-1:0] s2_order_r;
  logic                          s2_first_r;
  logic         [    TICK_W-1:0] s2_current_r;
  logic         [    TICK_W-1:0] s2_next_r;
  logic         [      TICK_W:0] s2_arm_limit_r;

  // Stage 3: decisions at the first issue cycle of a block
  logic                          s3_valid_r;
  logic         [    TICK_W-1:0] s3_tick_r;
  logic         [    MODE_W-1:0] s3_mode_r;
  logic         [   ORDER_W-1:0] s3_order_r;
  logic                          s3_first_r;
  logic         [     ORDER_W:0] s3_next_low_r;
  logic                          s3_epoch_at_r;
  logic                          s3_start_at_r;
  logic                          s3_switch_due_r;
  logic                          s3_switch_after_r;
  logic                          s3_switch_armed_r;
  logic         [    MODE_W-1:0] s3_next_mode_r;
  logic                          s3_decide;
  logic                          land;
  logic                          origin;
  logic         [    MODE_W-1:0] block_mode;
  logic                          block_table_valid;
  logic         [           1:0] block_age;
  logic         [    MODE_W-1:0] origin_mode;
  logic                          issue;
  logic         [       CTX_W:0] s3_context;
  pair_source_e                  source;

  // Block state held for the rest of the block
  logic         [    MODE_W-1:0] blk_mode_r;
  logic                          blk_table_valid_r;
  logic         [           1:0] blk_age_r;
  logic         [    MODE_W-1:0] origin_mode_r;

  // Active bank, read by the evaluation
  logic                          read_bank_r;
  logic                          eval_read;
  logic         [    PAIR_W-1:0] eval_read_pair;
  logic         [   FIELD_W-1:0] bank_c0           [2];
  logic         [   FIELD_W-1:0] bank_c1           [2];
  logic         [   FIELD_W-1:0] bank_c2           [2];
  logic         [   FIELD_W-1:0] bank_p0           [2];
  logic         [   FIELD_W-1:0] bank_p1           [2];
  gain_t                         bank_gain_x       [2];
  gain_t                         bank_gain_y       [2];

  // AXI4 side
  logic                          acc_en;
  logic                          acc_we;
  logic         [    WORD_W-1:0] acc_word;
  logic         [TBL_DATA_W-1:0] acc_wdata;
  logic         [TBL_DATA_W-1:0] acc_rdata;
  logic         [TBL_DATA_W-1:0] bank_acc_rdata    [2];
  logic                          acc_bank_r;

  logic                          unused_tag;

  // Stage 1: current block, next block and the arm limit

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_tag.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tick_r <= i_tag.tick;
    s1_mode_r <= i_tag.mode;
    tick_follow_r <= s1_tick_r + 1'b1;
  end

  assign unused_tag = ^{i_tag.run, i_tag.restart, i_tag.staged};

  assign s1_mask = ORDER_W'(block_length(s1_mode_r) - 1'b1);
  assign s1_order = s1_tick_r[ORDER_W-1:0] & s1_mask;
  assign s1_current = {s1_tick_r[TICK_W-1:ORDER_W], s1_tick_r[ORDER_W-1:0] & ~s1_mask};
  assign s1_arm_limit = {1'b0, s1_current} - (TICK_W + 1)'(SAMPLES_PER_BLOCK);

  // A block also starts where the tag resumes or jumps
  assign s1_first = s1_order == '0 || !s2_valid_r || s1_tick_r != tick_follow_r;

  // Stage 2

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tick_r      <= s1_tick_r;
    s2_mode_r      <= s1_mode_r;
    s2_order_r     <= s1_order;
    s2_first_r     <= s1_first;
    s2_current_r   <= s1_current;
    s2_next_r      <= s1_current + TICK_W'(block_length(s1_mode_r));
    s2_arm_limit_r <= s1_arm_limit;
  end

  // Stage 3: 64-bit compares, then the block decisions

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  // An arm that came in this cycle is left for the next block, which is
  // safe because the engine leads the timebase by at most SCHED_LEAD ticks.
  always_ff @(posedge i_clk) begin
    s3_tick_r <= s2_tick_r;
    s3_mode_r <= s2_mode_r;
    s3_order_r <= s2_order_r;
    s3_first_r <= s2_first_r;
    s3_next_low_r <= s2_next_r[ORDER_W:0];
    s3_epoch_at_r <= i_epoch_pending && s2_next_r == i_epoch_tick;
    s3_start_at_r <= i_running && s2_next_r == i_start_tick;
    s3_switch_due_r <= pending_r && s2_next_r >= switch_tick_r;
    s3_switch_after_r <= s2_current_r >= switch_tick_r;
    s3_switch_armed_r <= !s2_arm_limit_r[TICK_W] && arm_tb_r <= s2_arm_limit_r[TICK_W-1:0];
    s3_next_mode_r <= i_epoch_pending && s2_next_r >= i_epoch_tick ? i_mode_shadow : i_mode_active;
  end

  assign s3_decide = s3_valid_r && s3_first_r;
  assign land = s3_decide && pending_r && s3_switch_due_r && s3_switch_armed_r;
  assign origin = land || s3_epoch_at_r || s3_start_at_r;

  always_comb begin
    block_mode = blk_mode_r;
    block_table_valid = blk_table_valid_r;
    block_age = blk_age_r;
    origin_mode = origin_mode_r;
    if (s3_decide) begin
      block_mode = s3_next_mode_r;
      block_table_valid = table_valid_r || land;
      if (origin) begin
        block_age   = AGE_ORIGIN;
        origin_mode = s3_mode_r;
      end else if (blk_age_r == AGE_ORIGIN) begin
        block_age = AGE_SECOND;
      end else begin
        block_age = AGE_LATER;
      end
    end
  end

  // Pairs beyond the lane block are skipped. A pair that the origin block
  // skipped starts from the closed form at k = 1.
  assign s3_context = {1'b0, s3_order_r[ORDER_W-1-:CTX_W]};
  assign issue = s3_valid_r && s3_context < context_count(block_mode);

  always_comb begin
    if (block_age == AGE_ORIGIN) begin
      source = FROM_ORIGIN;
    end else if (block_age == AGE_SECOND && s3_context >= context_count(origin_mode)) begin
      source = FROM_SECOND;
    end else begin
      source = FROM_STORE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_mode_r <= '0;
      blk_table_valid_r <= 1'b0;
      blk_age_r <= AGE_LATER;
      origin_mode_r <= '0;
    end else begin
      blk_mode_r <= block_mode;
      blk_table_valid_r <= block_table_valid;
      blk_age_r <= block_age;
      origin_mode_r <= origin_mode;
    end
  end

  // Switch arm and landing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      active_bank_r <= 1'b0;
      table_valid_r <= 1'b0;
      switch_late_r <= 1'b0;
    end else begin
      switch_late_r <= land && s3_switch_after_r;
      if (i_switch_arm) begin
        pending_r <= 1'b1;
      end else if (land) begin
        pending_r <= 1'b0;
      end
      if (land) begin
        active_bank_r <= !active_bank_r;
        table_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_switch_arm) begin
      switch_tick_r <= i_switch_tick;
      arm_tb_r <= i_switch_arm_tb;
    end
  end

  assign o_switch_pending = pending_r;
  assign o_switch_late = switch_late_r;
  assign o_active_bank = active_bank_r;
  assign o_table_valid = table_valid_r;

  // Table banks
  // The engine owns the active bank and the AXI4 slave the other one. The bank
  // flips only between the last read of one block and the first of the next.

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic engine_sel;

    assign engine_sel = active_bank_r == 1'(bank);

    ngp_table_bank #(
        .WORD_W(WORD_W)
    ) u_bank (
        .i_clk        (i_clk),
        .i_width      (i_width),
        .i_engine_sel (engine_sel),
        .i_engine_en  (eval_read),
        .i_engine_pair(eval_read_pair),
        .o_c0         (bank_c0[bank]),
        .o_c1         (bank_c1[bank]),
        .o_c2         (bank_c2[bank]),
        .o_p0         (bank_p0[bank]),
        .o_p1         (bank_p1[bank]),
        .o_gain_x     (bank_gain_x[bank]),
        .o_gain_y     (bank_gain_y[bank]),
        .i_acc_en     (acc_en && !engine_sel),
        .i_acc_we     (acc_we),
        .i_acc_word   (acc_word),
        .i_acc_wdata  (acc_wdata),
        .o_acc_rdata  (bank_acc_rdata[bank])
    );
  end

  // Bank of the read in flight
  always_ff @(posedge i_clk) begin
    read_bank_r <= active_bank_r;
  end

  // Evaluation, phasor and lane load

  ngp_engine_eval u_eval (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue      (issue),
      .i_tick       (s3_tick_r),
      .i_order      (s3_order_r),
      .i_table_valid(block_table_valid),
      .i_source     (source),
      .o_read       (eval_read),
      .o_read_pair  (eval_read_pair),
      .i_c0         (bank_c0[read_bank_r]),
      .i_c1         (bank_c1[read_bank_r]),
      .i_c2         (bank_c2[read_bank_r]),
      .i_p0         (bank_p0[read_bank_r]),
      .i_p1         (bank_p1[read_bank_r]),
      .i_gain_x     (bank_gain_x[read_bank_r]),
      .i_gain_y     (bank_gain_y[read_bank_r]),
      .o_load       (o_load)
  );

  // AXI4 slave on the inactive bank

  ngp_table_axi #(
      .WORD_W(WORD_W)
  ) u_axi (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tbl_awid   (i_tbl_awid),
      .i_tbl_awaddr (i_tbl_awaddr),
      .i_tbl_awlen  (i_tbl_awlen),
      .i_tbl_awsize (i_tbl_awsize),
      .i_tbl_awburst(i_tbl_awburst),
      .i_tbl_awvalid(i_tbl_awvalid),
      .o_tbl_awready(o_tbl_awready),
      .i_tbl_wdata  (i_tbl_wdata),
      .i_tbl_wstrb  (i_tbl_wstrb),
      .i_tbl_wlast  (i_tbl_wlast),
      .i_tbl_wvalid (i_tbl_wvalid),
      .o_tbl_wready (o_tbl_wready),
      .o_tbl_bid    (o_tbl_bid),
      .o_tbl_bresp  (o_tbl_bresp),
      .o_tbl_bvalid (o_tbl_bvalid),
      .i_tbl_bready (i_tbl_bready),
      .i_tbl_arid   (i_tbl_arid),
      .i_tbl_araddr (i_tbl_araddr),
      .i_tbl_arlen  (i_tbl_arlen),
      .i_tbl_arsize (i_tbl_arsize),
      .i_tbl_arburst(i_tbl_arburst),
      .i_tbl_arvalid(i_tbl_arvalid),
      .o_tbl_arready(o_tbl_arready),
      .o_tbl_rid    (o_tbl_rid),
      .o_tbl_rdata  (o_tbl_rdata),
      .o_tbl_rresp  (o_tbl_rresp),
      .o_tbl_rlast  (o_tbl_rlast),
      .o_tbl_rvalid (o_tbl_rvalid),
      .i_tbl_rready (i_tbl_rready),
      .i_write_lock (pending_r),
      .o_acc_en     (acc_en),
      .o_acc_we     (acc_we),
      .o_acc_word   (acc_word),
      .o_acc_wdata  (acc_wdata),
      .i_acc_rdata  (acc_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (acc_en) begin
      acc_bank_r <= !active_bank_r;
    end
  end

  assign acc_rdata = bank_acc_rdata[acc_bank_r];

  // Assertions

  a_switch_on_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land |-> (s3_next_low_r & (block_length(
      block_mode
  ) - 1'b1)) == '0);

  a_switch_needs_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land |-> pending_r);

  a_arm_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_switch_arm |-> !pending_r);

  a_late_with_landing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_switch_late |-> $past(
      land
  ));

  a_pending_falls_on_landing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $fell(
      pending_r
  ) |-> $past(
      land
  ));

  a_bank_flips_on_landing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $changed(
      active_bank_r
  ) |-> $past(
      land
  ));

  a_issue_within_lane_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue |-> 32'(s3_order_r) < 32'(block_length(
      s3_mode_r
  )));

`ifndef SYNTHESIS
  // Pair order strictly rises within the evaluation of a block, so no pair
  // is evaluated twice for one block, and the number of issues never passes
  // the number of cycles spent on the block.
  logic [ORDER_W-1:0] last_order_r;
  logic               issued_r;
  logic [  ORDER_W:0] issue_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= 1'b0;
      issue_count_r <= '0;
    end else if (s3_valid_r) begin
      if (s3_decide) begin
        issued_r <= issue;
        issue_count_r <= (ORDER_W + 1)'(issue);
      end else if (issue) begin
        issued_r <= 1'b1;
        issue_count_r <= issue_count_r + 1'b1;
      end
      if (issue) begin
        last_order_r <= s3_order_r;
      end
    end
  end

  a_pair_once_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && !s3_decide && issued_r |-> s3_order_r > last_order_r);

  a_one_issue_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s3_valid_r && !s3_decide |-> issue_count_r <= (ORDER_W + 1)'(s3_order_r));

  // Loads come out exactly ENGINE_LAT cycles after their tag
  logic [TICK_W-1:0] tag_tick_r[ENGINE_LAT];
  logic [ENGINE_LAT-1:0] tag_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[ENGINE_LAT-2:0], i_tag.valid};
    end
    tag_tick_r[0] <= i_tag.tick;
    for (int stage = 1; stage < ENGINE_LAT; stage++) begin
      tag_tick_r[stage] <= tag_tick_r[stage-1];
    end
  end

  a_load_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_load.valid |-> tag_valid_r[ENGINE_LAT-1] && o_load.tick == tag_tick_r[ENGINE_LAT-1]);
`endif

endmodule
