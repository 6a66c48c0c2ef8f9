// One-write one-read RAM wrapper with a clock for each port. Arrays of up to
// 4,096 bits are flops. Larger ones are tiled from the ASAP7 fakeregfile
// macro that takes the least area. The macros drive unknown data after a
// cycle without a read, so the last read word is kept in a hold register and
// the output switches to it one read cycle after a read.

module ngp_ram_1r1w_dual_clock
  import ngp_regfile_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_wr_clk,
    input  logic                     i_wr_rst_n,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_rd_clk,
    input  logic                     i_rd_rst_n,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_BITS_MAX;

  localparam regfile_e MACRO = regfile_tiling(DEPTH, WIDTH);

  logic write_enable;
  logic read_enable;

  // Each enable is held low in its own side's reset, because the logic that
  // drives it is known only from the first edge that samples the reset
  assign write_enable = i_we && i_wr_rst_n;
  assign read_enable  = i_re && i_rd_rst_n;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_wr_clk) begin
      if (write_enable) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_rd_clk) begin
      if (read_enable) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    localparam int TILE_DEPTH = REGFILE_DEPTH[MACRO];
    localparam int TILE_WIDTH = REGFILE_WIDTH[MACRO];
    localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_WIDTH = COLS * TILE_WIDTH;
    localparam int ROW_SELECT_WIDTH = ROWS > 1 ? ADDR_WIDTH - TILE_ADDR_WIDTH : 1;
    localparam int ROW_SLOTS = 2 ** ROW_SELECT_WIDTH;

    logic [ TILE_ADDR_WIDTH-1:0] tile_waddr;
    logic [ TILE_ADDR_WIDTH-1:0] tile_raddr;
    logic [ROW_SELECT_WIDTH-1:0] write_row;
    logic [ROW_SELECT_WIDTH-1:0] read_row;
    logic [       ROW_WIDTH-1:0] row_wdata;
    logic [       ROW_WIDTH-1:0] row_rdata   [ROW_SLOTS];
    logic                        read_r;
    logic [ROW_SELECT_WIDTH-1:0] read_row_r;
    logic [           WIDTH-1:0] macro_rdata;
    logic [           WIDTH-1:0] hold_r;

    // Address split
    assign tile_waddr = TILE_ADDR_WIDTH'(i_waddr);
    assign tile_raddr = TILE_ADDR_WIDTH'(i_raddr);
    assign row_wdata  = ROW_WIDTH'(i_wdata);

    if (ROWS > 1) begin : g_row_select
      assign write_row = i_waddr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
      assign read_row  = i_raddr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_write;
      logic tile_read;

      assign tile_write = write_enable && write_row == ROW_SELECT_WIDTH'(row);
      assign tile_read  = read_enable && read_row == ROW_SELECT_WIDTH'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          FAKEREGFILE_128X64: begin : g_tile
            fakeregfile_128x64 u_macro (
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .raddr_in (tile_raddr),
                .ren_in   (tile_read),
                .wdata_in (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .waddr_in (tile_waddr),
                .wen_in   (tile_write),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_rd_clk),
                .wclk     (i_wr_clk)
            );
          end
          FAKEREGFILE_64X64: begin : g_tile
            fakeregfile_64x64 u_macro (
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .raddr_in (tile_raddr),
                .ren_in   (tile_read),
                .wdata_in (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .waddr_in (tile_waddr),
                .wen_in   (tile_write),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_rd_clk),
                .wclk     (i_wr_clk)
            );
          end
          default:
          begin : g_tile
            fakeregfile_32x46 u_macro (
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .raddr_in (tile_raddr),
                .ren_in   (tile_read),
                .wdata_in (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .waddr_in (tile_waddr),
                .wen_in   (tile_write),
                .wmask_in ({TILE_WIDTH{1'b1}}),
                .rclk     (i_rd_clk),
                .wclk     (i_wr_clk)
            );
          end
        endcase
      end
    end

    // Rows past the last tile read as zero
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_empty_row
      assign row_rdata[row] = '0;
    end

    // Read select and hold
    always_ff @(posedge i_rd_clk) begin
      read_r <= read_enable;
      if (read_enable) begin
        read_row_r <= read_row;
      end
      if (read_r) begin
        hold_r <= macro_rdata;
      end
    end

    assign macro_rdata = WIDTH'(row_rdata[read_row_r]);
    assign o_rdata = read_r ? macro_rdata : hold_r;

  end

  // Assertions
`ifndef SYNTHESIS
  // Simulation from random or unknown state can start with an edge at time
  // zero on inputs that are not driven yet, so the checks start at the
  // second edge of each clock.
  bit [1:0] wr_edges_r;
  bit [1:0] rd_edges_r;

  initial wr_edges_r = '0;
  initial rd_edges_r = '0;

  always @(posedge i_wr_clk) begin
    wr_edges_r <= {wr_edges_r[0], 1'b1};
  end

  always @(posedge i_rd_clk) begin
    rd_edges_r <= {rd_edges_r[0], 1'b1};
  end

  a_write_known :
  assert property (@(posedge i_wr_clk) disable iff (!wr_edges_r[1]) !$isunknown(write_enable));

  a_read_known :
  assert property (@(posedge i_rd_clk) disable iff (!rd_edges_r[1]) !$isunknown(read_enable));

  a_write_addr_in_range :
  assert property (@(posedge i_wr_clk) disable iff (!wr_edges_r[1]) write_enable |-> 32'(i_waddr) < DEPTH);

  a_read_addr_in_range :
  assert property (@(posedge i_rd_clk) disable iff (!rd_edges_r[1]) read_enable |-> 32'(i_raddr) < DEPTH);
`endif

endmodule
