// Skew buffer: local rows wait here for the hold of the chain position.
//
// Every row is read back exactly i_hold + SKEW_LAT cycles after it came in,
// so the buffer is a delay line over single-port RAMs with double-width
// words, written in odd cycles and read in even ones. We do not store the
// tick but rebuild it from the input tick, and trust it only when the input
// ran without a gap for the whole delay. Frame fields come with the last row
// and wait in a small RAM of their own, indexed by frame.
module ngp_skew_buffer
  import ngp_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic [$clog2(SKEW_ROWS)-1:0]                  i_hold,
    input  logic                                          i_running,
    input  tag_t                                          i_tag,
    input  row_t                                          i_row,
    input  logic                                          i_input_missing,
    input  logic [         NUM_BEAM-1:0][COUNT_SUM_W-1:0] i_count_sum,
    output tag_t                                          o_tag,
    output row_t                                          o_row,
    output logic                                          o_input_missing,
    output logic [         NUM_BEAM-1:0][COUNT_SUM_W-1:0] o_count_sum
);

  localparam int HOLD_W = $clog2(SKEW_ROWS);
  localparam int PAIR_W = HOLD_W - 1;
  localparam int SIDE_W = 6;
  localparam int ENTRY_W = ROW_W + SIDE_W;
  localparam int FRAME_SLOTS = SKEW_ROWS / FRAME_TICKS;
  localparam int FRAME_SLOT_W = $clog2(FRAME_SLOTS);
  localparam int FRAME_FIELDS_W = NUM_BEAM * COUNT_SUM_W + 1;
  localparam int RUN_LEN_W = HOLD_W + 1;
  localparam int FLUSH_W = HOLD_W + 1;

  // The RAM is built as RAM_GROUPS narrower RAMs, each holding a slice of both
  // rows of a pair, so that each gets its own copy of the address and phase
  localparam int RAM_GROUPS = 5;
  localparam int SLICE_W = ENTRY_W / RAM_GROUPS;

  if (ENTRY_W % RAM_GROUPS != 0) begin : g_group_check
    $error("RAM_GROUPS must divide the entry width");
  end

  // Rows of the old run can still arrive for SCHED_LEAD plus the beamformer
  // latency after a stop, and the next start tick is at least 1024 ticks
  // away. We flush for the hold plus 512 cycles, which covers the first and
  // ends well before the second.
  localparam int FLUSH_MARGIN = 512;

  // Cycles from i_row to o_row on top of the hold
  localparam int SKEW_LAT = 5;

  typedef struct packed {
    logic valid;
    logic run;
    logic restart;
    logic staged;
    logic [MODE_W-1:0] mode;
  } side_t;

  typedef struct packed {
    side_t side;
    row_t  row;
  } entry_t;

  // Input stage
  entry_t                      in_r;
  logic   [        HOLD_W-1:0] row_index_r;
  logic   [        PAIR_W-1:0] pair_addr_nxt;

  // Tick rebuild
  logic                        prev_valid_r;
  logic   [        TICK_W-1:0] prev_tick_next_r;
  logic                        in_continues;
  logic   [     RUN_LEN_W-1:0] run_len_r;
  logic   [     RUN_LEN_W-1:0] run_len_nxt;
  logic                        tick_ok;
  logic   [        TICK_W-1:0] out_tick;
  logic   [        HOLD_W-1:0] hold_r;
  logic                        hold_change;

  // Flush after a stop or a new hold
  logic                        running_r;
  logic   [       FLUSH_W-1:0] flush_r;
  logic                        flushing;

  // RAM
  entry_t                      out_entry;

  // Frame fields
  logic                        frame_write;
  logic                        frame_read;
  logic   [  FRAME_SLOT_W-1:0] frame_read_slot;
  logic   [FRAME_FIELDS_W-1:0] frame_rdata;

  // Output
  tag_t                        tag_r;
  row_t                        row_r;

  // Hold register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      hold_r <= i_hold;
    end
  end

  assign hold_change = i_hold != hold_r;

  // Input stage and row index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_index_r <= '0;
    end else begin
      row_index_r <= row_index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    in_r.row <= i_row;
    in_r.side.valid <= i_tag.valid;
    in_r.side.run <= i_tag.run;
    in_r.side.restart <= i_tag.restart;
    in_r.side.staged <= i_tag.staged;
    in_r.side.mode <= i_tag.mode;
  end

  // Pairs are written in odd cycles and read in even ones. The read fetches
  // the pair whose even row leaves in the next cycle, i_hold + 3 rows back.
  // We form the address of the next cycle from i_hold, which hold_r takes in
  // that cycle, so the macros see it straight from a register.
  assign pair_addr_nxt = row_index_r[0] ? row_index_r[HOLD_W-1:1] - i_hold[HOLD_W-1:1] :
      row_index_r[HOLD_W-1:1];

  for (genvar group = 0; group < RAM_GROUPS; group++) begin : g_group
    // Synthesis would join these copies with their twins in the other groups
    (* keep *) logic [PAIR_W-1:0] addr_r;
    (* keep *) logic write_r;
    logic [SLICE_W-1:0] even_slice_r;
    logic [2*SLICE_W-1:0] rdata;

    // Address and phase, reset to those of row index 0 and hold 0
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        addr_r  <= '1;
        write_r <= 1'b0;
      end else begin
        addr_r  <= pair_addr_nxt;
        write_r <= !row_index_r[0];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!write_r) begin
        even_slice_r <= in_r[group*SLICE_W+:SLICE_W];
      end
    end

    ngp_ram_1rw #(
        .DEPTH(SKEW_ROWS / 2),
        .WIDTH(2 * SLICE_W)
    ) u_rows (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (1'b1),
        .i_we   (write_r),
        .i_addr (addr_r),
        .i_wdata({in_r[group*SLICE_W+:SLICE_W], even_slice_r}),
        .o_rdata(rdata)
    );

    assign out_entry[group*SLICE_W+:SLICE_W] = write_r ? rdata[SLICE_W-1:0] :
        rdata[2*SLICE_W-1:SLICE_W];
  end

  // Tick rebuild. A row leaving now entered i_hold + SKEW_LAT - 1 cycles
  // before the row entering now, and every input row in between must have
  // been valid and one tick after the one before it.
  assign in_continues = i_tag.valid && prev_valid_r && i_tag.tick == prev_tick_next_r;
  assign tick_ok = in_continues && run_len_r >= RUN_LEN_W'(hold_r) + RUN_LEN_W'(SKEW_LAT - 1);
  assign out_tick = i_tag.tick - TICK_W'(hold_r) - TICK_W'(SKEW_LAT - 1);

  always_comb begin
    if (!i_tag.valid || hold_change) begin
      run_len_nxt = '0;
    end else if (!in_continues) begin
      run_len_nxt = RUN_LEN_W'(1);
    end else if (run_len_r == '1) begin
      run_len_nxt = run_len_r;
    end else begin
      run_len_nxt = run_len_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
      run_len_r <= '0;
    end else begin
      prev_valid_r <= i_tag.valid;
      run_len_r <= run_len_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    prev_tick_next_r <= i_tag.tick + 1'b1;
  end

  // Flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      flush_r   <= FLUSH_W'(FLUSH_MARGIN);
    end else begin
      running_r <= i_running;
      if ((running_r && !i_running) || hold_change) begin
        flush_r <= FLUSH_W'(i_hold) + FLUSH_W'(FLUSH_MARGIN);
      end else if (flush_r != '0) begin
        flush_r <= flush_r - 1'b1;
      end
    end
  end

  assign flushing = flush_r != '0 || (running_r && !i_running);

  // Output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r.valid <= tick_ok && out_entry.side.valid;
      tag_r.run <= tick_ok && out_entry.side.valid && out_entry.side.run && !flushing;
      tag_r.restart <= out_entry.side.restart;
      tag_r.staged <= out_entry.side.staged;
      tag_r.mode <= out_entry.side.mode;
      tag_r.tick <= out_tick;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r <= out_entry.row;
  end

  // The side fields of an invalid row can come from a word never written,
  // so they are cleared
  always_comb begin
    o_tag = tag_r;
    o_tag.restart = tag_r.valid && tag_r.restart;
    o_tag.staged = tag_r.valid && tag_r.staged;
    o_tag.mode = tag_r.valid ? tag_r.mode : '0;
  end

  assign o_row = row_r;

  // Frame fields, written with the last row of a frame and read as that row
  // moves into the output stage
  assign frame_write = i_tag.valid && i_tag.tick[5:0] == 6'd63;
  assign frame_read = tick_ok && out_tick[5:0] == 6'd63;
  assign frame_read_slot = out_tick[HOLD_W-1:6];

  ngp_ram_1r1w #(
      .DEPTH(FRAME_SLOTS),
      .WIDTH(FRAME_FIELDS_W)
  ) u_frames (
      .i_clk     (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_we      (frame_write),
      .i_waddr   (i_tag.tick[HOLD_W-1:6]),
      .i_wdata   ({i_input_missing, i_count_sum}),
      .i_rd_rst_n(i_rst_n),
      .i_re      (frame_read),
      .i_raddr   (frame_read_slot),
      .o_rdata   (frame_rdata)
  );

  assign {o_input_missing, o_count_sum} = frame_rdata;

  // Assertions
`ifndef SYNTHESIS
  a_hold_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_hold) + SKEW_LAT + 2 * FRAME_TICKS <= SKEW_ROWS);

  a_slots_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> row_index_r[0] != $past(
      row_index_r[0]
  ));

  a_out_ticks_continue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_tag.valid && $past(
      o_tag.valid
  ) && $stable(
      hold_r
  ) |-> o_tag.tick == $past(
      o_tag.tick
  ) + 1'b1);

  for (genvar group = 0; group < RAM_GROUPS; group++) begin : g_check_group
    a_group_addr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_group[group].write_r == row_index_r[0] && g_group[group].addr_r == (row_index_r[0] ?
        row_index_r[HOLD_W-1:1] : row_index_r[HOLD_W-1:1] - hold_r[HOLD_W-1:1] - 1'b1));
  end

  a_no_run_while_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      flushing
  ) |-> !o_tag.run);
`endif

endmodule
