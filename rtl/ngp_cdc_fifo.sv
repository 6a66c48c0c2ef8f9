// Asynchronous first-word-fall-through FIFO with gray pointers, emptied on
// both sides by a reset of either. A reset zeroes that side's pointer and
// raises its stop flag in the same cycle, and the other side stops and zeroes
// its own pointer when it sees the flag. The reset side drops the flag only
// after a four-phase request and acknowledge with the other side. Storage is
// flops up to 4,096 bits and the two-clock RAM wrapper above that, with the
// head word in the RAM's read register as in ngp_fifo.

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
  // flag no later than any mix of old and new pointer bits, and stops
  // reading the pointer in that cycle.
  localparam int FLAG_STAGES = 2;
  localparam int PTR_STAGES = FLAG_STAGES + 1;

  typedef logic [PTR_WIDTH-1:0] ptr_t;
  typedef logic [DEPTH_LOG2-1:0] addr_t;

  // Flush handshake of one side. The stop flag is up in every state but
  // LINK_RUN, and the request only in LINK_REQUEST.
  typedef enum logic [1:0] {
    LINK_WAIT,
    LINK_REQUEST,
    LINK_RELEASE,
    LINK_RUN
  } link_e;

  localparam ptr_t GRAY_FULL = ptr_t'(3) << (PTR_WIDTH - 2);

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  // Write side
  link_e wr_link_r;
  link_e wr_link_nxt;
  logic  wr_stop_r;
  logic  wr_req_r;
  logic  wr_ack_r;
  logic  wr_ack_nxt;
  logic  wr_run;
  logic  wr_run_r;
  logic  wr_flush_r;
  logic  wr_full;
  logic  wr_push;
  ptr_t  wr_bin_r;
  ptr_t  wr_bin_nxt;
  ptr_t  wr_gray_r;
  logic  wr_rd_stop;
  logic  wr_rd_req;
  logic  wr_rd_ack;
  ptr_t  wr_rd_gray;

  // Read side
  link_e rd_link_r;
  link_e rd_link_nxt;
  logic  rd_stop_r;
  logic  rd_req_r;
  logic  rd_ack_r;
  logic  rd_ack_nxt;
  logic  rd_run;
  logic  rd_run_r;
  logic  rd_flush_r;
  logic  rd_empty;
  logic  rd_advance;
  ptr_t  rd_bin_r;
  ptr_t  rd_bin_nxt;
  ptr_t  rd_gray_r;
  logic  rd_wr_stop;
  logic  rd_wr_req;
  logic  rd_wr_ack;
  ptr_t  rd_wr_gray;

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
      .WIDTH(1),
      .STAGES(FLAG_STAGES),
      .RESET_VALUE(1'b0)
  ) u_wr_rd_req_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_req_r),
      .o_sync (wr_rd_req)
  );

  ngp_sync #(
      .WIDTH(1),
      .STAGES(FLAG_STAGES),
      .RESET_VALUE(1'b1)
  ) u_wr_rd_ack_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_ack_r),
      .o_sync (wr_rd_ack)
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
  // We request only after the read side's acknowledge is seen low, and its
  // synchronizer resets high, so a left-over acknowledge is never taken as
  // the answer to this request, even just after our own reset.
  always_comb begin
    wr_link_nxt = wr_link_r;
    case (wr_link_r)
      LINK_WAIT: begin
        if (!wr_rd_ack) begin
          wr_link_nxt = LINK_REQUEST;
        end
      end
      LINK_REQUEST: begin
        if (wr_rd_ack && wr_rd_gray == '0) begin
          wr_link_nxt = LINK_RELEASE;
        end
      end
      LINK_RELEASE: begin
        if (!wr_rd_ack) begin
          wr_link_nxt = LINK_RUN;
        end
      end
      default: begin
      end
    endcase

    // Answer to a read side request
    wr_ack_nxt = wr_ack_r;
    if (wr_rd_req) begin
      wr_ack_nxt = 1'b1;
    end else if (wr_rd_gray == '0) begin
      wr_ack_nxt = 1'b0;
    end
  end

  assign wr_run = wr_link_r == LINK_RUN && !wr_rd_stop && !wr_rd_req && !wr_ack_r;

  // Write pointer
  assign wr_full = (wr_gray_r ^ wr_rd_gray) == GRAY_FULL;
  assign o_wr_ready = wr_run && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_bin_nxt = wr_run ? wr_bin_r + ptr_t'(wr_push) : '0;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_link_r  <= LINK_WAIT;
      wr_stop_r  <= 1'b1;
      wr_req_r   <= 1'b0;
      wr_ack_r   <= 1'b0;
      wr_run_r   <= 1'b0;
      wr_flush_r <= 1'b0;
      wr_bin_r   <= '0;
      wr_gray_r  <= '0;
    end else begin
      wr_link_r  <= wr_link_nxt;
      wr_stop_r  <= wr_link_nxt != LINK_RUN;
      wr_req_r   <= wr_link_nxt == LINK_REQUEST;
      wr_ack_r   <= wr_ack_nxt;
      wr_run_r   <= wr_run;
      wr_flush_r <= wr_run_r && !wr_run;
      wr_bin_r   <= wr_bin_nxt;
      wr_gray_r  <= bin_to_gray(wr_bin_nxt);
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
      .WIDTH(1),
      .STAGES(FLAG_STAGES),
      .RESET_VALUE(1'b0)
  ) u_rd_wr_req_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_req_r),
      .o_sync (rd_wr_req)
  );

  ngp_sync #(
      .WIDTH(1),
      .STAGES(FLAG_STAGES),
      .RESET_VALUE(1'b1)
  ) u_rd_wr_ack_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_ack_r),
      .o_sync (rd_wr_ack)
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
  always_comb begin
    rd_link_nxt = rd_link_r;
    case (rd_link_r)
      LINK_WAIT: begin
        if (!rd_wr_ack) begin
          rd_link_nxt = LINK_REQUEST;
        end
      end
      LINK_REQUEST: begin
        if (rd_wr_ack && rd_wr_gray == '0) begin
          rd_link_nxt = LINK_RELEASE;
        end
      end
      LINK_RELEASE: begin
        if (!rd_wr_ack) begin
          rd_link_nxt = LINK_RUN;
        end
      end
      default: begin
      end
    endcase

    // Answer to a write side request
    rd_ack_nxt = rd_ack_r;
    if (rd_wr_req) begin
      rd_ack_nxt = 1'b1;
    end else if (rd_wr_gray == '0) begin
      rd_ack_nxt = 1'b0;
    end
  end

  assign rd_run = rd_link_r == LINK_RUN && !rd_wr_stop && !rd_wr_req && !rd_ack_r;

  // Read pointer
  assign rd_empty = rd_gray_r == rd_wr_gray;
  assign rd_bin_nxt = rd_run ? rd_bin_r + ptr_t'(rd_advance) : '0;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_link_r  <= LINK_WAIT;
      rd_stop_r  <= 1'b1;
      rd_req_r   <= 1'b0;
      rd_ack_r   <= 1'b0;
      rd_run_r   <= 1'b0;
      rd_flush_r <= 1'b0;
      rd_bin_r   <= '0;
      rd_gray_r  <= '0;
    end else begin
      rd_link_r  <= rd_link_nxt;
      rd_stop_r  <= rd_link_nxt != LINK_RUN;
      rd_req_r   <= rd_link_nxt == LINK_REQUEST;
      rd_ack_r   <= rd_ack_nxt;
      rd_run_r   <= rd_run;
      rd_flush_r <= rd_run_r && !rd_run;
      rd_bin_r   <= rd_bin_nxt;
      rd_gray_r  <= bin_to_gray(rd_bin_nxt);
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
`endif

endmodule
