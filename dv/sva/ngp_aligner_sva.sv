// Concurrent twins of the aligner proofs, bound into every upstream buffer
// and every aligner

module ngp_upstream_buffer_sva
  import ngp_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               allocate,
    input logic                               commit,
    input logic                               release_slot,
    input logic                               pop,
    input logic                               readout_match,
    input logic                               read_done,
    input logic                               ram_write,
    input logic                               ram_read,
    input logic [$clog2(UP_SLOTS)-1:0]        free_slot,
    input logic [$clog2(UP_SLOTS)-1:0]        writer_slot,
    input logic [$clog2(UP_SLOTS)-1:0]        head_slot,
    input logic [$clog2(UP_SLOTS)-1:0]        read_slot,
    input logic [$clog2(UP_SLOTS*(PAYLOAD_COLUMNS+1))-1:0] write_addr,
    input logic [$clog2(UP_SLOTS*(PAYLOAD_COLUMNS+1))-1:0] read_addr,
    input logic                               writer_filling,
    input logic                               read_active,
    input logic [$clog2(UP_SLOTS+1)-1:0]      queue_count
);

  localparam int SLOT_COLUMNS = PAYLOAD_COLUMNS + 1;
  localparam int SLOT_W = $clog2(UP_SLOTS);
  localparam int ADDR_W = $clog2(UP_SLOTS * SLOT_COLUMNS);

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_WRITER,
    OWNER_QUEUE,
    OWNER_READER
  } owner_e;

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

  logic [3:0] writer_slots;
  logic [3:0] queue_slots;
  logic [3:0] reader_slots;
  logic       one_step;

  always_comb begin
    writer_slots = '0;
    queue_slots  = '0;
    reader_slots = '0;
    one_step = 1'b1;
    for (int slot = 0; slot < UP_SLOTS; slot++) begin
      writer_slots += 4'(owner_r[slot] == OWNER_WRITER);
      queue_slots += 4'(owner_r[slot] == OWNER_QUEUE);
      reader_slots += 4'(owner_r[slot] == OWNER_READER);
      if (3'(allocate && free_slot == SLOT_W'(slot)) + 3'(commit && writer_slot == SLOT_W'(slot)) +
          3'(release_slot && writer_slot == SLOT_W'(slot)) + 3'(pop && head_slot == SLOT_W'(slot)) +
          3'(read_done && read_slot == SLOT_W'(slot)) > 3'd1) begin
        one_step = 1'b0;
      end
    end
  end

  function automatic logic in_slot(logic [ADDR_W-1:0] addr, logic [SLOT_W-1:0] slot);
    return addr >= ADDR_W'(slot) * ADDR_W'(SLOT_COLUMNS) &&
        addr < ADDR_W'(slot) * ADDR_W'(SLOT_COLUMNS) + ADDR_W'(SLOT_COLUMNS);
  endfunction

  // Slot steps
  a_allocate_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      allocate |-> owner_r[free_slot] == OWNER_NONE);

  a_commit_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> owner_r[writer_slot] == OWNER_WRITER);

  a_release_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_slot |-> owner_r[writer_slot] == OWNER_WRITER);

  a_pop_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pop |-> owner_r[head_slot] == OWNER_QUEUE);

  a_done_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_done |-> owner_r[read_slot] == OWNER_READER);

  // One step per slot and cycle, one frame per owner
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_step);

  a_owners_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      writer_slots == 4'(writer_filling) && reader_slots == 4'(read_active) &&
      queue_slots == 4'(queue_count));

  // RAM access inside the owner's slot
  a_write_own_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_write |-> owner_r[writer_slot] == OWNER_WRITER && in_slot(write_addr, writer_slot));

  a_read_own_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_read |-> owner_r[read_slot] == OWNER_READER && in_slot(read_addr, read_slot));

endmodule

bind ngp_upstream_buffer ngp_upstream_buffer_sva u_upstream_buffer_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .allocate      (allocate),
    .commit        (commit),
    .release_slot  (release_slot),
    .pop           (pop),
    .readout_match (readout_match),
    .read_done     (read_done),
    .ram_write     (ram_write),
    .ram_read      (ram_read),
    .free_slot     (free_slot),
    .writer_slot   (writer_slot_r),
    .head_slot     (head_slot),
    .read_slot     (read_slot_r),
    .write_addr    (write_addr_r),
    .read_addr     (ram_read_addr),
    .writer_filling(writer_r == 2'd1),
    .read_active   (read_active_r),
    .queue_count   (count_r)
);

