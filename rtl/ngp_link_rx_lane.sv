// One receive lane: decode, drop IDLE words and queue the rest in a lane FIFO.
//
// Words are decoded as they arrive, so the FIFO holds each word with its ALIGN
// flag. The FIFO keeps its words in a 1R1W RAM and refills a three-word head
// queue in flops ahead of the pops, so the search sees registered heads and
// can pop one word every cycle. A skip drops the head and every data word
// behind it in one cycle: we keep one ALIGN mark per RAM entry, find the first
// one after the head, move the read pointer there and refill the queue. A word
// that arrives while the FIFO holds RX_LANE_DEPTH words after this cycle's pop
// is an overflow, and the receiver then flushes every lane, this word
// included. A lane that writes nothing for QUIET_LIMIT cycles flushes itself,
// so a dark lane keeps no stale words until the sequence numbers wrap around
// to them.
module ngp_link_rx_lane
  import ngp_pkg::*;
#(
    parameter int LANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Lane words
    input logic                   i_valid,
    input logic                   i_ctrl,
    input logic [LANE_WORD_W-1:0] i_data,

    // Head for the search
    output logic                   o_head_valid,
    output logic                   o_head_align,
    output logic [            7:0] o_head_seq,
    output logic [LANE_WORD_W-1:0] o_head_data,
    input  logic                   i_pop,
    input  logic                   i_skip,

    output logic o_overflow,
    input  logic i_flush
);

  localparam int QUEUE_DEPTH = 3;
  localparam int QUIET_LIMIT = 256;
  localparam int QUIET_W = $clog2(QUIET_LIMIT);
  localparam int ADDR_W = $clog2(RX_LANE_DEPTH);
  localparam int OCCUPANCY_W = $clog2(RX_LANE_DEPTH + 1);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int ENTRY_W = LANE_WORD_W + 1;
  localparam logic [7:0] LANE_INDEX = 8'(LANE);

  typedef struct packed {
    logic align;
    logic [LANE_WORD_W-1:0] data;
  } entry_t;

  typedef logic [ADDR_W-1:0] addr_t;

  // Input and decode
  logic                       in_valid_r;
  logic                       in_ctrl_r;
  logic   [  LANE_WORD_W-1:0] in_data_r;
  logic                       control_clear;
  logic                       is_idle;
  logic                       is_align;
  logic                       write_r;
  entry_t                     write_entry_r;

  // Lane FIFO
  logic                       full;
  logic                       overflow;
  logic                       push;
  logic   [  OCCUPANCY_W-1:0] count_r;
  addr_t                      write_addr_r;
  addr_t                      read_addr_r;
  logic   [  OCCUPANCY_W-1:0] ram_count_r;
  logic                       ram_read;
  logic                       landing_r;
  entry_t                     ram_rdata;
  entry_t [  QUEUE_DEPTH-1:0] queue_r;
  logic   [QUEUE_COUNT_W-1:0] queue_count_r;
  logic   [QUEUE_COUNT_W-1:0] queue_kept;
  logic                       pop;
  logic                       skip;
  logic                       flush;
  addr_t                      head_addr_r;
  addr_t                      after_head;
  logic   [RX_LANE_DEPTH-1:0] align_mark_r;
  logic   [RX_LANE_DEPTH-1:0] upper_live;
  logic   [RX_LANE_DEPTH-1:0] lower_live;
  logic   [RX_LANE_DEPTH-1:0] upper_marks;
  logic   [RX_LANE_DEPTH-1:0] lower_marks;
  addr_t                      upper_first;
  addr_t                      lower_first;
  logic                       next_align_found;
  addr_t                      next_align_addr;
  addr_t                      skip_addr;
  logic   [  OCCUPANCY_W-1:0] skip_count;
  logic   [      QUIET_W-1:0] quiet_r;
  logic                       dark;

  // Input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    in_ctrl_r <= i_ctrl;
    in_data_r <= i_data;
  end

  // Control words. An ALIGN word must carry this lane's index and the
  // inverted sequence number, and any other control word is data.
  assign control_clear = in_data_r[LANE_WORD_W-1:32] == '0;
  assign is_idle = in_ctrl_r && control_clear && in_data_r[31:0] == 32'(LINK_IDLE_CODE);
  assign is_align = in_ctrl_r && control_clear && in_data_r[7:0] == LINK_ALIGN_CODE &&
      in_data_r[15:8] == LANE_INDEX && in_data_r[31:24] == ~in_data_r[23:16];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= in_valid_r && !is_idle && i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    write_entry_r.align <= is_align;
    write_entry_r.data  <= in_data_r;
  end

  // Occupancy counts every word from the RAM to the head queue
  assign full = count_r == OCCUPANCY_W'(RX_LANE_DEPTH);
  assign overflow = write_r && full && !pop;
  assign push = write_r && (!full || pop);
  assign pop = i_pop && o_head_valid;
  assign skip = pop && i_skip;

  // Quiet lane. A working lane writes an ALIGN word at least every 64
  // cycles, and one that lost an ALIGN within 128.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || write_r || !i_enable) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 1'b1;
    end
  end

  assign dark  = quiet_r == '1 && !write_r;
  assign flush = i_flush || dark;

  // ALIGN marks, one per RAM entry
  always_ff @(posedge i_clk) begin
    if (push) begin
      align_mark_r[write_addr_r] <= write_entry_r.align;
    end
  end

  // Next ALIGN word after the head. The words behind the head run from
  // after_head up to the write pointer, wrapping at most once, so the marks
  // are split at after_head and the upper part searched first.
  assign after_head = head_addr_r + 1'b1;

  always_comb begin
    for (int entry = 0; entry < RX_LANE_DEPTH; entry++) begin
      upper_live[entry] = ADDR_W'(entry) >= after_head &&
          (ADDR_W'(entry) < write_addr_r || write_addr_r < after_head);
      lower_live[entry] = ADDR_W'(entry) < write_addr_r && write_addr_r < after_head;
    end
  end

  assign upper_marks = align_mark_r & upper_live;
  assign lower_marks = align_mark_r & lower_live;
  assign next_align_found = |{upper_marks, lower_marks};

  // Both halves are encoded side by side, each by a tree of two-way picks, to
  // keep the skip off a 128-bit carry chain
  function automatic addr_t first_set(logic [RX_LANE_DEPTH-1:0] marks);
    logic  [RX_LANE_DEPTH-1:0] found;
    addr_t [RX_LANE_DEPTH-1:0] index;
    for (int entry = 0; entry < RX_LANE_DEPTH; entry++) begin
      found[entry] = marks[entry];
      index[entry] = ADDR_W'(entry);
    end
    for (int step = 1; step < RX_LANE_DEPTH; step *= 2) begin
      for (int entry = 0; entry < RX_LANE_DEPTH; entry += 2 * step) begin
        if (!found[entry]) begin
          found[entry] = found[entry+step];
          index[entry] = index[entry+step];
        end
      end
    end
    return index[0];
  endfunction

  assign upper_first = first_set(upper_marks);
  assign lower_first = first_set(lower_marks);
  assign next_align_addr = |upper_marks ? upper_first : lower_first;

  // Where a skip leaves the head, and how many words stay
  assign skip_addr  = next_align_found ? next_align_addr : write_addr_r;
  assign skip_count = OCCUPANCY_W'(ADDR_W'(write_addr_r - skip_addr));

  // Pointers and counts. A skip drops the queue and the word in flight, and
  // every word it keeps is in the RAM again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || !i_enable) begin
      count_r <= '0;
      write_addr_r <= '0;
      read_addr_r <= '0;
      head_addr_r <= '0;
      ram_count_r <= '0;
      landing_r <= 1'b0;
    end else begin
      if (push) begin
        write_addr_r <= write_addr_r + 1'b1;
      end
      if (skip) begin
        count_r <= skip_count + OCCUPANCY_W'(push);
        ram_count_r <= skip_count + OCCUPANCY_W'(push);
        landing_r <= 1'b0;
        read_addr_r <= skip_addr;
        head_addr_r <= skip_addr;
      end else begin
        count_r <= count_r + OCCUPANCY_W'(push) - OCCUPANCY_W'(pop);
        ram_count_r <= ram_count_r + OCCUPANCY_W'(push) - OCCUPANCY_W'(ram_read);
        landing_r <= ram_read;
        if (ram_read) begin
          read_addr_r <= read_addr_r + 1'b1;
        end
        if (pop) begin
          head_addr_r <= head_addr_r + 1'b1;
        end
      end
    end
  end

  // Refill from registered counts only, which keeps the pop out of the RAM
  // read path. The queue has room for the word in flight and two more.
  assign ram_read = ram_count_r != '0 && 32'(queue_count_r) + 32'(landing_r) < QUEUE_DEPTH;

  ngp_ram_1r1w #(
      .DEPTH(RX_LANE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_words (
      .i_clk     (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_we      (push),
      .i_waddr   (write_addr_r),
      .i_wdata   (write_entry_r),
      .i_rd_rst_n(i_rst_n),
      .i_re      (ram_read),
      .i_raddr   (read_addr_r),
      .o_rdata   (ram_rdata)
  );

  // Head queue, the head always in entry 0
  assign queue_kept = queue_count_r - QUEUE_COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || !i_enable || skip) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_kept + QUEUE_COUNT_W'(landing_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (landing_r && QUEUE_COUNT_W'(entry) == queue_kept) begin
        queue_r[entry] <= ram_rdata;
      end else if (pop && entry < QUEUE_DEPTH - 1) begin
        queue_r[entry] <= queue_r[entry+1];
      end
    end
  end

  assign o_head_valid = queue_count_r != '0;
  assign o_head_align = queue_r[0].align;
  assign o_head_seq   = queue_r[0].data[23:16];
  assign o_head_data  = queue_r[0].data;
  assign o_overflow   = overflow;

  // Assertions
