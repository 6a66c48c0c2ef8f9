// Single-port RAM wrapper. Arrays of up to 4,096 bits are flops. Larger ones
// are tiled from the ASAP7 fakeram7 macro that takes the least area, with
// tiles side by side for width and stacked for depth. The macros drive
// unknown data after a write or an idle cycle, so the last read word is kept
// in a hold register and the output switches to it one cycle after a read.

module ngp_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_BITS_MAX;

  // Macro table
  typedef enum int {
    FAKERAM7_256X256,
    FAKERAM7_2048X39,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_128X64,
    FAKERAM7_64X256,
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X28,
    MACRO_COUNT
  } macro_e;

  localparam int MACRO_DEPTH[MACRO_COUNT] = '{256, 2048, 256, 256, 128, 64, 64, 64, 64};
  localparam int MACRO_WIDTH[MACRO_COUNT] = '{256, 39, 32, 34, 64, 256, 21, 25, 28};

  // Outline areas from the LEF sizes, in units of 0.001 um2
  localparam longint MACRO_AREA[MACRO_COUNT] = '{
      2793000,
      3386978,
      351120,
      375060,
      361152,
      1556100,
      61712,
      78660,
      87780
  };

  function automatic macro_e smallest_tiling();
    macro_e best = FAKERAM7_256X256;
    longint best_area = 0;
    for (int macro = 0; macro < MACRO_COUNT; macro++) begin
      int rows = (DEPTH + MACRO_DEPTH[macro] - 1) / MACRO_DEPTH[macro];
      int cols = (WIDTH + MACRO_WIDTH[macro] - 1) / MACRO_WIDTH[macro];
      longint area = longint'(rows) * longint'(cols) * MACRO_AREA[macro];
      if (macro == 0 || area < best_area) begin
        best = macro_e'(macro);
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam macro_e MACRO = smallest_tiling();

  logic enable;

  // The enable is held low in reset, because the logic that drives it is
  // known only from the first edge that samples the reset
  assign enable = i_en && i_rst_n;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (enable) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    localparam int TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_WIDTH = COLS * TILE_WIDTH;
    localparam int ROW_SELECT_WIDTH = ROWS > 1 ? ADDR_WIDTH - TILE_ADDR_WIDTH : 1;
    localparam int ROW_SLOTS = 2 ** ROW_SELECT_WIDTH;

    logic [ TILE_ADDR_WIDTH-1:0] tile_addr;
    logic [ROW_SELECT_WIDTH-1:0] row_select;
    logic [       ROW_WIDTH-1:0] row_wdata;
    logic [       ROW_WIDTH-1:0] row_rdata   [ROW_SLOTS];
    logic                        read_r;
    logic [ROW_SELECT_WIDTH-1:0] read_row_r;
    logic [           WIDTH-1:0] macro_rdata;
    logic [           WIDTH-1:0] hold_r;

    // Address split
    assign tile_addr = TILE_ADDR_WIDTH'(i_addr);
    assign row_wdata = ROW_WIDTH'(i_wdata);

    if (ROWS > 1) begin : g_row_select
      assign row_select = i_addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : g_single_row
      assign row_select = '0;
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_enable;

      assign tile_enable = enable && row_select == ROW_SELECT_WIDTH'(row);

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          FAKERAM7_256X256: begin : g_tile
            fakeram7_256x256 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
            );
          end
          FAKERAM7_2048X39: begin : g_tile
            fakeram7_2048x39 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
            );
          end
          FAKERAM7_256X32: begin : g_tile
            fakeram7_256x32 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
            );
          end
          FAKERAM7_256X34: begin : g_tile
            fakeram7_256x34 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
            );
          end
          FAKERAM7_128X64: begin : g_tile
            fakeram7_128x64 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
            );
          end
          FAKERAM7_64X256: begin : g_tile
            fakeram7_64x256 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
            );
          end
          FAKERAM7_64X21: begin : g_tile
            fakeram7_64x21 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
            );
          end
          FAKERAM7_64X25: begin : g_tile
            fakeram7_64x25 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
            );
          end
          default:
          begin : g_tile
            fakeram7_64x28 u_macro (
                .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .addr_in(tile_addr),
                .we_in  (i_we),
                .wd_in  (row_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .clk    (i_clk),
                .ce_in  (tile_enable)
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
    // The row of a read is kept with it, because the address may change in
    // the cycle its data comes out.
    always_ff @(posedge i_clk) begin
      read_r <= enable && !i_we;
      if (enable && !i_we) begin
        read_row_r <= row_select;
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
  // second edge.
  bit [1:0] edges_r;

  initial edges_r = '0;

  always @(posedge i_clk) begin
    edges_r <= {edges_r[0], 1'b1};
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!edges_r[1]) !$isunknown(
      enable
  ) && (enable -> !$isunknown(
      i_we
  )));

  a_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!edges_r[1]) enable |-> 32'(i_addr) < DEPTH);
`endif

endmodule
