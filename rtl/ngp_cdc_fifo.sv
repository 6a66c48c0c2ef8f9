// Asynchronous first-word-fall-through FIFO with gray pointers, emptied on
// both sides by a reset of either. Each side shows the other a stop flag, a
// tag and its echo of the other side's tag, and runs only while both tags are
// echoed and neither flag is up. A reset or any break of that match zeroes
// the side's pointer, raises its flag and makes it ask for the tag one step
// past the echo it sees. An echo only ever steps forward in the tag cycle, so
// a tag left over from before a reset can't move it away from a new one.
// Storage is flops up to 4,096 bits and the two-clock RAM wrapper above that,
// with the head word in the RAM's read register as in ngp_fifo.

module ngp_cdc_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH_LOG2 = 4
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_flush,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data,
    output logic             o_rd_flush
);

  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int PTR_WIDTH = DEPTH_LOG2 + 1;
  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_BITS_MAX;

  // A pointer takes one stage more than a flag. A reset zeroes the pointer
  // in the same cycle as it raises the stop flag, so the other side sees the
  // flag no later than any mix of old and new pointer bits, even with the
  // flag taken a cycle late, and stops reading the pointer in that cycle.
  localparam int FLAG_STAGES = 2;
  localparam int PTR_STAGES = FLAG_STAGES + 1;
  localparam int TAG_WIDTH = 3;

  // After its own reset a side waits until its flag and tag synchronizers
  // hold only what the other side showed since. Before it runs it sees the
  // match long enough that the other side's pointer it reads is no older
  // than the other side's last stop.
  localparam int FLUSH_CYCLES = FLAG_STAGES;
  localparam int SETTLE_CYCLES = PTR_STAGES - FLAG_STAGES + 1;

  // Both sides run again within this many cycles of each clock after the
  // last reset of either side, for clock ratios from 1:2 to 2:1
  localparam int RESTART_CYCLES = 32;

  typedef logic [PTR_WIDTH-1:0] ptr_t;
  typedef logic [DEPTH_LOG2-1:0] addr_t;
  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [2:0] count_t;

  // Restart of one side. The stop flag is up in LINK_FLUSH and LINK_REQUEST.
  typedef enum logic [1:0] {
    LINK_FLUSH,
    LINK_REQUEST,
    LINK_SETTLE,
    LINK_RUN
  } link_e;

  localparam ptr_t GRAY_FULL = ptr_t'(3) << (PTR_WIDTH - 2);

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Tags run through a cycle of six gray codes. Zero, the reset value, is
  // outside the cycle and leads into it, so an echo never takes a reset tag.
  function automatic tag_t tag_next(tag_t tag);
    case (tag)
      3'b000:  return 3'b001;
      3'b001:  return 3'b011;
      3'b011:  return 3'b010;
      3'b010:  return 3'b110;
      3'b110:  return 3'b111;
      3'b111:  return 3'b101;
      default: return 3'b001;
    endcase
  endfunction

  // Write side
  link_e  wr_link_r;
  link_e  wr_link_nxt;
  count_t wr_count_r;
  count_t wr_count_nxt;
  tag_t   wr_tag_r;
  tag_t   wr_tag_nxt;
  tag_t   wr_echo_r;
  tag_t   wr_echo_nxt;
  tag_t   wr_echo_step;
  logic   wr_echo_lost;
  tag_t   wr_rd_echo_step;
  logic   wr_stop_r;
  logic   wr_match;
  logic   wr_run;
  logic   wr_run_r;
  logic   wr_flush_r;
  logic   wr_full;
  logic   wr_push;
  ptr_t   wr_bin_r;
  ptr_t   wr_bin_nxt;
  ptr_t   wr_gray_r;
  logic   wr_rd_stop;
  tag_t   wr_rd_tag;
  tag_t   wr_rd_tag_past_r;
  tag_t   wr_rd_echo;
  tag_t   wr_rd_echo_past_r;
  logic   wr_rd_tag_stable;
  logic   wr_rd_echo_stable;
  ptr_t   wr_rd_gray;

  // Read side
  link_e  rd_link_r;
  link_e  rd_link_nxt;
  count_t rd_count_r;
  count_t rd_count_nxt;
  tag_t   rd_tag_r;
  tag_t   rd_tag_nxt;
  tag_t   rd_echo_r;
  tag_t   rd_echo_nxt;
  tag_t   rd_echo_step;
  logic   rd_echo_lost;
  tag_t   rd_wr_echo_step;
  logic   rd_stop_r;
  logic   rd_match;
  logic   rd_run;
  logic   rd_run_r;
  logic   rd_flush_r;
  logic   rd_empty;
  logic   rd_advance;
  ptr_t   rd_bin_r;
  ptr_t   rd_bin_nxt;
  ptr_t   rd_gray_r;
  logic   rd_wr_stop;
  tag_t   rd_wr_tag;
  tag_t   rd_wr_tag_past_r;
  tag_t   rd_wr_echo;
  tag_t   rd_wr_echo_past_r;
  logic   rd_wr_tag_stable;
  logic   rd_wr_echo_stable;
  ptr_t   rd_wr_gray;

  // Read side state seen from the write side
  ngp_sync #(
      .WIDTH(1),
      .STAGES(FLAG_STAGES),
      .RESET_VALUE(1'b1)
  ) u_wr_rd_stop_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_stop_r),
      .o_sync (wr_rd_stop)
  );

  ngp_sync #(
      .WIDTH (TAG_WIDTH),
      .STAGES(FLAG_STAGES)
  ) u_wr_rd_req_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_tag_r),
      .o_sync (wr_rd_tag)
  );

  ngp_sync #(
      .WIDTH (TAG_WIDTH),
      .STAGES(FLAG_STAGES)
  ) u_wr_rd_ack_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_echo_r),
      .o_sync (wr_rd_echo)
  );

  ngp_sync #(
      .WIDTH (PTR_WIDTH),
      .STAGES(PTR_STAGES)
  ) u_wr_rd_gray_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_gray_r),
      .o_sync (wr_rd_gray)
  );

  // Write side handshake
  // A tag that jumps at a reset can be taken as a mix of old and new bits
  // for a cycle, so a tag or echo is acted on only once seen twice alike.
  // A side asks again when the echo it sees can no longer reach its tag. An
  // echo one step short of the tag, as after the other side's reset, can
  // still step onto it.
  assign wr_rd_tag_stable = wr_rd_tag == wr_rd_tag_past_r;
  assign wr_rd_echo_stable = wr_rd_echo == wr_rd_echo_past_r;
  assign wr_match = wr_rd_echo == wr_tag_r && wr_rd_tag == wr_echo_r && !wr_rd_stop;
  assign wr_echo_step = tag_next(wr_echo_r);
  assign wr_rd_echo_step = tag_next(wr_rd_echo);
  assign wr_echo_lost = wr_rd_echo_stable && wr_rd_echo != wr_tag_r && wr_rd_echo_step != wr_tag_r;

  always_comb begin
    wr_link_nxt  = wr_link_r;
    wr_count_nxt = '0;
    wr_tag_nxt   = wr_tag_r;
    case (wr_link_r)
      LINK_FLUSH: begin
        wr_count_nxt = wr_count_r;
        if (32'(wr_count_r) < FLUSH_CYCLES) begin
          wr_count_nxt = wr_count_r + 1'b1;
        end else if (wr_rd_echo_stable) begin
          wr_count_nxt = '0;
          wr_tag_nxt   = wr_rd_echo_step;
          wr_link_nxt  = LINK_REQUEST;
        end
      end
      LINK_REQUEST: begin
        if (wr_rd_echo == wr_tag_r && wr_rd_echo_stable) begin
          wr_link_nxt = LINK_SETTLE;
        end else if (wr_echo_lost) begin
          wr_link_nxt = LINK_FLUSH;
        end
      end
      LINK_SETTLE: begin
        if (wr_echo_lost) begin
          wr_link_nxt = LINK_FLUSH;
        end else if (wr_match) begin
          wr_count_nxt = wr_count_r + 1'b1;
          if (32'(wr_count_r) == SETTLE_CYCLES - 1) begin
            wr_link_nxt = LINK_RUN;
          end
        end
      end
      default: begin
        if (!wr_match) begin
          wr_link_nxt = LINK_FLUSH;
        end
      end
    endcase

    // Echo of the read side's tag
    wr_echo_nxt = wr_echo_r;
    if ((wr_link_r == LINK_REQUEST || wr_link_r == LINK_SETTLE) && wr_rd_tag_stable &&
        wr_rd_tag == wr_echo_step) begin
      wr_echo_nxt = wr_rd_tag;
    end
  end

  assign wr_run = wr_link_r == LINK_RUN && wr_match;

  // Write pointer
  assign wr_full = (wr_gray_r ^ wr_rd_gray) == GRAY_FULL;
  assign o_wr_ready = wr_run && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_bin_nxt = wr_run ? wr_bin_r + ptr_t'(wr_push) : '0;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_link_r         <= LINK_FLUSH;
      wr_count_r        <= '0;
      wr_tag_r          <= '0;
      wr_echo_r         <= '0;
      wr_stop_r         <= 1'b1;
      wr_run_r          <= 1'b0;
      wr_flush_r        <= 1'b0;
      wr_bin_r          <= '0;
      wr_gray_r         <= '0;
      wr_rd_tag_past_r  <= '0;
      wr_rd_echo_past_r <= '0;
    end else begin
      wr_link_r         <= wr_link_nxt;
      wr_count_r        <= wr_count_nxt;
      wr_tag_r          <= wr_tag_nxt;
      wr_echo_r         <= wr_echo_nxt;
      wr_stop_r         <= wr_link_nxt == LINK_FLUSH || wr_link_nxt == LINK_REQUEST;
      wr_run_r          <= wr_run;
      wr_flush_r        <= wr_run_r && !wr_run;
      wr_bin_r          <= wr_bin_nxt;
      wr_gray_r         <= bin_to_gray(wr_bin_nxt);
      wr_rd_tag_past_r  <= wr_rd_tag;
      wr_rd_echo_past_r <= wr_rd_echo;
    end
  end

  assign o_wr_flush = wr_flush_r;

  // Write side state seen from the read side
  ngp_sync #(
      .WIDTH(1),
      .STAGES(FLAG_STAGES),
      .RESET_VALUE(1'b1)
  ) u_rd_wr_stop_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_stop_r),
      .o_sync (rd_wr_stop)
  );

  ngp_sync #(
      .WIDTH (TAG_WIDTH),
      .STAGES(FLAG_STAGES)
  ) u_rd_wr_req_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_tag_r),
      .o_sync (rd_wr_tag)
  );

  ngp_sync #(
      .WIDTH (TAG_WIDTH),
      .STAGES(FLAG_STAGES)
  ) u_rd_wr_ack_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_echo_r),
      .o_sync (rd_wr_echo)
  );

  ngp_sync #(
      .WIDTH (PTR_WIDTH),
      .STAGES(PTR_STAGES)
  ) u_rd_wr_gray_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_gray_r),
      .o_sync (rd_wr_gray)
  );

  // Read side handshake
  assign rd_wr_tag_stable = rd_wr_tag == rd_wr_tag_past_r;
  assign rd_wr_echo_stable = rd_wr_echo == rd_wr_echo_past_r;
  assign rd_match = rd_wr_echo == rd_tag_r && rd_wr_tag == rd_echo_r && !rd_wr_stop;
  assign rd_echo_step = tag_next(rd_echo_r);
  assign rd_wr_echo_step = tag_next(rd_wr_echo);
  assign rd_echo_lost = rd_wr_echo_stable && rd_wr_echo != rd_tag_r && rd_wr_echo_step != rd_tag_r;

  always_comb begin
    rd_link_nxt  = rd_link_r;
    rd_count_nxt = '0;
    rd_tag_nxt   = rd_tag_r;
    case (rd_link_r)
      LINK_FLUSH: begin
        rd_count_nxt = rd_count_r;
        if (32'(rd_count_r) < FLUSH_CYCLES) begin
          rd_count_nxt = rd_count_r + 1'b1;
        end else if (rd_wr_echo_stable) begin
          rd_count_nxt = '0;
          rd_tag_nxt   = rd_wr_echo_step;
          rd_link_nxt  = LINK_REQUEST;
        end
      end
      LINK_REQUEST: begin
        if (rd_wr_echo == rd_tag_r && rd_wr_echo_stable) begin
          rd_link_nxt = LINK_SETTLE;
        end else if (rd_echo_lost) begin
          rd_link_nxt = LINK_FLUSH;
        end
      end
      LINK_SETTLE: begin
        if (rd_echo_lost) begin
          rd_link_nxt = LINK_FLUSH;
        end else if (rd_match) begin
          rd_count_nxt = rd_count_r + 1'b1;
          if (32'(rd_count_r) == SETTLE_CYCLES - 1) begin
            rd_link_nxt = LINK_RUN;
          end
        end
      end
      default: begin
        if (!rd_match) begin
          rd_link_nxt = LINK_FLUSH;
        end
      end
    endcase

    // Echo of the write side's tag
    rd_echo_nxt = rd_echo_r;
    if ((rd_link_r == LINK_REQUEST || rd_link_r == LINK_SETTLE) && rd_wr_tag_stable &&
        rd_wr_tag == rd_echo_step) begin
      rd_echo_nxt = rd_wr_tag;
    end
  end

  assign rd_run = rd_link_r == LINK_RUN && rd_match;

  // Read pointer
  assign rd_empty = rd_gray_r == rd_wr_gray;
  assign rd_bin_nxt = rd_run ? rd_bin_r + ptr_t'(rd_advance) : '0;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_link_r         <= LINK_FLUSH;
      rd_count_r        <= '0;
      rd_tag_r          <= '0;
      rd_echo_r         <= '0;
      rd_stop_r         <= 1'b1;
      rd_run_r          <= 1'b0;
      rd_flush_r        <= 1'b0;
      rd_bin_r          <= '0;
      rd_gray_r         <= '0;
      rd_wr_tag_past_r  <= '0;
      rd_wr_echo_past_r <= '0;
    end else begin
      rd_link_r         <= rd_link_nxt;
      rd_count_r        <= rd_count_nxt;
      rd_tag_r          <= rd_tag_nxt;
      rd_echo_r         <= rd_echo_nxt;
      rd_stop_r         <= rd_link_nxt == LINK_FLUSH || rd_link_nxt == LINK_REQUEST;
      rd_run_r          <= rd_run;
      rd_flush_r        <= rd_run_r && !rd_run;
      rd_bin_r          <= rd_bin_nxt;
      rd_gray_r         <= bin_to_gray(rd_bin_nxt);
      rd_wr_tag_past_r  <= rd_wr_tag;
      rd_wr_echo_past_r <= rd_wr_echo;
    end
  end

  assign o_rd_flush = rd_flush_r;

  // Storage
  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_wr_clk) begin
      if (wr_push) begin
        mem_r[addr_t'(wr_bin_r)] <= i_wr_data;
      end
    end

    assign o_rd_valid = rd_run && !rd_empty;
    assign rd_advance = o_rd_valid && i_rd_ready;
    assign o_rd_data  = mem_r[addr_t'(rd_bin_r)];

  end else begin : g_ram

    logic head_valid_r;

    // Head refill
    // The next word is read when the head is empty or being taken. A flush
    // drops the head and any word still coming out of the RAM.
    assign rd_advance = rd_run && !rd_empty && (!head_valid_r || i_rd_ready);
    assign o_rd_valid = rd_run && head_valid_r;

    always_ff @(posedge i_rd_clk) begin
      if (!i_rd_rst_n) begin
        head_valid_r <= 1'b0;
      end else begin
        head_valid_r <= rd_advance || (o_rd_valid && !i_rd_ready);
      end
    end

    ngp_ram_1r1w_dual_clock #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_wr_clk  (i_wr_clk),
        .i_wr_rst_n(i_wr_rst_n),
        .i_we      (wr_push),
        .i_waddr   (addr_t'(wr_bin_r)),
        .i_wdata   (i_wr_data),
        .i_rd_clk  (i_rd_clk),
        .i_rd_rst_n(i_rd_rst_n),
        .i_re      (rd_advance),
        .i_raddr   (addr_t'(rd_bin_r)),
        .o_rdata   (o_rd_data)
    );

  end

  // Assertions
  if (DEPTH_LOG2 < 1) begin : g_depth_check
    $error("ngp_cdc_fifo needs DEPTH_LOG2 of at least 1");
  end

`ifndef SYNTHESIS
  // Simulation may start from random state, so each side's checks start at
  // its first reset.
  bit wr_checks_on_r;
  bit rd_checks_on_r;

  initial wr_checks_on_r = 1'b0;
  initial rd_checks_on_r = 1'b0;

  always @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_checks_on_r <= 1'b1;
    end
  end

  always @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_checks_on_r <= 1'b1;
    end
  end

  logic wr_checks_off;
  logic rd_checks_off;

  assign wr_checks_off = !i_wr_rst_n || !wr_checks_on_r;
  assign rd_checks_off = !i_rd_rst_n || !rd_checks_on_r;

  // Restart record
  // Each side counts its own edges and whether it has run since the last
  // reset of either side, which it learns from the other side's count of
  // reset edges.
  int wr_resets;
  int rd_resets;
  int wr_seen_rd_resets;
  int rd_seen_wr_resets;
  int restart_wr_edges;
  int restart_rd_edges;
  bit restart_wr_ran;
  bit restart_rd_ran;

  initial begin
    wr_resets = 0;
    rd_resets = 0;
    wr_seen_rd_resets = 0;
    rd_seen_wr_resets = 0;
    restart_wr_edges = 0;
    restart_rd_edges = 0;
    restart_wr_ran = 1'b0;
    restart_rd_ran = 1'b0;
  end

  always @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_resets <= wr_resets + 1;
    end
    wr_seen_rd_resets <= rd_resets;
    if (!i_wr_rst_n || rd_resets != wr_seen_rd_resets) begin
      restart_wr_edges <= 0;
      restart_wr_ran   <= 1'b0;
    end else begin
      if (restart_wr_edges < RESTART_CYCLES) begin
        restart_wr_edges <= restart_wr_edges + 1;
      end
      restart_wr_ran <= restart_wr_ran || wr_run;
    end
  end

  always @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_resets <= rd_resets + 1;
    end
    rd_seen_wr_resets <= wr_resets;
    if (!i_rd_rst_n || wr_resets != rd_seen_wr_resets) begin
      restart_rd_edges <= 0;
      restart_rd_ran   <= 1'b0;
    end else begin
      if (restart_rd_edges < RESTART_CYCLES) begin
        restart_rd_edges <= restart_rd_edges + 1;
      end
      restart_rd_ran <= restart_rd_ran || rd_run;
    end
  end

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin = gray;
    for (int shift = 1; shift < PTR_WIDTH; shift++) begin
      bin = bin ^ (gray >> shift);
    end
    return bin;
  endfunction

  // The other side's pointer only moves forward, by at most the depth, while
  // a side runs, because its stop flag comes no later than a jump to zero
  ptr_t wr_rd_gray_past_r;
  ptr_t rd_wr_gray_past_r;
  ptr_t wr_rd_gray_step;
  ptr_t rd_wr_gray_step;

  always @(posedge i_wr_clk) begin
    wr_rd_gray_past_r <= wr_rd_gray;
  end

  always @(posedge i_rd_clk) begin
    rd_wr_gray_past_r <= rd_wr_gray;
  end

  assign wr_rd_gray_step = gray_to_bin(wr_rd_gray) - gray_to_bin(wr_rd_gray_past_r);
  assign rd_wr_gray_step = gray_to_bin(rd_wr_gray) - gray_to_bin(rd_wr_gray_past_r);

  a_wr_rd_gray_forward :
  assert property (@(posedge i_wr_clk) disable iff (wr_checks_off)
                   wr_run && wr_run_r |-> 32'(wr_rd_gray_step) <= DEPTH);

  a_rd_wr_gray_forward :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off)
                   rd_run && rd_run_r |-> 32'(rd_wr_gray_step) <= DEPTH);

  a_wr_no_overflow :
  assert property (@(posedge i_wr_clk) disable iff (wr_checks_off)
                   i_wr_valid && o_wr_ready |-> (wr_gray_r ^ wr_rd_gray) != GRAY_FULL);

  a_rd_no_underflow :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off) rd_advance |-> !rd_empty);

  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (wr_checks_off) wr_run |=> $countones(
      wr_gray_r ^ $past(wr_gray_r)
  ) <= 1);

  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off) rd_run |=> $countones(
      rd_gray_r ^ $past(rd_gray_r)
  ) <= 1);

  a_wr_tag_held :
  assert property (@(posedge i_wr_clk) disable iff (wr_checks_off)
                   wr_link_r != LINK_FLUSH |=> $stable(
      wr_tag_r
  ));

  a_rd_tag_held :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off)
                   rd_link_r != LINK_FLUSH |=> $stable(
      rd_tag_r
  ));

  a_wr_echo_forward :
  assert property (@(posedge i_wr_clk) disable iff (wr_checks_off)
                   wr_echo_nxt != wr_echo_r |-> wr_echo_nxt == wr_echo_step);

  a_rd_echo_forward :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off)
                   rd_echo_nxt != rd_echo_r |-> rd_echo_nxt == rd_echo_step);

  a_wr_stop_until_run :
  assert property (@(posedge i_wr_clk) disable iff (wr_checks_off) wr_run |-> !wr_stop_r);

  a_rd_stop_until_run :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off) rd_run |-> !rd_stop_r);

  a_wr_zero_when_stopped :
  assert property (@(posedge i_wr_clk) disable iff (wr_checks_off) !wr_run |=> wr_gray_r == '0);

  a_rd_zero_when_stopped :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off) !rd_run |=> rd_gray_r == '0);

  a_wr_flush_pulse :
  assert property (@(posedge i_wr_clk) disable iff (wr_checks_off) o_wr_flush |=> !o_wr_flush);

  a_rd_flush_pulse :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off) o_rd_flush |=> !o_rd_flush);

  a_rd_head_held :
  assert property (@(posedge i_rd_clk) disable iff (rd_checks_off)
                   o_rd_valid && !i_rd_ready && rd_run |=> !rd_run ||
                   (o_rd_valid && $stable(
      o_rd_data
  )));

  a_wr_idle_in_reset :
  assert property (@(posedge i_wr_clk) !i_wr_rst_n |=> !o_wr_ready && !o_wr_flush);

  a_rd_idle_in_reset :
  assert property (@(posedge i_rd_clk) !i_rd_rst_n |=> !o_rd_valid && !o_rd_flush);

  // The bound holds once each side has seen the other's last reset. A write
  // clock that stopped before a read reset leaves an old count standing.
  a_restart_bound :
  assert property (@(posedge i_rd_clk) disable iff (!wr_checks_on_r || !rd_checks_on_r)
                   restart_wr_edges == RESTART_CYCLES && restart_rd_edges == RESTART_CYCLES &&
                   wr_resets == rd_seen_wr_resets && rd_resets == wr_seen_rd_resets |->
                   restart_wr_ran && restart_rd_ran);

  // Tag cycle
  // Every step from zero around the cycle changes one bit and never returns
  // to zero, and six steps close the cycle.
  initial begin
    tag_t code;
    code = tag_next('0);
    for (int step = 0; step < 6; step++) begin
      a_tag_step_one_bit : assert ($countones(code ^ tag_next(code)) == 1 && tag_next(code) != '0);
      code = tag_next(code);
    end
    a_tag_cycle_closed : assert (code == tag_next('0));
  end
`endif

endmodule
