// Concurrent twins of the aligner proofs, bound into every upstream buffer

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
