// Behavioural model of a single-port ASAP7 fakeram7 macro

module ngp_asap7_sram_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_enable,
    input  logic                     i_write,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // The output is unknown after a write or an idle cycle, so a wrapper that
  // expects the macro to hold its read data shows up in simulation. An
  // unknown enable may have written, so it leaves the addressed word unknown
  // unless the write input is known low.
  always_ff @(posedge i_clk) begin
    if ($isunknown(i_enable)) begin
      if (i_write !== 1'b0 && $isunknown(i_addr)) begin
        mem_r <= '{default: 'x};
      end else if (i_write !== 1'b0) begin
        mem_r[i_addr] <= 'x;
      end
      rdata_r <= 'x;
    end else if (i_enable) begin
      if ($isunknown({i_write, i_addr})) begin
        mem_r   <= '{default: 'x};
        rdata_r <= 'x;
      end else if (i_write) begin
        mem_r[i_addr] <= i_wdata;
        rdata_r       <= 'x;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end else begin
      rdata_r <= 'x;
    end
  end

  assign o_rdata = rdata_r;

  // Assertions
  // Simulation from random or unknown state can start with an edge at time
  // zero on inputs that are not driven yet, so the checks start at the
  // second edge.
  bit [1:0] edges_r;

  initial edges_r = '0;

  always @(posedge i_clk) begin
    edges_r <= {edges_r[0], 1'b1};
  end

  a_enable_known :
  assert property (@(posedge i_clk) disable iff (!edges_r[1]) !$isunknown(i_enable));

  a_access_known :
  assert property (@(posedge i_clk) disable iff (!edges_r[1]) i_enable |-> !$isunknown(
      {i_write, i_addr}
  ));

endmodule
