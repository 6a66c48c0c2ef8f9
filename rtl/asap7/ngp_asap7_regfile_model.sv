// Behavioural model of a 1R1W ASAP7 fakeregfile macro

module ngp_asap7_regfile_model #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_wr_clk,
    input  logic                     i_wr_enable,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic [        WIDTH-1:0] i_wr_mask,
    input  logic                     i_rd_clk,
    input  logic                     i_rd_enable,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write port
  always_ff @(posedge i_wr_clk) begin
    if ($isunknown(i_wr_enable) || (i_wr_enable && $isunknown(i_wr_addr))) begin
      mem_r <= '{default: 'x};
    end else if (i_wr_enable) begin
      mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    end
  end

  // Read port
  // A read of the word written on the same edge returns the old word. The
  // output is unknown after a cycle without a read.
  always_ff @(posedge i_rd_clk) begin
    if (i_rd_enable && !$isunknown(i_rd_addr)) begin
      rdata_r <= mem_r[i_rd_addr];
    end else begin
      rdata_r <= 'x;
    end
  end

  assign o_rd_data = rdata_r;

  // Assertions
  // Simulation from random or unknown state can start with an edge at time
  // zero on inputs that are not driven yet, so the checks start at the
  // second edge.
  bit [1:0] wr_edges_r;

  initial wr_edges_r = '0;

  always @(posedge i_wr_clk) begin
    wr_edges_r <= {wr_edges_r[0], 1'b1};
  end

  bit [1:0] rd_edges_r;

  initial rd_edges_r = '0;

  always @(posedge i_rd_clk) begin
    rd_edges_r <= {rd_edges_r[0], 1'b1};
  end

  a_write_enable_known :
  assert property (@(posedge i_wr_clk) disable iff (!wr_edges_r[1]) !$isunknown(i_wr_enable));

  a_write_addr_known :
  assert property (@(posedge i_wr_clk) disable iff (!wr_edges_r[1]) i_wr_enable |-> !$isunknown(
      i_wr_addr
  ));

  a_read_enable_known :
  assert property (@(posedge i_rd_clk) disable iff (!rd_edges_r[1]) !$isunknown(i_rd_enable));

  a_read_addr_known :
  assert property (@(posedge i_rd_clk) disable iff (!rd_edges_r[1]) i_rd_enable |-> !$isunknown(
      i_rd_addr
  ));

endmodule