module ngp_aligner_sva
  import ngp_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_up_valid,
    input up_word_t                    i_up_word,
    input logic                        allocate,
    input logic [$clog2(UP_SLOTS)-1:0] free_slot,
    input logic [$clog2(UP_SLOTS)-1:0] read_slot,
    input logic                        add_match,
    input tag_t                        add_tag,
    input logic                        i_readout,
    input logic                        i_running,
    input width_e                      i_width,
    input tag_t                        skew_tag,
    input tag_t                        o_row_tag,
    input logic                        o_frame_out
);

  localparam int SLOT_W = $clog2(UP_SLOTS);
  localparam int FRAME_W = TICK_W - 6;

  // Stamp, mode and input width of each slot, taken from the header word it
  // was given
  logic [UP_SLOTS-1:0][TICK_W-1:0] stamp_r;
  logic [UP_SLOTS-1:0][MODE_W-1:0] mode_r;
  logic [UP_SLOTS-1:0]             width_r;

  always_ff @(posedge i_clk) begin
    if (allocate) begin
      stamp_r[free_slot] <= i_up_word.data[TICK_W-1:0];
      mode_r[free_slot]  <= i_up_word.data[TICK_W+:MODE_W];
      width_r[free_slot] <= i_up_word.data[77];
    end
  end

  // Rows of the output since the last break in valid, run and tick
  logic [6:0]          rows_r;
  logic [TICK_W-1:0]   last_tick_r;
  logic                emitted_r;
  logic [FRAME_W-1:0]  emitted_frame_r;
  logic                row_continues;

  assign row_continues = o_row_tag.valid && o_row_tag.run && rows_r != '0 &&
      o_row_tag.tick == last_tick_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r <= '0;
      emitted_r <= 1'b0;
    end else begin
      if (!(o_row_tag.valid && o_row_tag.run)) begin
        rows_r <= '0;
      end else if (!row_continues) begin
        rows_r <= 7'd1;
      end else if (rows_r != '1) begin
        rows_r <= rows_r + 1'b1;
      end
      // A timebase load can move the ticks back, and it always stops the
      // datapath for a cycle, so the order is kept within a run only
      if (o_frame_out && i_running) begin
        emitted_r <= 1'b1;
        emitted_frame_r <= o_row_tag.tick[TICK_W-1:6];
      end else if (!i_running) begin
        emitted_r <= 1'b0;
      end
    end
    last_tick_r <= o_row_tag.tick;
  end

  // Sums of one frame tick only. The read slot moves on with the next
  // readout start, a cycle before the last row of the frame reaches the add,
  // so later rows are checked against the stamp taken at the first.
  logic [FRAME_W-1:0] added_frame_r;

  always_ff @(posedge i_clk) begin
    if (add_match && add_tag.tick[5:0] == 6'd0) begin
      added_frame_r <= stamp_r[read_slot][TICK_W-1:6];
    end
  end

  a_add_first_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_match && add_tag.run && add_tag.tick[5:0] == 6'd0 |->
      stamp_r[read_slot] == add_tag.tick && mode_r[read_slot] == add_tag.mode &&
      width_r[read_slot] == i_width);

  a_add_same_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      add_match && add_tag.run && add_tag.tick[5:0] != 6'd0 |->
      added_frame_r == add_tag.tick[TICK_W-1:6]);

  // Each frame out once, in order, after all its rows
  a_frame_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_out |-> o_row_tag.tick[5:0] == 6'd63 && row_continues && rows_r >= 7'd63);

  a_frame_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frame_out && emitted_r |-> o_row_tag.tick[TICK_W-1:6] > emitted_frame_r);

  // A frame whose 64 rows leave the skew buffer one after another with run,
  // while the aligner runs until its last row is added, goes out five cycles
  // after that row
  logic [6:0]        skew_rows_r;
  logic [TICK_W-1:0] skew_tick_r;
  logic              skew_good;
  logic              skew_follows;
  logic              frame_due;

  assign skew_good = skew_tag.valid && skew_tag.run && i_running;
  assign skew_follows = skew_rows_r != '0 && skew_tag.tick == skew_tick_r + 1'b1;
  assign frame_due = skew_good && skew_follows && skew_tag.tick[5:0] == 6'd63 &&
      skew_rows_r >= 7'd63;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skew_rows_r <= '0;
    end else if (!skew_good) begin
      skew_rows_r <= '0;
    end else if (!skew_follows) begin
      skew_rows_r <= 7'd1;
    end else if (skew_rows_r != '1) begin
      skew_rows_r <= skew_rows_r + 1'b1;
    end
    skew_tick_r <= skew_tag.tick;
  end

  a_frame_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_due ##1 i_running [* 4] |=> o_frame_out && o_row_tag.tick == $past(skew_tag.tick, 5));

  a_readouts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_readout |=> !i_readout [* (FRAME_TICKS - 1)]);

  // Nothing is read out in the stop cycle or later
  a_readout_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_readout |-> i_running);

endmodule

bind ngp_aligner ngp_aligner_sva u_aligner_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_up_valid (i_up_valid),
    .i_up_word  (i_up_word),
    .allocate   (u_upstream.allocate),
    .free_slot  (u_upstream.free_slot),
    .read_slot  (u_upstream.read_slot_r),
    .add_match  (add_match),
    .add_tag    (add_tag),
    .i_readout  (readout),
    .i_running  (i_running),
    .i_width    (i_width),
    .skew_tag   (skew_tag),
    .o_row_tag  (o_row_tag),
    .o_frame_out(o_frame_out)
);
