// Upstream buffer: six frame slots written from the crossing FIFO and read
// out in step with the local frame they are added to.
//
// The writer takes a free slot at each header, fills it with the payload and
// trailer, and the frame's own verdict commits it to a queue in commit order.
// At each readout start we look only at the queue head. Between readouts a
// background purge drops an out-of-window head per cycle, so by the time a
// readout starts every stale or far-future frame ahead of the match is gone.
module ngp_upstream_buffer
  import ngp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Crossing FIFO side
    input  logic     i_up_valid,
    input  up_word_t i_up_word,
    input  logic     i_up_flush,
    output logic     o_up_ready,

    // Readout schedule
    input logic                i_base_valid,
    input logic   [TICK_W-1:0] i_base_tick,
    input logic                i_readout,
    input logic   [MODE_W-1:0] i_readout_mode,
    input width_e              i_readout_width,

    // Matched frame
    output logic                                 o_match,
    output row_t                                 o_row,
    output logic [         4:0]                  o_chips,
    output logic                                 o_upstream_missing,
    output logic                                 o_input_missing,
    output logic [NUM_BEAM-1:0][COUNT_SUM_W-1:0] o_count_sum,

    // Events
    output logic o_event_match,
    output logic o_event_mode,
    output logic o_event_stale,
    output logic o_event_full,
    output logic o_stale_status
);

  localparam int SLOT_COLUMNS = PAYLOAD_COLUMNS + 1;
  localparam int DEPTH = UP_SLOTS * SLOT_COLUMNS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int SLOT_W = $clog2(UP_SLOTS);
  localparam int QUEUE_COUNT_W = $clog2(UP_SLOTS + 1);
  localparam int COLUMN_COUNT_W = $clog2(PAYLOAD_COLUMNS + 1);
  localparam int FRAME_W = TICK_W - 6;
  localparam logic [FRAME_W-1:0] FAR_FRAMES = FRAME_W'(FAR_FUTURE / FRAME_TICKS);
  localparam logic [FRAME_W-1:0] FAR_NEXT = FAR_FRAMES + 1'b1;
  localparam int STALE_HISTORY = 16;
  localparam int STALE_LIMIT = 8;
  localparam int STALE_COUNT_W = $clog2(STALE_HISTORY + 1);
  localparam int READ_CYCLES = FRAME_TICKS;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef enum logic [1:0] {
    WRITER_IDLE,
    WRITER_FILLING,
    WRITER_DROPPING
  } writer_e;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_QUEUED,
    SLOT_READING
  } slot_e;

  // Header column fields
  typedef struct packed {
    logic [COLUMN_W-1:LINK_WIDTH_BIT+1] reserved;
    width_e width;
    logic [3:0] position;
    logic input_missing;
    logic upstream_missing;
    logic [4:0] chips;
    logic [MODE_W-1:0] mode;
    logic [TICK_W-1:0] stamp;
  } header_t;

  function automatic addr_t slot_base(slot_t slot);
    return addr_t'(slot) * addr_t'(SLOT_COLUMNS);
  endfunction

  function automatic slot_t slot_next(slot_t slot);
    return slot == slot_t'(UP_SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  // Writer
  header_t                                                  header;
  logic                                                     take;
  logic                                                     take_header;
  logic                                                     take_payload;
  logic                                                     take_trailer;
  logic                                                     take_verdict;
  writer_e                                                  writer_r;
  writer_e                                                  writer_nxt;
  slot_t                                                    writer_slot_r;
  logic    [                          7:0]                  writer_seq_r;
  logic    [           COLUMN_COUNT_W-1:0]                  column_r;
  logic                                                     trailer_seen_r;
  logic                                                     malformed_r;
  logic                                                     malformed_nxt;
  addr_t                                                    write_addr_r;
  logic                                                     ram_write;
  logic                                                     commit;
  logic                                                     release_slot;
  logic                                                     allocate;
  slot_t                                                    free_slot;
  logic                                                     any_free;
  logic                                                     full_event;
  logic                                                     ready_r;
  logic                                                     unused_header;

  // Slots
  slot_e   [                 UP_SLOTS-1:0]                  slot_state_r;
  logic    [                 UP_SLOTS-1:0][     TICK_W-1:0] stamp_r;
  logic    [                 UP_SLOTS-1:0][     MODE_W-1:0] mode_r;
  width_e  [                 UP_SLOTS-1:0]                  width_r;
  logic    [                 UP_SLOTS-1:0][            4:0] chips_r;
  logic    [                 UP_SLOTS-1:0]                  upstream_missing_r;
  logic    [                 UP_SLOTS-1:0]                  input_missing_r;

  // Window of the next readout
  logic    [                  FRAME_W-1:0]                  base_frame;
  logic    [                  FRAME_W-1:0]                  far_frame;
  logic                                                     base_valid_r;
  logic    [                   TICK_W-1:0]                  base_r;
  logic    [                   TICK_W-1:0]                  far_r;
  logic                                                     class_valid_r;
  logic    [                 UP_SLOTS-1:0]                  class_out_r;
  logic    [                 UP_SLOTS-1:0]                  class_equal_r;

  // Queue in commit order
  slot_t   [                 UP_SLOTS-1:0]                  queue_r;
  slot_t                                                    head_ptr_r;
  slot_t                                                    tail_ptr_r;
  logic    [            QUEUE_COUNT_W-1:0]                  count_r;
  slot_t                                                    head_slot;
  logic                                                     head_out_class;
  logic                                                     head_equal_class;
  logic    [                   MODE_W-1:0]                  head_mode;
  width_e                                                   head_width;
  logic                                                     head_kind;
  logic                                                     head_valid;
  logic                                                     head_out;
  logic                                                     head_equal;
  logic                                                     pop;
  logic                                                     purge;
  logic                                                     readout_take;
  logic                                                     readout_match;
  logic                                                     readout_mode;
  logic                                                     readout_stale;

  // Readout
  logic                                                     match_r;
  logic                                                     read_active_r;
  logic    [      $clog2(READ_CYCLES)-1:0]                  read_count_r;
  slot_t                                                    read_slot_r;
  addr_t                                                    read_base_r;
  addr_t                                                    read_column_r;
  logic                                                     read_done;
  logic                                                     ram_read;
  addr_t                                                    ram_read_addr;
  logic    [                 COLUMN_W-1:0]                  ram_rdata;
  logic    [COLUMN_W-1:3*ROW_W-2*COLUMN_W]                  previous_r;
  logic    [                          1:0]                  gear_r;
  logic                                                     trailer_next_r;
  logic    [                          4:0]                  read_chips_r;
  logic                                                     read_upstream_missing_r;
  logic                                                     read_input_missing_r;
  logic    [                 NUM_BEAM-1:0][COUNT_SUM_W-1:0] count_sum_r;

  // Stale history
  logic                                                     stale_since_r;
  logic    [            STALE_HISTORY-1:0]                  stale_history_r;
  logic    [            STALE_COUNT_W-1:0]                  stale_count_r;
  logic                                                     stale_bit;

  // Events
  logic                                                     event_match_r;
  logic                                                     event_mode_r;
  logic                                                     event_stale_r;
  logic                                                     event_full_r;

  // Word decode. A flush wins over a word in the same cycle.
  assign header = header_t'(i_up_word.data);
  assign take = i_up_valid && !i_up_flush;
  assign take_header = take && i_up_word.kind == UP_HEADER;
  assign take_payload = take && i_up_word.kind == UP_PAYLOAD;
  assign take_trailer = take && i_up_word.kind == UP_TRAILER;
  assign take_verdict = take && i_up_word.kind == UP_VERDICT;

  // The receiver has checked the reserved bits and the sender's position
  assign unused_header = ^{header.reserved, header.position};

  // Free slot search
  always_comb begin
    free_slot = '0;
    any_free  = 1'b0;
    for (int slot = UP_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_state_r[slot] == SLOT_FREE) begin
        free_slot = slot_t'(slot);
        any_free  = 1'b1;
      end
    end
  end

  // Writer. The receive side ends every frame it starts with a verdict, or
  // the FIFO is flushed. A header while a frame is open or a verdict for
  // another frame releases the open frame and is dropped, and so is a frame
  // with the wrong column count at its verdict.
  always_comb begin
    writer_nxt = writer_r;
    malformed_nxt = malformed_r;
    ram_write = 1'b0;
    commit = 1'b0;
    release_slot = 1'b0;
    allocate = 1'b0;
    full_event = 1'b0;

    if (i_up_flush) begin
      release_slot = writer_r == WRITER_FILLING;
      writer_nxt   = WRITER_IDLE;
    end else if (take_header && writer_r != WRITER_IDLE) begin
      release_slot = writer_r == WRITER_FILLING;
      writer_nxt   = WRITER_IDLE;
    end else if (take_header) begin
      allocate = any_free;
      full_event = !any_free;
      writer_nxt = any_free ? WRITER_FILLING : WRITER_DROPPING;
      malformed_nxt = 1'b0;
    end else if (writer_r == WRITER_FILLING) begin
      if (take_payload) begin
        ram_write = column_r != COLUMN_COUNT_W'(PAYLOAD_COLUMNS);
        malformed_nxt = malformed_r || !ram_write;
      end else if (take_trailer) begin
        ram_write = column_r == COLUMN_COUNT_W'(PAYLOAD_COLUMNS) && !trailer_seen_r;
        malformed_nxt = malformed_r || !ram_write;
      end else if (take_verdict) begin
        commit = i_up_word.seq == writer_seq_r && i_up_word.commit && trailer_seen_r &&
            !malformed_r;
        release_slot = !commit;
        writer_nxt = WRITER_IDLE;
      end
    end else if (writer_r == WRITER_DROPPING && take_verdict) begin
      writer_nxt = WRITER_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_r <= WRITER_IDLE;
      writer_slot_r <= '0;
      writer_seq_r <= '0;
      column_r <= '0;
      trailer_seen_r <= 1'b0;
      malformed_r <= 1'b0;
      write_addr_r <= '0;
    end else begin
      writer_r <= writer_nxt;
      malformed_r <= malformed_nxt;
      if (take_header && writer_r == WRITER_IDLE) begin
        writer_seq_r <= i_up_word.seq;
      end
      if (allocate) begin
        writer_slot_r <= free_slot;
        column_r <= '0;
        trailer_seen_r <= 1'b0;
        write_addr_r <= slot_base(free_slot);
      end else if (ram_write) begin
        write_addr_r <= write_addr_r + 1'b1;
        if (take_trailer) begin
          trailer_seen_r <= 1'b1;
        end else begin
          column_r <= column_r + 1'b1;
        end
      end
    end
  end

  // Slot header fields
  always_ff @(posedge i_clk) begin
    if (allocate) begin
      stamp_r[free_slot] <= header.stamp;
      mode_r[free_slot] <= header.mode;
      width_r[free_slot] <= header.width;
      chips_r[free_slot] <= header.chips;
      upstream_missing_r[free_slot] <= header.upstream_missing;
      input_missing_r[free_slot] <= header.input_missing;
    end
  end

  // Window of the next readout start. The base tick is two rows ahead of the
  // readout stage, so the classes registered from it describe the frame that
  // starts in the readout stage now, or the next one if none starts now.
  assign base_frame = i_base_tick[TICK_W-1:6] + FRAME_W'(i_base_tick[5:0] != '0);
  assign far_frame  = i_base_tick[TICK_W-1:6] + (i_base_tick[5:0] != '0 ? FAR_NEXT : FAR_FRAMES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_valid_r  <= 1'b0;
      class_valid_r <= 1'b0;
    end else begin
      base_valid_r  <= i_base_valid;
      class_valid_r <= base_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    base_r <= {base_frame, 6'd0};
    far_r  <= {far_frame, 6'd0};
    for (int slot = 0; slot < UP_SLOTS; slot++) begin
      class_out_r[slot]   <= stamp_r[slot] < base_r || stamp_r[slot] > far_r;
      class_equal_r[slot] <= stamp_r[slot] == base_r;
    end
  end

  // Queue head. Six entries take a 3-bit index, so each pick is a loop with
  // a defined value for the two codes that are never used.
  always_comb begin
    head_slot = '0;
    for (int entry = 0; entry < UP_SLOTS; entry++) begin
      if (head_ptr_r == slot_t'(entry)) begin
        head_slot = queue_r[entry];
      end
    end
    head_out_class = 1'b0;
    head_equal_class = 1'b0;
    head_mode = '0;
    head_width = WIDTH_8BIT;
    for (int slot = 0; slot < UP_SLOTS; slot++) begin
      if (head_slot == slot_t'(slot)) begin
        head_out_class = class_out_r[slot];
        head_equal_class = class_equal_r[slot];
        head_mode = mode_r[slot];
        head_width = width_r[slot];
      end
    end
  end

  assign head_valid = count_r != '0 && class_valid_r;
  assign head_out = head_valid && head_out_class;
  assign head_equal = head_valid && head_equal_class;

  // A frame of the other input width is dropped as a mode mismatch
  assign head_kind = head_mode == i_readout_mode && head_width == i_readout_width;

  // Readout start: the head is taken when it is stamped with the frame, and
  // also when it is out of the window. The purge has emptied the queue of
  // such frames except for one committed in the previous cycle to an empty
  // queue, so dropping it and going out local-only is the specification's
  // outcome of discarding it and finding nothing behind it.
  assign readout_take = i_readout && (head_equal || head_out);
  assign readout_match = i_readout && head_equal && head_kind;
  assign readout_mode = i_readout && head_equal && !head_kind;
  assign readout_stale = i_readout && head_out;

  // Background purge, one head per cycle outside readout starts
  assign purge = !i_readout && head_out;
  assign pop = readout_take || purge;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_ptr_r <= '0;
      tail_ptr_r <= '0;
      count_r <= '0;
    end else begin
      if (commit) begin
        tail_ptr_r <= slot_next(tail_ptr_r);
      end
      if (pop) begin
        head_ptr_r <= slot_next(head_ptr_r);
      end
      if (commit && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !commit) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      queue_r[tail_ptr_r] <= writer_slot_r;
    end
  end

  // Slot states
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < UP_SLOTS; slot++) begin
        slot_state_r[slot] <= SLOT_FREE;
      end
    end else begin
      for (int slot = 0; slot < UP_SLOTS; slot++) begin
        if (allocate && free_slot == slot_t'(slot)) begin
          slot_state_r[slot] <= SLOT_FILLING;
        end else if (commit && writer_slot_r == slot_t'(slot)) begin
          slot_state_r[slot] <= SLOT_QUEUED;
        end else if (release_slot && writer_slot_r == slot_t'(slot)) begin
          slot_state_r[slot] <= SLOT_FREE;
        end else if (pop && head_slot == slot_t'(slot)) begin
          slot_state_r[slot] <= readout_match ? SLOT_READING : SLOT_FREE;
        end else if (read_done && read_slot_r == slot_t'(slot)) begin
          slot_state_r[slot] <= SLOT_FREE;
        end
      end
    end
  end

  // Readout. Columns are read three in every four cycles, and the trailer in
  // the fourth cycle of the first group. Row 3 of a group comes from the
  // previous-column register, so the fourth cycle is free for that read.
  assign read_done = read_active_r && read_count_r == '1;
  assign ram_read = read_active_r && (read_count_r[1:0] != 2'd3 || read_count_r == 'd3);
  assign ram_read_addr = read_count_r == 'd3 ? read_base_r + addr_t'(PAYLOAD_COLUMNS) :
      read_column_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_r <= 1'b0;
      read_active_r <= 1'b0;
      read_count_r <= '0;
      trailer_next_r <= 1'b0;
    end else begin
      if (i_readout) begin
        match_r <= readout_match;
      end
      if (readout_match) begin
        read_active_r <= 1'b1;
        read_count_r  <= '0;
      end else if (read_active_r) begin
        read_active_r <= !read_done;
        read_count_r  <= read_count_r + 1'b1;
      end
      trailer_next_r <= read_active_r && read_count_r == 'd3;
    end
  end

  always_ff @(posedge i_clk) begin
    if (readout_match) begin
      read_slot_r   <= head_slot;
      read_base_r   <= slot_base(head_slot);
      read_column_r <= slot_base(head_slot);
    end else if (ram_read && read_count_r != 'd3) begin
      read_column_r <= read_column_r + 1'b1;
    end
    gear_r <= read_count_r[1:0];
    previous_r <= ram_rdata[COLUMN_W-1:3*ROW_W-2*COLUMN_W];
  end

  // Frame fields are taken with the trailer, so they stay put until the last
  // row has been added even when the next readout starts meanwhile
  always_ff @(posedge i_clk) begin
    if (trailer_next_r) begin
      count_sum_r <= ram_rdata[NUM_BEAM*COUNT_SUM_W-1:0];
      for (int slot = 0; slot < UP_SLOTS; slot++) begin
        if (read_slot_r == slot_t'(slot)) begin
          read_chips_r <= chips_r[slot];
          read_upstream_missing_r <= upstream_missing_r[slot];
          read_input_missing_r <= input_missing_r[slot];
        end
      end
    end
  end

  ngp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(COLUMN_W)
  ) u_frames (
      .i_clk     (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_we      (ram_write),
      .i_waddr   (write_addr_r),
      .i_wdata   (i_up_word.data),
      .i_rd_rst_n(i_rst_n),
      .i_re      (ram_read),
      .i_raddr   (ram_read_addr),
      .o_rdata   (ram_rdata)
  );

  // Four rows come out of three columns
  always_comb begin
    case (gear_r)
      2'd0: o_row = row_t'(ram_rdata[ROW_W-1:0]);
      2'd1: o_row = row_t'({ram_rdata[2*ROW_W-COLUMN_W-1:0], previous_r[COLUMN_W-1:ROW_W]});
      2'd2:
      o_row = row_t'({ram_rdata[3*ROW_W-2*COLUMN_W-1:0], previous_r[COLUMN_W-1:2*ROW_W-COLUMN_W]});
      default: o_row = row_t'(previous_r[COLUMN_W-1:3*ROW_W-2*COLUMN_W]);
    endcase
  end

  assign o_match = match_r;
  assign o_chips = read_chips_r;
  assign o_upstream_missing = read_upstream_missing_r;
  assign o_input_missing = read_input_missing_r;
  assign o_count_sum = count_sum_r;

  // Stale status over the last readouts. A purge counts for the readout that
  // follows it.
  assign stale_bit = stale_since_r || readout_stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_since_r   <= 1'b0;
      stale_history_r <= '0;
      stale_count_r   <= '0;
    end else if (i_readout) begin
      stale_since_r <= 1'b0;
      stale_history_r <= {stale_history_r[STALE_HISTORY-2:0], stale_bit};
      stale_count_r <= stale_count_r + STALE_COUNT_W'(stale_bit) -
          STALE_COUNT_W'(stale_history_r[STALE_HISTORY-1]);
    end else if (purge) begin
      stale_since_r <= 1'b1;
    end
  end

  assign o_stale_status = stale_count_r >= STALE_COUNT_W'(STALE_LIMIT);

  // Events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_match_r <= 1'b0;
      event_mode_r <= 1'b0;
      event_stale_r <= 1'b0;
      event_full_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      event_match_r <= readout_match;
      event_mode_r <= readout_mode;
      event_stale_r <= readout_stale || purge;
      event_full_r <= full_event;
      ready_r <= 1'b1;
    end
  end

  assign o_event_match = event_match_r;
  assign o_event_mode = event_mode_r;
  assign o_event_stale = event_stale_r;
  assign o_event_full = event_full_r;
  assign o_up_ready = ready_r;

  // Assertions
`ifndef SYNTHESIS
  // A testbench that injects unexpected words on purpose clears
  // expect_protocol and watches unexpected_word instead
  bit   expect_protocol = 1'b1;
  logic unexpected_word;

  assign unexpected_word = ((take_header && writer_r != WRITER_IDLE) ||
      (take_verdict && (writer_r == WRITER_IDLE || i_up_word.seq != writer_seq_r)));

  a_expected_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expect_protocol |-> !unexpected_word);

  a_commits_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |=> !commit);

  logic [QUEUE_COUNT_W-1:0] queued_slots;
  logic [QUEUE_COUNT_W-1:0] filling_slots;
  logic [QUEUE_COUNT_W-1:0] reading_slots;

  always_comb begin
    queued_slots  = '0;
    filling_slots = '0;
    reading_slots = '0;
    for (int slot = 0; slot < UP_SLOTS; slot++) begin
      queued_slots += QUEUE_COUNT_W'(slot_state_r[slot] == SLOT_QUEUED);
      filling_slots += QUEUE_COUNT_W'(slot_state_r[slot] == SLOT_FILLING);
      reading_slots += QUEUE_COUNT_W'(slot_state_r[slot] == SLOT_READING);
    end
  end

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_up_ready);

  a_queue_matches_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queued_slots == count_r);

  a_one_writer_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      filling_slots == QUEUE_COUNT_W'(writer_r == WRITER_FILLING));

  a_writer_slot_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writer_r == WRITER_FILLING |-> slot_state_r[writer_slot_r] == SLOT_FILLING);

  a_one_reading_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reading_slots == QUEUE_COUNT_W'(read_active_r));

  a_reading_slot_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_active_r |-> slot_state_r[read_slot_r] == SLOT_READING);

  a_head_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r != '0 |-> slot_state_r[head_slot] == SLOT_QUEUED);

  a_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= QUEUE_COUNT_W'(UP_SLOTS));

  a_allocate_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      allocate |-> slot_state_r[free_slot] == SLOT_FREE);

  a_full_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_event |-> !any_free);

  a_readouts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_readout |=> !i_readout [* (FRAME_TICKS - 1)]);

  // Only a frame committed in the cycle before can reach a readout start out
  // of the window
  a_purge_caught_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(i_rst_n) && i_readout && head_out |-> count_r == QUEUE_COUNT_W'(1) && $past(
      commit
  ));

  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_write && ram_read |-> writer_slot_r != read_slot_r);
`endif

endmodule