`ifndef SYNTHESIS
  // Simulation may start from random state, so the checks start at the first
  // reset
  bit checks_on_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  logic checks_off;

  assign checks_off = !i_rst_n || !checks_on_r;

  a_count_sum :
  assert property (@(posedge i_clk) disable iff (checks_off)
      32'(count_r) == 32'(ram_count_r) + 32'(landing_r) + 32'(queue_count_r));

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (checks_off) 32'(count_r) <= RX_LANE_DEPTH);

  a_queue_bounded :
  assert property (@(posedge i_clk) disable iff (checks_off)
      32'(queue_count_r) + 32'(landing_r) <= QUEUE_DEPTH);

  a_pop_with_head :
  assert property (@(posedge i_clk) disable iff (checks_off) i_pop |-> o_head_valid);

  a_no_write_same_entry :
  assert property (@(posedge i_clk) disable iff (checks_off)
      push && ram_read |-> write_addr_r != read_addr_r);

  a_overflow_only_full :
  assert property (@(posedge i_clk) disable iff (checks_off) o_overflow |-> full && write_r && !pop);

  a_flushed_on_overflow :
  assert property (@(posedge i_clk) disable iff (checks_off) o_overflow |-> i_flush);

  a_empty_when_disabled :
  assert property (@(posedge i_clk) disable iff (checks_off) !i_enable |=> count_r == '0);
`endif

endmodule
