// One model-table bank: the pair words in three RAMs and the gains in two.
//
// The engine reads a whole pair and the gains of its antenna in one cycle,
// while the AXI4 side reads or writes one 64-bit word. i_engine_sel gives the
// bank to one side for the cycle. Reserved fields are not stored and read as
// zero.

module ngp_table_bank
  import ngp_pkg::*;
#(
    parameter int WORD_W = 12
) (
    input  logic                         i_clk,
    input  logic                         i_engine_sel,
    input  logic                         i_engine_en,
    input  logic  [$clog2(NUM_PAIR)-1:0] i_engine_pair,
    output logic  [                31:0] o_c0,
    output logic  [                31:0] o_c1,
    output logic  [                31:0] o_c2,
    output logic  [                31:0] o_p0,
    output logic  [                31:0] o_p1,
    output gain_t                        o_gain_x,
    output gain_t                        o_gain_y,
    input  logic                         i_acc_en,
    input  logic                         i_acc_we,
    input  logic  [          WORD_W-1:0] i_acc_word,
    input  logic  [      TBL_DATA_W-1:0] i_acc_wdata,
    output logic  [      TBL_DATA_W-1:0] o_acc_rdata
);

  localparam int PAIR_W = $clog2(NUM_PAIR);
  localparam int ANT_W = $clog2(NUM_ANT);
  localparam int FIELD_W = 32;
  localparam int GAIN_BITS = 2 * GAIN_W;

  // Word kinds
  localparam logic [2:0] KIND_DELAY = 3'd0;
  localparam logic [2:0] KIND_PHASE = 3'd1;
  localparam logic [2:0] KIND_RATE = 3'd2;
  localparam logic [2:0] KIND_GAIN_X = 3'd3;
  localparam logic [2:0] KIND_GAIN_Y = 3'd4;
  localparam logic [2:0] KIND_NONE = 3'd5;

  logic [          2:0] acc_kind;
  logic [   PAIR_W-1:0] acc_pair;
  logic [    ANT_W-1:0] acc_antenna;
  logic [          2:0] read_kind_r;

  logic                 delay_en;
  logic                 phase_en;
  logic                 rate_en;
  logic                 gain_x_en;
  logic                 gain_y_en;
  logic                 acc_write;
  logic [   PAIR_W-1:0] pair_addr;
  logic [    ANT_W-1:0] antenna_addr;

  logic [2*FIELD_W-1:0] delay_rdata;
  logic [2*FIELD_W-1:0] phase_rdata;
  logic [  FIELD_W-1:0] rate_rdata;
  logic [GAIN_BITS-1:0] gain_x_rdata;
  logic [GAIN_BITS-1:0] gain_y_rdata;

  // Word decode: pairs below 0x4000, gains from 0x4000
  always_comb begin
    acc_pair = i_acc_word[PAIR_W+1:2];
    acc_antenna = i_acc_word[ANT_W:1];
    if (i_acc_word[WORD_W-1]) begin
      acc_kind = i_acc_word[0] ? KIND_GAIN_Y : KIND_GAIN_X;
    end else begin
      case (i_acc_word[1:0])
        2'd0: acc_kind = KIND_DELAY;
        2'd1: acc_kind = KIND_PHASE;
        2'd2: acc_kind = KIND_RATE;
        default: acc_kind = KIND_NONE;
      endcase
    end
  end

  // Port sharing
  assign acc_write = i_acc_en && i_acc_we;
  assign pair_addr = i_engine_sel ? i_engine_pair : acc_pair;
  assign antenna_addr = i_engine_sel ? i_engine_pair[PAIR_W-1-:ANT_W] : acc_antenna;
  assign delay_en = i_engine_sel ? i_engine_en : i_acc_en && acc_kind == KIND_DELAY;
  assign phase_en = i_engine_sel ? i_engine_en : i_acc_en && acc_kind == KIND_PHASE;
  assign rate_en = i_engine_sel ? i_engine_en : i_acc_en && acc_kind == KIND_RATE;
  assign gain_x_en = i_engine_sel ? i_engine_en : i_acc_en && acc_kind == KIND_GAIN_X;
  assign gain_y_en = i_engine_sel ? i_engine_en : i_acc_en && acc_kind == KIND_GAIN_Y;

  // The bank takes no reset, because the engine and the AXI4 side hold its
  // enables low in reset

  // Pair words: {c1, c0}, {p0, c2} and p1
  ngp_ram_1rw #(
      .DEPTH(NUM_PAIR),
      .WIDTH(2 * FIELD_W)
  ) u_delay_ram (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (delay_en),
      .i_we   (!i_engine_sel && acc_write),
      .i_addr (pair_addr),
      .i_wdata(i_acc_wdata),
      .o_rdata(delay_rdata)
  );

  ngp_ram_1rw #(
      .DEPTH(NUM_PAIR),
      .WIDTH(2 * FIELD_W)
  ) u_phase_ram (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (phase_en),
      .i_we   (!i_engine_sel && acc_write),
      .i_addr (pair_addr),
      .i_wdata(i_acc_wdata),
      .o_rdata(phase_rdata)
  );

  ngp_ram_1rw #(
      .DEPTH(NUM_PAIR),
      .WIDTH(FIELD_W)
  ) u_rate_ram (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (rate_en),
      .i_we   (!i_engine_sel && acc_write),
      .i_addr (pair_addr),
      .i_wdata(i_acc_wdata[FIELD_W-1:0]),
      .o_rdata(rate_rdata)
  );

  // Gains of the even and odd APs
  ngp_ram_1rw #(
      .DEPTH(NUM_ANT),
      .WIDTH(GAIN_BITS)
  ) u_gain_x_ram (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (gain_x_en),
      .i_we   (!i_engine_sel && acc_write),
      .i_addr (antenna_addr),
      .i_wdata(i_acc_wdata[GAIN_BITS-1:0]),
      .o_rdata(gain_x_rdata)
  );

  ngp_ram_1rw #(
      .DEPTH(NUM_ANT),
      .WIDTH(GAIN_BITS)
  ) u_gain_y_ram (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (gain_y_en),
      .i_we   (!i_engine_sel && acc_write),
      .i_addr (antenna_addr),
      .i_wdata(i_acc_wdata[GAIN_BITS-1:0]),
      .o_rdata(gain_y_rdata)
  );

  // Engine fields
  assign o_c0 = delay_rdata[FIELD_W-1:0];
  assign o_c1 = delay_rdata[2*FIELD_W-1:FIELD_W];
  assign o_c2 = phase_rdata[FIELD_W-1:0];
  assign o_p0 = phase_rdata[2*FIELD_W-1:FIELD_W];
  assign o_p1 = rate_rdata;
  assign o_gain_x = gain_x_rdata;
  assign o_gain_y = gain_y_rdata;

  // AXI4 read data, from the RAM read in the previous cycle
  always_ff @(posedge i_clk) begin
    if (i_acc_en && !i_acc_we && !i_engine_sel) begin
      read_kind_r <= acc_kind;
    end
  end

  always_comb begin
    case (read_kind_r)
      KIND_DELAY: o_acc_rdata = delay_rdata;
      KIND_PHASE: o_acc_rdata = phase_rdata;
      KIND_RATE: o_acc_rdata = TBL_DATA_W'(rate_rdata);
      KIND_GAIN_X: o_acc_rdata = TBL_DATA_W'(gain_x_rdata);
      KIND_GAIN_Y: o_acc_rdata = TBL_DATA_W'(gain_y_rdata);
      default: o_acc_rdata = '0;
    endcase
  end

  // Assertions
  a_engine_reads_only :
  assert property (@(posedge i_clk) i_engine_sel |-> !i_acc_en);

  a_acc_word_in_map :
  assert property (@(posedge i_clk) i_acc_en && i_acc_word[WORD_W-1] |->
                   i_acc_word[WORD_W-2:5] == '0);

endmodule
