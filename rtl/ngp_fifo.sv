// Synchronous first-word-fall-through FIFO. Up to 4,096 bits are kept in
// flops and the head is read straight from the array. Larger FIFOs keep their
// entries in ngp_ram_1r1w, and the head is the word in the RAM's read
// register. We read the next word in the cycle the head is taken, so the
// output still moves every cycle.

module ngp_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_wr_valid,
    output logic                       o_wr_ready,
    input  logic [          WIDTH-1:0] i_wr_data,
    output logic                       o_rd_valid,
    input  logic                       i_rd_ready,
    output logic [          WIDTH-1:0] o_rd_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_RAM = DEPTH * WIDTH > FLOP_BITS_MAX && DEPTH > 2;

  // The head word of a RAM FIFO sits outside the array
  localparam int STORE_DEPTH = USE_RAM ? DEPTH - 1 : DEPTH;
  localparam int PTR_WIDTH = $clog2(STORE_DEPTH);
  localparam logic [PTR_WIDTH-1:0] PTR_LAST = PTR_WIDTH'(STORE_DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] COUNT_FULL = COUNT_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic                   wr_ready_r;
  logic [  PTR_WIDTH-1:0] wr_ptr_r;
  logic [  PTR_WIDTH-1:0] rd_ptr_r;
  logic                   rd_advance;

  // Occupancy
  assign push = i_wr_valid && wr_ready_r;
  assign pop = i_rd_ready && o_rd_valid;
  assign count_nxt = count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      wr_ready_r <= 1'b0;
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
    end else begin
      count_r    <= count_nxt;
      wr_ready_r <= count_nxt != COUNT_FULL;
      if (push) begin
        wr_ptr_r <= wr_ptr_r == PTR_LAST ? '0 : wr_ptr_r + 1'b1;
      end
      if (rd_advance) begin
        rd_ptr_r <= rd_ptr_r == PTR_LAST ? '0 : rd_ptr_r + 1'b1;
      end
    end
  end

  assign o_wr_ready = wr_ready_r;
  assign o_count = count_r;

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem_r      [STORE_DEPTH];
    logic             rd_valid_r;

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_valid_r <= 1'b0;
      end else begin
        rd_valid_r <= count_nxt != '0;
      end
    end

    assign rd_advance = pop;
    assign o_rd_valid = rd_valid_r;
    assign o_rd_data  = mem_r[rd_ptr_r];

  end else begin : g_ram

    localparam int RAM_COUNT_WIDTH = $clog2(STORE_DEPTH + 1);

    logic [RAM_COUNT_WIDTH-1:0] ram_count_r;
    logic                       head_valid_r;
    logic                       ram_read;

    // Refill the head when it is empty or being taken
    assign ram_read = ram_count_r != '0 && (!head_valid_r || i_rd_ready);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_count_r  <= '0;
        head_valid_r <= 1'b0;
      end else begin
        ram_count_r  <= ram_count_r + RAM_COUNT_WIDTH'(push) - RAM_COUNT_WIDTH'(ram_read);
        head_valid_r <= ram_read || (head_valid_r && !i_rd_ready);
      end
    end

    ngp_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .i_clk     (i_clk),
        .i_wr_rst_n(i_rst_n),
        .i_we      (push),
        .i_waddr   (wr_ptr_r),
        .i_wdata   (i_wr_data),
        .i_rd_rst_n(i_rst_n),
        .i_re      (ram_read),
        .i_raddr   (rd_ptr_r),
        .o_rdata   (o_rd_data)
    );

    assign rd_advance = ram_read;
    assign o_rd_valid = head_valid_r;


  end

  // Assertions
`ifndef SYNTHESIS
  // Simulation may start from random state, so the checks start at the first
  // reset.
  bit checks_on_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  logic checks_off;

  assign checks_off = !i_rst_n || !checks_on_r;

  if (USE_RAM) begin : g_ram_checks
    a_ram_count :
    assert property (@(posedge i_clk) disable iff (checks_off)
                     count_r == COUNT_WIDTH'(g_ram.ram_count_r) + COUNT_WIDTH'(g_ram.head_valid_r));

    a_no_same_word :
    assert property (@(posedge i_clk) disable iff (checks_off)
                     !(push && g_ram.ram_read && wr_ptr_r == rd_ptr_r));
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (checks_off) push |-> count_r != COUNT_FULL);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (checks_off) pop |-> count_r != '0);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (checks_off) 32'(count_r) <= DEPTH);

  a_ready_matches_count :
  assert property (@(posedge i_clk) disable iff (checks_off) $past(
      i_rst_n
  ) |-> o_wr_ready == (count_r != COUNT_FULL));

  // A one-cycle reset from a register is over before disable iff looks at
  // it, so the antecedent samples the reset as well
  a_head_held :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   i_rst_n && o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd_data
  ));

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_wr_ready && !o_rd_valid && o_count == '0);
`endif

endmodule
