// Testbench top for the RAM, FIFO and synchronizer wrappers

module ngp_tb_wrappers (
    input logic i_clk,
    input logic i_rst_n,

    // Synchronizer
    input  logic [2:0] i_sync_async,
    output logic [2:0] o_sync_sync,

    // Flop FIFO, 5 x 16
    input  logic        i_fifo_small_wr_valid,
    output logic        o_fifo_small_wr_ready,
    input  logic [15:0] i_fifo_small_wr_data,
    output logic        o_fifo_small_rd_valid,
    input  logic        i_fifo_small_rd_ready,
    output logic [15:0] o_fifo_small_rd_data,
    output logic [ 2:0] o_fifo_small_count,

    // RAM FIFO, 64 x 512
    input  logic         i_fifo_ram_wr_valid,
    output logic         o_fifo_ram_wr_ready,
    input  logic [511:0] i_fifo_ram_wr_data,
    output logic         o_fifo_ram_rd_valid,
    input  logic         i_fifo_ram_rd_ready,
    output logic [511:0] o_fifo_ram_rd_data,
    output logic [  6:0] o_fifo_ram_count,

    // Single-port RAM, 512 x 32 in two stacked tiles
    input  logic        i_ram_stack_en,
    input  logic        i_ram_stack_we,
    input  logic [ 8:0] i_ram_stack_addr,
    input  logic [31:0] i_ram_stack_wdata,
    output logic [31:0] o_ram_stack_rdata,

    // Single-port RAM, 600 x 36 with a part-filled last row of tiles
    input  logic        i_ram_tiles_en,
    input  logic        i_ram_tiles_we,
    input  logic [ 9:0] i_ram_tiles_addr,
    input  logic [35:0] i_ram_tiles_wdata,
    output logic [35:0] o_ram_tiles_rdata,

    // Single-port RAM in flops, 64 x 16
    input  logic        i_ram_flops_en,
    input  logic        i_ram_flops_we,
    input  logic [ 5:0] i_ram_flops_addr,
    input  logic [15:0] i_ram_flops_wdata,
    output logic [15:0] o_ram_flops_rdata,

    // 1R1W RAM, 160 x 40 in stacked tiles
    input  logic        i_rf_tiles_we,
    input  logic [ 7:0] i_rf_tiles_waddr,
    input  logic [39:0] i_rf_tiles_wdata,
    input  logic        i_rf_tiles_re,
    input  logic [ 7:0] i_rf_tiles_raddr,
    output logic [39:0] o_rf_tiles_rdata,

    // 1R1W RAM in flops, 48 x 24
    input  logic        i_rf_flops_we,
    input  logic [ 5:0] i_rf_flops_waddr,
    input  logic [23:0] i_rf_flops_wdata,
    input  logic        i_rf_flops_re,
    input  logic [ 5:0] i_rf_flops_raddr,
    output logic [23:0] o_rf_flops_rdata,

    // Clock domain crossings
    input logic i_wr_clk,
    input logic i_rd_clk,

    // Flop CDC FIFO, 16 x 32
    input  logic        i_cdc_small_wr_rst_n,
    input  logic        i_cdc_small_wr_valid,
    output logic        o_cdc_small_wr_ready,
    input  logic [31:0] i_cdc_small_wr_data,
    output logic        o_cdc_small_wr_flush,
    input  logic        i_cdc_small_rd_rst_n,
    output logic        o_cdc_small_rd_valid,
    input  logic        i_cdc_small_rd_ready,
    output logic [31:0] o_cdc_small_rd_data,
    output logic        o_cdc_small_rd_flush,

    // RAM CDC FIFO, 256 x 40
    input  logic        i_cdc_ram_wr_rst_n,
    input  logic        i_cdc_ram_wr_valid,
    output logic        o_cdc_ram_wr_ready,
    input  logic [39:0] i_cdc_ram_wr_data,
    output logic        o_cdc_ram_wr_flush,
    input  logic        i_cdc_ram_rd_rst_n,
    output logic        o_cdc_ram_rd_valid,
    input  logic        i_cdc_ram_rd_ready,
    output logic [39:0] o_cdc_ram_rd_data,
    output logic        o_cdc_ram_rd_flush
);

  ngp_sync #(
      .WIDTH(3),
      .STAGES(3),
      .RESET_VALUE(3'b101)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_sync_async),
      .o_sync (o_sync_sync)
  );

  ngp_fifo #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_fifo_small (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_fifo_small_wr_valid),
      .o_wr_ready(o_fifo_small_wr_ready),
      .i_wr_data (i_fifo_small_wr_data),
      .o_rd_valid(o_fifo_small_rd_valid),
      .i_rd_ready(i_fifo_small_rd_ready),
      .o_rd_data (o_fifo_small_rd_data),
      .o_count   (o_fifo_small_count)
  );

  ngp_fifo #(
      .WIDTH(512),
      .DEPTH(64)
  ) u_fifo_ram (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(i_fifo_ram_wr_valid),
      .o_wr_ready(o_fifo_ram_wr_ready),
      .i_wr_data (i_fifo_ram_wr_data),
      .o_rd_valid(o_fifo_ram_rd_valid),
      .i_rd_ready(i_fifo_ram_rd_ready),
      .o_rd_data (o_fifo_ram_rd_data),
      .o_count   (o_fifo_ram_count)
  );

  ngp_ram_1rw #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_ram_stack (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_ram_stack_en),
      .i_we   (i_ram_stack_we),
      .i_addr (i_ram_stack_addr),
      .i_wdata(i_ram_stack_wdata),
      .o_rdata(o_ram_stack_rdata)
  );

  ngp_ram_1rw #(
      .DEPTH(600),
      .WIDTH(36)
  ) u_ram_tiles (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_ram_tiles_en),
      .i_we   (i_ram_tiles_we),
      .i_addr (i_ram_tiles_addr),
      .i_wdata(i_ram_tiles_wdata),
      .o_rdata(o_ram_tiles_rdata)
  );

  ngp_ram_1rw #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_ram_flops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_ram_flops_en),
      .i_we   (i_ram_flops_we),
      .i_addr (i_ram_flops_addr),
      .i_wdata(i_ram_flops_wdata),
      .o_rdata(o_ram_flops_rdata)
  );

  ngp_ram_1r1w #(
      .DEPTH(160),
      .WIDTH(40)
  ) u_rf_tiles (
      .i_clk     (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_we      (i_rf_tiles_we),
      .i_waddr   (i_rf_tiles_waddr),
      .i_wdata   (i_rf_tiles_wdata),
      .i_rd_rst_n(i_rst_n),
      .i_re      (i_rf_tiles_re),
      .i_raddr   (i_rf_tiles_raddr),
      .o_rdata   (o_rf_tiles_rdata)
  );

  ngp_ram_1r1w #(
      .DEPTH(48),
      .WIDTH(24)
  ) u_rf_flops (
      .i_clk     (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_we      (i_rf_flops_we),
      .i_waddr   (i_rf_flops_waddr),
      .i_wdata   (i_rf_flops_wdata),
      .i_rd_rst_n(i_rst_n),
      .i_re      (i_rf_flops_re),
      .i_raddr   (i_rf_flops_raddr),
      .o_rdata   (o_rf_flops_rdata)
  );

  ngp_cdc_fifo #(
      .WIDTH(32),
      .DEPTH_LOG2(4)
  ) u_cdc_small (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_cdc_small_wr_rst_n),
      .i_wr_valid(i_cdc_small_wr_valid),
      .o_wr_ready(o_cdc_small_wr_ready),
      .i_wr_data (i_cdc_small_wr_data),
      .o_wr_flush(o_cdc_small_wr_flush),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_cdc_small_rd_rst_n),
      .o_rd_valid(o_cdc_small_rd_valid),
      .i_rd_ready(i_cdc_small_rd_ready),
      .o_rd_data (o_cdc_small_rd_data),
      .o_rd_flush(o_cdc_small_rd_flush)
  );

  ngp_cdc_fifo #(
      .WIDTH(40),
      .DEPTH_LOG2(8)
  ) u_cdc_ram (
      .i_wr_clk  (i_wr_clk),
      .i_wr_rst_n(i_cdc_ram_wr_rst_n),
      .i_wr_valid(i_cdc_ram_wr_valid),
      .o_wr_ready(o_cdc_ram_wr_ready),
      .i_wr_data (i_cdc_ram_wr_data),
      .o_wr_flush(o_cdc_ram_wr_flush),
      .i_rd_clk  (i_rd_clk),
      .i_rd_rst_n(i_cdc_ram_rd_rst_n),
      .o_rd_valid(o_cdc_ram_rd_valid),
      .i_rd_ready(i_cdc_ram_rd_ready),
      .o_rd_data (o_cdc_ram_rd_data),
      .o_rd_flush(o_cdc_ram_rd_flush)
  );

endmodule
