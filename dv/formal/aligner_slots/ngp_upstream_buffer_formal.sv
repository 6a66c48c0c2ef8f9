// Proof harness of the upstream buffer. Words, flushes and the readout
// schedule are free, and a shadow owner per slot follows the buffer's own
// allocate, commit, release, dequeue and readout-end strobes. With
// STAMP_PROOF defined it also checks the stamp, mode and input width of
// every match.

module ngp_upstream_buffer_formal
  import ngp_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_up_valid,
    input up_word_t              i_up_word,
    input logic                  i_up_flush,
    input logic                  i_base_valid,
    input logic [TICK_W-1:0]     i_base_tick,
    input logic                  i_readout,
    input logic [MODE_W-1:0]     i_readout_mode,
    input width_e                i_readout_width
);

  localparam int SLOT_COLUMNS = PAYLOAD_COLUMNS + 1;
  localparam int SLOT_W = $clog2(UP_SLOTS);
  localparam int ADDR_W = $clog2(UP_SLOTS * SLOT_COLUMNS);
  localparam int GAP_W = $clog2(FRAME_TICKS);

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_WRITER,
    OWNER_QUEUE,
    OWNER_READER
  } owner_e;

  logic                                        up_ready;
  logic                                        match;
  row_t                                        row;
  logic        [         4:0]                  chips;
  logic                                        upstream_missing;
  logic                                        input_missing;
  logic        [NUM_BEAM-1:0][COUNT_SUM_W-1:0] count_sum;
  logic                                        event_match;
  logic                                        event_mode;
  logic                                        event_stale;
  logic                                        event_full;
  logic                                        stale_status;

  ngp_upstream_buffer u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_up_valid        (i_up_valid),
      .i_up_word         (i_up_word),
      .i_up_flush        (i_up_flush),
      .o_up_ready        (up_ready),
      .i_base_valid      (i_base_valid),
      .i_base_tick       (i_base_tick),
      .i_readout         (i_readout),
      .i_readout_mode    (i_readout_mode),
      .i_readout_width   (i_readout_width),
      .o_match           (match),
      .o_row             (row),
      .o_chips           (chips),
      .o_upstream_missing(upstream_missing),
      .o_input_missing   (input_missing),
      .o_count_sum       (count_sum),
      .o_event_match     (event_match),
      .o_event_mode      (event_mode),
      .o_event_stale     (event_stale),
      .o_event_full      (event_full),
      .o_stale_status    (stale_status)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Readout starts are a frame apart, as the aligner's row stages give them
  logic             readout_seen_r;
  logic [GAP_W-1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readout_seen_r <= 1'b0;
      gap_r <= '0;
    end else if (i_readout) begin
      readout_seen_r <= 1'b1;
      gap_r <= '0;
    end else if (gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && readout_seen_r && gap_r != '1) begin
      assume (!i_readout);
    end
  end

  // Buffer strobes
  logic                  allocate;
  logic                  commit;
  logic                  release_slot;
  logic                  pop;
  logic                  readout_match;
  logic                  read_done;
  logic                  ram_write;
  logic                  ram_read;
  logic [SLOT_W-1:0]     free_slot;
  logic [SLOT_W-1:0]     writer_slot;
  logic [SLOT_W-1:0]     head_slot;
  logic [SLOT_W-1:0]     read_slot;
  logic [ADDR_W-1:0]     write_addr;
  logic [ADDR_W-1:0]     read_addr;

  assign allocate = u_dut.allocate;
  assign commit = u_dut.commit;
  assign release_slot = u_dut.release_slot;
  assign pop = u_dut.pop;
  assign readout_match = u_dut.readout_match;
  assign read_done = u_dut.read_done;
  assign ram_write = u_dut.ram_write;
  assign ram_read = u_dut.ram_read;
  assign free_slot = u_dut.free_slot;
  assign writer_slot = u_dut.writer_slot_r;
  assign head_slot = u_dut.head_slot;
  assign read_slot = u_dut.read_slot_r;
  assign write_addr = u_dut.write_addr_r;
  assign read_addr = u_dut.ram_read_addr;

  // Shadow owners
  owner_e [UP_SLOTS-1:0] owner_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < UP_SLOTS; slot++) begin
        owner_r[slot] <= OWNER_NONE;
      end
    end else begin
      for (int slot = 0; slot < UP_SLOTS; slot++) begin
        if (allocate && free_slot == SLOT_W'(slot)) begin
          owner_r[slot] <= OWNER_WRITER;
        end
        if (commit && writer_slot == SLOT_W'(slot)) begin
          owner_r[slot] <= OWNER_QUEUE;
        end
        if (release_slot && writer_slot == SLOT_W'(slot)) begin
          owner_r[slot] <= OWNER_NONE;
        end
        if (pop && head_slot == SLOT_W'(slot)) begin
          owner_r[slot] <= readout_match ? OWNER_READER : OWNER_NONE;
        end
        if (read_done && read_slot == SLOT_W'(slot)) begin
          owner_r[slot] <= OWNER_NONE;
        end
      end
    end
  end

  // Slots in each owner's hands
  logic [3:0] writer_slots;
  logic [3:0] queue_slots;
  logic [3:0] reader_slots;
  logic [2:0] events [UP_SLOTS];

  always_comb begin
    writer_slots = '0;
    queue_slots  = '0;
    reader_slots = '0;
    for (int slot = 0; slot < UP_SLOTS; slot++) begin
      writer_slots += 4'(owner_r[slot] == OWNER_WRITER);
      queue_slots += 4'(owner_r[slot] == OWNER_QUEUE);
      reader_slots += 4'(owner_r[slot] == OWNER_READER);
      events[slot] = 3'(allocate && free_slot == SLOT_W'(slot)) +
          3'(commit && writer_slot == SLOT_W'(slot)) +
          3'(release_slot && writer_slot == SLOT_W'(slot)) +
          3'(pop && head_slot == SLOT_W'(slot)) +
          3'(read_done && read_slot == SLOT_W'(slot));
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      // Each step takes a slot from the owner it names
      a_allocate_free : assert (!allocate || owner_r[free_slot] == OWNER_NONE);
      a_commit_written : assert (!commit || owner_r[writer_slot] == OWNER_WRITER);
      a_release_written : assert (!release_slot || owner_r[writer_slot] == OWNER_WRITER);
      a_pop_queued : assert (!pop || owner_r[head_slot] == OWNER_QUEUE);
      a_done_read : assert (!read_done || owner_r[read_slot] == OWNER_READER);

      // One owner change per slot and cycle, and one frame per owner
      for (int slot = 0; slot < UP_SLOTS; slot++) begin
        assert (events[slot] <= 3'd1);
      end
      a_one_writer : assert (writer_slots == 4'(u_dut.writer_r == 2'd1));
      a_one_reader : assert (reader_slots == 4'(u_dut.read_active_r));
      a_queue_count : assert (queue_slots == 4'(u_dut.count_r));
      a_head_queued : assert (u_dut.count_r == '0 || owner_r[head_slot] == OWNER_QUEUE);

      // The frame RAM is written and read only inside the owner's slot
      a_write_own_slot : assert (!ram_write || (owner_r[writer_slot] == OWNER_WRITER &&
          write_addr >= ADDR_W'(writer_slot) * ADDR_W'(SLOT_COLUMNS) &&
          write_addr < ADDR_W'(writer_slot) * ADDR_W'(SLOT_COLUMNS) + ADDR_W'(SLOT_COLUMNS)));
      a_read_own_slot : assert (!ram_read || (owner_r[read_slot] == OWNER_READER &&
          read_addr >= ADDR_W'(read_slot) * ADDR_W'(SLOT_COLUMNS) &&
          read_addr < ADDR_W'(read_slot) * ADDR_W'(SLOT_COLUMNS) + ADDR_W'(SLOT_COLUMNS)));
    end
  end

  // Helpers for the induction: the shadow agrees with the slot states, the
  // writer and reader addresses follow their counters, and the queue holds
  // exactly the queued slots, each once
  logic [ADDR_W-1:0] read_offset;
  logic [SLOT_W-1:0] entry_slot [UP_SLOTS];
  logic              entry_live [UP_SLOTS];

  always_comb begin
    read_offset = ADDR_W'(3 * (u_dut.read_count_r / 4)) +
        ADDR_W'(u_dut.read_count_r[1:0] == 2'd3 ? 2'd3 : u_dut.read_count_r[1:0]);
    for (int entry = 0; entry < UP_SLOTS; entry++) begin
      entry_slot[entry] = u_dut.queue_r[(32'(u_dut.head_ptr_r) + entry) % UP_SLOTS];
      entry_live[entry] = entry < 32'(u_dut.count_r);
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      for (int slot = 0; slot < UP_SLOTS; slot++) begin
        assert (2'(owner_r[slot]) == 2'(u_dut.slot_state_r[slot]));
      end
      h_writer_state : assert (u_dut.writer_r != 2'd3);
      h_pointers : assert (u_dut.head_ptr_r < SLOT_W'(UP_SLOTS) &&
          u_dut.tail_ptr_r < SLOT_W'(UP_SLOTS) && u_dut.count_r <= 3'(UP_SLOTS) &&
          32'(u_dut.tail_ptr_r) == (32'(u_dut.head_ptr_r) + 32'(u_dut.count_r)) % UP_SLOTS);
      h_write_addr : assert (u_dut.writer_r != 2'd1 || (writer_slot < SLOT_W'(UP_SLOTS) &&
          owner_r[writer_slot] == OWNER_WRITER &&
          u_dut.column_r <= 6'(PAYLOAD_COLUMNS) &&
          (!u_dut.trailer_seen_r || u_dut.column_r == 6'(PAYLOAD_COLUMNS)) &&
          write_addr == ADDR_W'(writer_slot) * ADDR_W'(SLOT_COLUMNS) +
          ADDR_W'(u_dut.column_r) + ADDR_W'(u_dut.trailer_seen_r)));
      h_read_addr : assert (!u_dut.read_active_r || (read_slot < SLOT_W'(UP_SLOTS) &&
          owner_r[read_slot] == OWNER_READER &&
          u_dut.read_base_r == ADDR_W'(read_slot) * ADDR_W'(SLOT_COLUMNS) &&
          u_dut.read_column_r == u_dut.read_base_r + read_offset &&
          u_dut.read_count_r == gap_r && readout_seen_r));
      for (int entry = 0; entry < UP_SLOTS; entry++) begin
        assert (!entry_live[entry] || (entry_slot[entry] < SLOT_W'(UP_SLOTS) &&
            owner_r[entry_slot[entry]] == OWNER_QUEUE));
        for (int other = 0; other < UP_SLOTS; other++) begin
          assert (!(entry_live[entry] && entry_live[other] && entry != other) ||
              entry_slot[entry] != entry_slot[other]);
        end
      end
    end
  end

`ifdef STAMP_PROOF
  // The aligner takes the base tick from the skew buffer's output and starts
  // a readout when that row reaches the readout stage two cycles later
  logic [1:0]             base_valid_r;
  logic [1:0][TICK_W-1:0] base_tick_r;

  always_ff @(posedge i_clk) begin
    base_valid_r <= {base_valid_r[0], i_base_valid};
    base_tick_r  <= {base_tick_r[0], i_base_tick};
  end

  always_comb begin
    if (i_rst_n && i_readout) begin
      assume (started_r && base_valid_r[1] && base_tick_r[1][5:0] == 6'd0);
    end
  end

  // Stamp, mode and width of each slot, as the header word gave them
  link_header_t                      header;
  logic [UP_SLOTS-1:0][TICK_W-1:0]   stamp_r;
  logic [UP_SLOTS-1:0][MODE_W-1:0]   mode_r;
  width_e [UP_SLOTS-1:0]             width_r;
  logic [TICK_W-1:0]                 read_stamp_r;

  assign header = link_header_t'(i_up_word.data);

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      stamp_r[free_slot] <= header.stamp;
      mode_r[free_slot]  <= header.mode;
      width_r[free_slot] <= header.width;
    end
    if (readout_match) begin
      read_stamp_r <= stamp_r[head_slot];
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      a_match_stamp : assert (!readout_match || (stamp_r[head_slot] == base_tick_r[1] &&
          mode_r[head_slot] == i_readout_mode && width_r[head_slot] == i_readout_width));
      a_read_stamp_kept : assert (!u_dut.read_active_r || stamp_r[read_slot] == read_stamp_r);
      for (int slot = 0; slot < UP_SLOTS; slot++) begin
        assert (owner_r[slot] == OWNER_NONE ||
            (u_dut.stamp_r[slot] == stamp_r[slot] && u_dut.mode_r[slot] == mode_r[slot] &&
            u_dut.width_r[slot] == width_r[slot]));
      end
    end
  end
`endif

endmodule
