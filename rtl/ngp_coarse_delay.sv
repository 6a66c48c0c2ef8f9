// Coarse delay buffers and their read side
//
// Each antenna buffer is built as two halves, each a 1R1W RAM of 512 entries
// whose entries hold 16 data bits, a flag, the input width and a stamp tag. A
// written beat goes into all 32 halves at one index, and each sample tick
// reads every half at the index of its own antenna's delay. With 8-bit input
// the halves hold the two polarizations of one antenna and read at one index,
// and with 4-bit input they hold antennas a and a + 16 and read independently.
module ngp_coarse_delay
  import ngp_pkg::*;
#(
    parameter int INDEX_W = 9,
    parameter int STAMP_TAG_W = 30,
    parameter int STAMP_TAG_LSB = 3
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_wr_valid,
    input  width_e                                                i_wr_width,
    input  logic        [               INDEX_W-1:0]              i_wr_index,
    input  logic        [           STAMP_TAG_W-1:0]              i_wr_stamp_tag,
    input  logic        [          NUM_ANT_4BIT-1:0]              i_wr_flag,
    input  logic        [                AXIS_W-1:0]              i_wr_data,
    input  width_e                                                i_width,
    input  logic                                                  i_epoch_pending,
    input  tag_t                                                  i_tag,
    input  logic        [          NUM_ANT_4BIT-1:0][DELAY_W-1:0] i_delay_active,
    input  logic        [          NUM_ANT_4BIT-1:0][DELAY_W-1:0] i_delay_shadow,
    input  logic        [               INDEX_W-1:0]              i_offset_active,
    input  logic        [               INDEX_W-1:0]              i_offset_shadow,
    input  logic        [          NUM_ANT_4BIT-1:0]              i_sk_flag,
    output tag_t                                                  o_tag,
    output ingest_out_t                                           o_data,
    output ingest_out_t                                           o_sk_data,
    output logic        [$clog2(NUM_ANT_4BIT+1)-1:0]              o_underrun
);

  localparam int NUM_ENTRIES = 1 << INDEX_W;
  localparam int HALF_DATA_W = 2 * SAMPLE_W;
  localparam int ANT_DATA_W = NUM_POL * HALF_DATA_W;
  localparam int ENTRY_W = HALF_DATA_W + 2 + STAMP_TAG_W;
  localparam int ENTRY_FLAG = HALF_DATA_W;
  localparam int ENTRY_TAG_LSB = HALF_DATA_W + 1;
  localparam int ENTRY_WIDTH = ENTRY_TAG_LSB + STAMP_TAG_W;
  localparam int STAMP_W = STAMP_TAG_LSB + STAMP_TAG_W;
  localparam int BACK_W = DELAY_W + (1 << MODE_W) - 1;
  localparam int WRITE_DELAY = 2;
  localparam int SINCE_RESTART_W = DELAY_W;
  localparam int UNDERRUN_W = $clog2(NUM_ANT_4BIT + 1);
  localparam int NUM_READ_STAGES = 4;

  // The stamp tag holds stamp bits 32 to 3. Bits 2 to 0 can be left out
  // because two stamps of one entry in one mode are at least 512 ticks apart,
  // and across an epoch the epoch, a multiple of 8, lies between them (older
  // stamps read as missing anyway). A stale entry can then match only a stamp
  // a multiple of 2^33 ticks (24 s) away, which needs the source to leave the
  // entry unwritten for that long.
  if (STAMP_W != 33 || ENTRY_W != 48) begin : g_layout_check
    $error("coarse delay entry layout changed");
  end

  if (INGEST_LAT != NUM_READ_STAGES) begin : g_latency_check
    $error("INGEST_LAT must equal the number of read stages");
  end

  // Tag pipeline through the read stages
  tag_t [NUM_READ_STAGES-1:0] tag_r;
  logic [NUM_READ_STAGES-2:0] sample_r;
  logic                       tick_sample;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
      sample_r <= '0;
    end else begin
      tag_r <= {tag_r[NUM_READ_STAGES-2:0], i_tag};
      sample_r <= {sample_r[NUM_READ_STAGES-3:0], tick_sample};
    end
  end

  // Staged settings in force for the tick read
  logic staged;

  ngp_staged_in_force u_staged (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_epoch_pending(i_epoch_pending),
      .i_staged       (i_tag.staged),
      .i_restart      (i_tag.restart),
      .o_staged       (staged)
  );

  // Read stage A, stamp, index and tag of every half's read
  logic [SINCE_RESTART_W-1:0]                                     since_restart_r;
  logic [SINCE_RESTART_W-1:0]                                     since_restart;
  logic [        INDEX_W-1:0]                                     tick_index;
  logic [   STAMP_W-1:BACK_W]                                     tick_high;
  logic [   STAMP_W-1:BACK_W]                                     tick_high_less;
  logic [        NUM_ANT-1:0][BRANCH_HALVES-1:0][    INDEX_W-1:0] read_index;
  logic [        NUM_ANT-1:0][BRANCH_HALVES-1:0][STAMP_TAG_W-1:0] read_tag;
  logic [        NUM_ANT-1:0][BRANCH_HALVES-1:0]                  before_restart;

  always_comb begin
    tick_sample = i_tag.valid && (i_tag.tick[2:0] & stride_mask(i_tag.mode)) == '0;

    if (i_tag.restart) begin
      since_restart = '0;
    end else if (&since_restart_r) begin
      since_restart = since_restart_r;
    end else begin
      since_restart = since_restart_r + 1'b1;
    end

    // The delay is a whole number of samples, so the index of t - N d is
    // that of t less d. The shift by the mode is then shared by the halves
    // and not repeated on each difference, which keeps the load on the
    // mode bits of the tag low.
    tick_index = INDEX_W'(i_tag.tick[STAMP_W-1:0] >> i_tag.mode) +
        (staged ? i_offset_shadow : i_offset_active);

    // The stamp t - N d differs from t in its low 11 bits and a borrow, so
    // each half subtracts on those bits only and picks one of two high parts
    // shared by all halves. This keeps the carry chain behind the staged bit,
    // which loads every delay mux, short.
    tick_high = i_tag.tick[STAMP_W-1:BACK_W];
    tick_high_less = tick_high - 1'b1;

    for (int a = 0; a < NUM_ANT; a++) begin
      for (int h = 0; h < BRANCH_HALVES; h++) begin
        logic [DELAY_W-1:0] delay_active;
        logic [DELAY_W-1:0] delay_shadow;
        logic [DELAY_W-1:0] delay;
        logic [   BACK_W:0] back;
        if (h == 1 && i_width == WIDTH_4BIT) begin
          delay_active = i_delay_active[a+NUM_ANT];
          delay_shadow = i_delay_shadow[a+NUM_ANT];
        end else begin
          delay_active = i_delay_active[a];
          delay_shadow = i_delay_shadow[a];
        end
        delay = staged ? delay_shadow : delay_active;
        read_index[a][h] = tick_index - INDEX_W'(delay);
        back = {1'b0, i_tag.tick[BACK_W-1:0]} - {1'b0, BACK_W'(delay) << i_tag.mode};
        read_tag[a][h] = {back[BACK_W] ? tick_high_less : tick_high, back[BACK_W-1:STAMP_TAG_LSB]};
        before_restart[a][h] = delay > since_restart;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_restart_r <= '0;
    end else if (tick_sample) begin
      since_restart_r <= since_restart;
    end
  end

  // Read stage B registers
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0][    INDEX_W-1:0] b_index_r;
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0][STAMP_TAG_W-1:0] b_tag_r;
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0]                  b_before_restart_r;
  width_e                                                   b_width_r;
  logic                                                     b_read;

  always_ff @(posedge i_clk) begin
    b_index_r <= read_index;
    b_tag_r <= read_tag;
    b_before_restart_r <= before_restart;
    b_width_r <= i_width;
  end

  assign b_read = sample_r[0];

  // Write side split into halves
  logic [NUM_ANT-1:0][BRANCH_HALVES-1:0][HALF_DATA_W-1:0] wr_half_data;
  logic [NUM_ANT-1:0][BRANCH_HALVES-1:0]                  wr_half_flag;

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int h = 0; h < BRANCH_HALVES; h++) begin
        if (i_wr_width == WIDTH_4BIT) begin
          wr_half_data[a][h] = i_wr_data[HALF_DATA_W*(a+NUM_ANT*h)+:HALF_DATA_W];
          wr_half_flag[a][h] = i_wr_flag[a+NUM_ANT*h];
        end else begin
          wr_half_data[a][h] = i_wr_data[ANT_DATA_W*a+HALF_DATA_W*h+:HALF_DATA_W];
          wr_half_flag[a][h] = i_wr_flag[a];
        end
      end
    end
  end

  // Write delay
  // Every beat is held two more cycles, so that its RAM write comes six
  // cycles after it was accepted at TB = T, while the read of tick t comes
  // seven cycles after TB = t. A beat on time (stamp at least T) is then
  // written a cycle or more before its first read, and a beat that reuses an
  // entry (T at least two ticks after the entry's last read) a cycle or more
  // after that read. Any other delay lets a read and a write of one entry meet.
  logic                                                         wr_valid_r      [WRITE_DELAY];
  width_e                                                       wr_width_r      [WRITE_DELAY];
  logic   [    INDEX_W-1:0]                                     wr_index_r      [WRITE_DELAY];
  logic   [STAMP_TAG_W-1:0]                                     wr_stamp_tag_r  [WRITE_DELAY];
  logic   [    NUM_ANT-1:0][BRANCH_HALVES-1:0]                  wr_flag_r       [WRITE_DELAY];
  logic   [    NUM_ANT-1:0][BRANCH_HALVES-1:0][HALF_DATA_W-1:0] wr_data_r       [WRITE_DELAY];
  logic                                                         ram_write;
  logic   [    INDEX_W-1:0]                                     ram_write_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= '{default: 1'b0};
    end else begin
      wr_valid_r[0] <= i_wr_valid;
      for (int s = 1; s < WRITE_DELAY; s++) begin
        wr_valid_r[s] <= wr_valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    wr_width_r[0] <= i_wr_width;
    wr_index_r[0] <= i_wr_index;
    wr_stamp_tag_r[0] <= i_wr_stamp_tag;
    wr_flag_r[0] <= wr_half_flag;
    wr_data_r[0] <= wr_half_data;
    for (int s = 1; s < WRITE_DELAY; s++) begin
      wr_width_r[s] <= wr_width_r[s-1];
      wr_index_r[s] <= wr_index_r[s-1];
      wr_stamp_tag_r[s] <= wr_stamp_tag_r[s-1];
      wr_flag_r[s] <= wr_flag_r[s-1];
      wr_data_r[s] <= wr_data_r[s-1];
    end
  end

  assign ram_write = wr_valid_r[WRITE_DELAY-1];
  assign ram_write_index = wr_index_r[WRITE_DELAY-1];

  // Entries written since reset
  // Both halves of a beat are written at one index, so one map serves all
  logic [NUM_ENTRIES-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (ram_write) begin
      written_r[ram_write_index] <= 1'b1;
    end
  end

  // Half buffers
  logic [NUM_ANT-1:0][BRANCH_HALVES-1:0][ENTRY_W-1:0] ram_rdata;
  logic [NUM_ANT-1:0][BRANCH_HALVES-1:0]              c_written_r;

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_buffer
    for (genvar h = 0; h < BRANCH_HALVES; h++) begin : g_half
      logic [ENTRY_W-1:0] wdata;

      assign wdata = {
        wr_width_r[WRITE_DELAY-1],
        wr_stamp_tag_r[WRITE_DELAY-1],
        wr_flag_r[WRITE_DELAY-1][a][h],
        wr_data_r[WRITE_DELAY-1][a][h]
      };

      ngp_ram_1r1w #(
          .DEPTH(NUM_ENTRIES),
          .WIDTH(ENTRY_W)
      ) u_ram (
          .i_clk     (i_clk),
          .i_wr_rst_n(i_rst_n),
          .i_we      (ram_write),
          .i_waddr   (ram_write_index),
          .i_wdata   (wdata),
          .i_rd_rst_n(i_rst_n),
          .i_re      (b_read),
          .i_raddr   (b_index_r[a][h]),
          .o_rdata   (ram_rdata[a][h])
      );

      always_ff @(posedge i_clk) begin
        c_written_r[a][h] <= written_r[b_index_r[a][h]];
      end
    end
  end

  // Read stage C, tag compare
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0][STAMP_TAG_W-1:0] c_tag_r;
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0]                  c_before_restart_r;
  width_e                                                   c_width_r;
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0]                  found;

  always_ff @(posedge i_clk) begin
    c_tag_r <= b_tag_r;
    c_before_restart_r <= b_before_restart_r;
    c_width_r <= b_width_r;
  end

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int h = 0; h < BRANCH_HALVES; h++) begin
        found[a][h] = c_written_r[a][h] &&
            ram_rdata[a][h][ENTRY_TAG_LSB+:STAMP_TAG_W] == c_tag_r[a][h] &&
            ram_rdata[a][h][ENTRY_WIDTH] == c_width_r;
      end
    end
  end

  // Read stage D registers
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0]                  d_found_r;
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0]                  d_flag_r;
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0][HALF_DATA_W-1:0] d_data_r;
  logic   [NUM_ANT-1:0][BRANCH_HALVES-1:0]                  d_before_restart_r;
  width_e                                                   d_width_r;

  always_ff @(posedge i_clk) begin
    d_found_r <= found;
    d_before_restart_r <= c_before_restart_r;
    d_width_r <= c_width_r;
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int h = 0; h < BRANCH_HALVES; h++) begin
        d_flag_r[a][h] <= ram_rdata[a][h][ENTRY_FLAG];
        d_data_r[a][h] <= ram_rdata[a][h][HALF_DATA_W-1:0];
      end
    end
  end

  // Missing samples and the output
  // With 8-bit input an antenna is missing when either half is, and the two
  // halves then go out as one sample. With 4-bit input each half stands for
  // its own antenna, in its own nibbles and flags. The SK flag of the tick
  // joins the flags here, and the SK unit measures the flags without it.
  logic                                                             d_sample;
  logic        [   NUM_ANT-1:0][BRANCH_HALVES-1:0]                  missing;
  logic        [   NUM_ANT-1:0][BRANCH_HALVES-1:0][HALF_DATA_W-1:0] half_data;
  logic        [   NUM_ANT-1:0]                                     antenna_missing;
  logic        [   NUM_ANT-1:0]                                     antenna_flag;
  logic        [   NUM_ANT-1:0][              1:0]                  buffer_count;
  logic        [UNDERRUN_W-1:0]                                     missing_count;
  ingest_out_t                                                      data_nxt;
  logic        [    NUM_AP-1:0][BRANCH_HALVES-1:0]                  raw_flag;

  assign d_sample = sample_r[2];

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int h = 0; h < BRANCH_HALVES; h++) begin
        missing[a][h]   = d_before_restart_r[a][h] || !d_found_r[a][h];
        half_data[a][h] = missing[a][h] ? '0 : d_data_r[a][h];
      end
      antenna_missing[a] = |missing[a];
      antenna_flag[a] = antenna_missing[a] || |d_flag_r[a];
      if (d_width_r == WIDTH_4BIT) begin
        buffer_count[a] = 2'(missing[a][0]) + 2'(missing[a][1]);
      end else begin
        buffer_count[a] = 2'(antenna_missing[a]);
      end
    end

    missing_count = '0;
    for (int a = 0; a < NUM_ANT; a++) begin
      missing_count = missing_count + UNDERRUN_W'(buffer_count[a]);
    end

    data_nxt.strobe = d_sample;
    data_nxt.missing_any = d_sample && |missing;
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int pol = 0; pol < NUM_POL; pol++) begin
        if (d_width_r == WIDTH_4BIT) begin
          for (int h = 0; h < BRANCH_HALVES; h++) begin
            raw_flag[NUM_POL*a+pol][h] = missing[a][h] || d_flag_r[a][h];
            data_nxt.flag[NUM_POL*a+pol][h] = raw_flag[NUM_POL*a+pol][h] || i_sk_flag[a+NUM_ANT*h];
            data_nxt.sample[NUM_POL*a+pol].re[SAMPLE_4BIT_W*h+:SAMPLE_4BIT_W] =
                half_data[a][h][SAMPLE_W*pol+:SAMPLE_4BIT_W];
            data_nxt.sample[NUM_POL*a+pol].im[SAMPLE_4BIT_W*h+:SAMPLE_4BIT_W] =
                half_data[a][h][SAMPLE_W*pol+SAMPLE_4BIT_W+:SAMPLE_4BIT_W];
          end
        end else begin
          raw_flag[NUM_POL*a+pol] = {BRANCH_HALVES{antenna_flag[a]}};
          data_nxt.flag[NUM_POL*a+pol] = {BRANCH_HALVES{antenna_flag[a] || i_sk_flag[a]}};
          data_nxt.sample[NUM_POL*a+pol] = antenna_missing[a] ? '0 : d_data_r[a][pol];
        end
      end
    end
  end

  logic                                 out_strobe_r;
  logic                                 out_missing_any_r;
  logic [NUM_AP-1:0][BRANCH_HALVES-1:0] out_flag_r;
  logic [NUM_AP-1:0][BRANCH_HALVES-1:0] out_raw_flag_r;
  logic [NUM_AP-1:0][   2*SAMPLE_W-1:0] out_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_strobe_r <= 1'b0;
      out_missing_any_r <= 1'b0;
      o_underrun <= '0;
    end else begin
      out_strobe_r <= data_nxt.strobe;
      out_missing_any_r <= data_nxt.missing_any;
      o_underrun <= (d_sample && tag_r[2].run) ? missing_count : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    out_flag_r <= data_nxt.flag;
    out_raw_flag_r <= raw_flag;
    out_sample_r <= data_nxt.sample;
  end

  always_comb begin
    o_data.strobe = out_strobe_r;
    o_data.missing_any = out_missing_any_r;
    o_data.flag = out_flag_r;
    o_data.sample = out_sample_r;
    o_sk_data.strobe = out_strobe_r;
    o_sk_data.missing_any = out_missing_any_r;
    o_sk_data.flag = out_raw_flag_r;
    o_sk_data.sample = out_sample_r;
  end

  assign o_tag = tag_r[NUM_READ_STAGES-1];

  function automatic logic [2:0] stride_mask(input logic [MODE_W-1:0] mode);
    return 3'((4'd1 << mode) - 1'b1);
  endfunction

  // Assertions
  a_restart_on_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag.restart |-> tick_sample)
  else $error("restart on a tick that is not a sample tick");

  a_read_on_sample_ticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_read |-> (tag_r[0].tick[2:0] & stride_mask(
      tag_r[0].mode
  )) == '0)
  else $error("buffer read on a tick that is not a sample tick");

  a_written_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_write |=> written_r[$past(
      ram_write_index
  )])
  else $error("written entry not marked");

  a_halves_read_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_read && b_width_r == WIDTH_8BIT |-> b_index_r[0][0] == b_index_r[0][1] &&
      b_tag_r[0][0] == b_tag_r[0][1])
  else $error("halves of an 8-bit antenna read at different entries");

endmodule
