// Coarse delay buffers and their read side
//
// Each antenna has one single-port RAM of 256 words, each word holding two
// consecutive buffer entries. Written beats gather into a short queue of
// staging words that is written out whenever the RAM is not being read, and
// the read side looks into that queue as well as the RAM. Reads happen on
// even ticks only, and in mode 0 one read serves two ticks: the odd tick
// takes the other half of the same word, or the even tick takes the upper
// half of the word read two cycles before.
module ngp_coarse_delay
  import ngp_pkg::*;
#(
    parameter int INDEX_W = 9,
    parameter int STAMP_TAG_W = 30,
    parameter int STAMP_TAG_LSB = 3
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_wr_valid,
    input  logic        [          INDEX_W-1:0]              i_wr_index,
    input  logic        [      STAMP_TAG_W-1:0]              i_wr_stamp_tag,
    input  logic        [          NUM_ANT-1:0]              i_wr_flag,
    input  logic        [           AXIS_W-1:0]              i_wr_data,
    input  tag_t                                             i_tag,
    input  logic        [          NUM_ANT-1:0][DELAY_W-1:0] i_delay_active,
    input  logic        [          NUM_ANT-1:0][DELAY_W-1:0] i_delay_shadow,
    input  logic        [          INDEX_W-1:0]              i_offset_active,
    input  logic        [          INDEX_W-1:0]              i_offset_shadow,
    output tag_t                                             o_tag,
    output ingest_out_t                                      o_data,
    output logic        [$clog2(NUM_ANT+1)-1:0]              o_underrun
);

  localparam int WORD_ADDR_W = INDEX_W - 1;
  localparam int NUM_WORDS = 1 << WORD_ADDR_W;
  localparam int NUM_HALF = 2;
  localparam int ANT_DATA_W = NUM_POL * 2 * SAMPLE_W;
  localparam int HALF_W = ANT_DATA_W + 2 + STAMP_TAG_W;
  localparam int WORD_W = NUM_HALF * HALF_W;
  localparam int HALF_FLAG = ANT_DATA_W;
  localparam int HALF_VALID = ANT_DATA_W + 1;
  localparam int HALF_TAG_LSB = ANT_DATA_W + 2;
  localparam int STAMP_W = STAMP_TAG_LSB + STAMP_TAG_W;
  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_INDEX_W = $clog2(STAGE_DEPTH);
  localparam int SINCE_RESTART_W = DELAY_W;
  localparam int UNDERRUN_W = $clog2(NUM_ANT + 1);
  localparam int RESULT_AGE_W = 2;
  localparam int NUM_READ_STAGES = 4;

  // The stamp tag holds stamp bits 32 to 3. Bits 2 to 0 can be left out
  // because two stamps of one entry in one mode are at least 512 ticks apart,
  // and across an epoch the epoch, a multiple of 8, lies between them (older
  // stamps read as missing anyway). A stale entry can then match only a stamp
  // a multiple of 2^33 ticks (24 s) away, which needs the source to leave the
  // entry unwritten for that long.
  if (STAMP_W != 33 || WORD_W != 128) begin : g_layout_check
    $error("coarse delay word layout changed");
  end

  if (INGEST_LAT != NUM_READ_STAGES) begin : g_latency_check
    $error("INGEST_LAT must equal the number of read stages");
  end

  // Tag pipeline through the read stages
  tag_t [NUM_READ_STAGES-1:0] tag_r;
  logic [NUM_READ_STAGES-2:0] sample_r;
  logic [NUM_READ_STAGES-3:0] read_r;
  logic                       tick_sample;
  logic                       tick_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
      sample_r <= '0;
      read_r <= '0;
    end else begin
      tag_r <= {tag_r[NUM_READ_STAGES-2:0], i_tag};
      sample_r <= {sample_r[NUM_READ_STAGES-3:0], tick_sample};
      read_r <= {read_r[NUM_READ_STAGES-4:0], tick_read};
    end
  end

  // Read stage A, stamp, index and tag of every antenna's read
  logic                                        mode_single;
  logic [SINCE_RESTART_W-1:0]                  since_restart_r;
  logic [SINCE_RESTART_W-1:0]                  since_restart;
  logic [        NUM_ANT-1:0][WORD_ADDR_W-1:0] read_addr;
  logic [        NUM_ANT-1:0]                  read_half;
  logic [        NUM_ANT-1:0][STAMP_TAG_W-1:0] read_tag;
  logic [        NUM_ANT-1:0]                  before_restart;

  always_comb begin
    mode_single = i_tag.mode == '0;
    tick_sample = i_tag.valid && (i_tag.tick[2:0] & stride_mask(i_tag.mode)) == '0;
    // A tick that jumps at a timebase load can make two even ticks meet, and
    // the second one skips its read to leave the write slot free.
    tick_read   = tick_sample && !i_tag.tick[0] && !read_r[0];

    if (i_tag.restart) begin
      since_restart = '0;
    end else if (&since_restart_r) begin
      since_restart = since_restart_r;
    end else begin
      since_restart = since_restart_r + 1'b1;
    end

    for (int a = 0; a < NUM_ANT; a++) begin
      logic [DELAY_W-1:0] delay;
      logic [STAMP_W-1:0] stamp;
      logic [INDEX_W-1:0] index;
      delay = i_tag.staged ? i_delay_shadow[a] : i_delay_active[a];
      // Mode 0 reads the word of the odd tick's sample
      stamp = i_tag.tick[STAMP_W-1:0] + STAMP_W'(mode_single) - (STAMP_W'(delay) << i_tag.mode);
      index = INDEX_W'(stamp >> i_tag.mode) + (i_tag.staged ? i_offset_shadow : i_offset_active);
      read_addr[a] = index[INDEX_W-1:1];
      read_half[a] = index[0];
      read_tag[a] = stamp[STAMP_TAG_LSB+:STAMP_TAG_W];
      before_restart[a] = delay > since_restart;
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
  logic [NUM_ANT-1:0][WORD_ADDR_W-1:0] b_addr_r;
  logic [NUM_ANT-1:0]                  b_half_r;
  logic [NUM_ANT-1:0][STAMP_TAG_W-1:0] b_tag_r;
  logic [NUM_ANT-1:0]                  b_before_restart_r;
  logic                                b_read;

  always_ff @(posedge i_clk) begin
    b_addr_r <= read_addr;
    b_half_r <= read_half;
    b_tag_r <= read_tag;
    b_before_restart_r <= before_restart;
  end

  assign b_read = read_r[0];

  // Staging words, entry 0 oldest
  logic [  STAGE_DEPTH-1:0] stage_used_r;
  logic [  STAGE_DEPTH-1:0] stage_used_nxt;
  logic [  WORD_ADDR_W-1:0] stage_addr_r      [STAGE_DEPTH];
  logic [  WORD_ADDR_W-1:0] stage_addr_nxt    [STAGE_DEPTH];
  logic [     NUM_HALF-1:0] stage_valid_r     [STAGE_DEPTH];
  logic [     NUM_HALF-1:0] stage_valid_nxt   [STAGE_DEPTH];
  logic [  STAMP_TAG_W-1:0] stage_tag_r       [STAGE_DEPTH] [NUM_HALF];
  logic [  STAMP_TAG_W-1:0] stage_tag_nxt     [STAGE_DEPTH] [NUM_HALF];
  logic [      NUM_ANT-1:0] stage_flag_r      [STAGE_DEPTH] [NUM_HALF];
  logic [      NUM_ANT-1:0] stage_flag_nxt    [STAGE_DEPTH] [NUM_HALF];
  logic [       AXIS_W-1:0] stage_data_r      [STAGE_DEPTH] [NUM_HALF];
  logic [       AXIS_W-1:0] stage_data_nxt    [STAGE_DEPTH] [NUM_HALF];
  logic                     stage_head_closed;
  logic                     stage_write;
  logic                     stage_merge;
  logic                     stage_drop;
  logic [STAGE_INDEX_W-1:0] stage_slot;
  logic [  WORD_ADDR_W-1:0] wr_addr;
  logic                     wr_half;

  assign wr_addr = i_wr_index[INDEX_W-1:1];
  assign wr_half = i_wr_index[0];

  // A word leaves for the RAM once it is complete or a newer word follows it
  assign stage_head_closed = stage_used_r[0] && (stage_used_r[1] || &stage_valid_r[0]);
  assign stage_write = stage_head_closed && !b_read;

  always_comb begin
    stage_used_nxt  = stage_used_r;
    stage_addr_nxt  = stage_addr_r;
    stage_valid_nxt = stage_valid_r;
    stage_tag_nxt   = stage_tag_r;
    stage_flag_nxt  = stage_flag_r;
    stage_data_nxt  = stage_data_r;

    // Pop
    if (stage_write) begin
      for (int e = 0; e < STAGE_DEPTH - 1; e++) begin
        stage_addr_nxt[e]  = stage_addr_r[e+1];
        stage_valid_nxt[e] = stage_valid_r[e+1];
        stage_tag_nxt[e]   = stage_tag_r[e+1];
        stage_flag_nxt[e]  = stage_flag_r[e+1];
        stage_data_nxt[e]  = stage_data_r[e+1];
      end
      stage_used_nxt = stage_used_r >> 1;
    end

    // Merge into the newest word of the same address, or open a new one
    stage_merge = 1'b0;
    stage_slot  = '0;
    for (int e = 0; e < STAGE_DEPTH; e++) begin
      if (stage_used_nxt[e] && stage_addr_nxt[e] == wr_addr) begin
        stage_merge = 1'b1;
        stage_slot  = STAGE_INDEX_W'(e);
      end
    end
    stage_drop = 1'b0;
    if (!stage_merge) begin
      for (int e = STAGE_DEPTH - 1; e >= 0; e--) begin
        if (!stage_used_nxt[e]) begin
          stage_slot = STAGE_INDEX_W'(e);
        end
      end
      stage_drop = stage_used_nxt[STAGE_DEPTH-1];
    end

    if (i_wr_valid && !stage_drop) begin
      stage_used_nxt[stage_slot] = 1'b1;
      stage_addr_nxt[stage_slot] = wr_addr;
      if (!stage_merge) begin
        stage_valid_nxt[stage_slot] = '0;
      end
      stage_valid_nxt[stage_slot][wr_half] = 1'b1;
      stage_tag_nxt[stage_slot][wr_half]   = i_wr_stamp_tag;
      stage_flag_nxt[stage_slot][wr_half]  = i_wr_flag;
      stage_data_nxt[stage_slot][wr_half]  = i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_used_r <= '0;
    end else begin
      stage_used_r <= stage_used_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    stage_addr_r  <= stage_addr_nxt;
    stage_valid_r <= stage_valid_nxt;
    stage_tag_r   <= stage_tag_nxt;
    stage_flag_r  <= stage_flag_nxt;
    stage_data_r  <= stage_data_nxt;
  end

  // Words written since reset
  logic [NUM_WORDS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (stage_write) begin
      written_r[stage_addr_r[0]] <= 1'b1;
    end
  end

  // Buffers
  logic [NUM_ANT-1:0][WORD_W-1:0] ram_rdata;
  logic [NUM_ANT-1:0]             c_written_r;

  for (genvar a = 0; a < NUM_ANT; a++) begin : g_antenna
    logic [WORD_W-1:0] wdata;

    for (genvar h = 0; h < NUM_HALF; h++) begin : g_half
      assign wdata[HALF_W*h+:HALF_W] = {
        stage_tag_r[0][h],
        stage_valid_r[0][h],
        stage_flag_r[0][h][a],
        stage_data_r[0][h][ANT_DATA_W*a+:ANT_DATA_W]
      };
    end

    ngp_ram_1rw #(
        .DEPTH(NUM_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (b_read || stage_write),
        .i_we   (stage_write),
        .i_addr (b_read ? b_addr_r[a] : stage_addr_r[0]),
        .i_wdata(wdata),
        .o_rdata(ram_rdata[a])
    );

    always_ff @(posedge i_clk) begin
      c_written_r[a] <= written_r[b_addr_r[a]];
    end
  end

  // Read stage C registers
  logic [NUM_ANT-1:0][WORD_ADDR_W-1:0] c_addr_r;
  logic [NUM_ANT-1:0]                  c_half_r;
  logic [NUM_ANT-1:0][STAMP_TAG_W-1:0] c_tag_r;
  logic [NUM_ANT-1:0]                  c_before_restart_r;
  logic                                c_read;

  always_ff @(posedge i_clk) begin
    c_addr_r <= b_addr_r;
    c_half_r <= b_half_r;
    c_tag_r <= b_tag_r;
    c_before_restart_r <= b_before_restart_r;
  end

  assign c_read = read_r[1];

  // Resolve both halves against the RAM and the staging words, newest first
  logic [NUM_ANT-1:0][NUM_HALF-1:0]                 found;
  logic [NUM_ANT-1:0][NUM_HALF-1:0]                 found_flag;
  logic [NUM_ANT-1:0][NUM_HALF-1:0][ANT_DATA_W-1:0] found_data;

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      for (int h = 0; h < NUM_HALF; h++) begin
        logic [HALF_W-1:0] half;
        half = ram_rdata[a][HALF_W*h+:HALF_W];
        found[a][h] = c_written_r[a] && half[HALF_VALID] &&
            half[HALF_TAG_LSB+:STAMP_TAG_W] == c_tag_r[a];
        found_flag[a][h] = half[HALF_FLAG];
        found_data[a][h] = half[ANT_DATA_W-1:0];
        for (int e = 0; e < STAGE_DEPTH; e++) begin
          if (stage_used_r[e] && stage_valid_r[e][h] && stage_addr_r[e] == c_addr_r[a] &&
              stage_tag_r[e][h] == c_tag_r[a]) begin
            found[a][h] = 1'b1;
            found_flag[a][h] = stage_flag_r[e][h][a];
            found_data[a][h] = stage_data_r[e][h][ANT_DATA_W*a+:ANT_DATA_W];
          end
        end
      end
    end
  end

  // Read results, held for the odd tick, with the upper half of the
  // previous word kept for the next even tick in mode 0
  logic [     NUM_ANT-1:0][  NUM_HALF-1:0]                 result_found_r;
  logic [     NUM_ANT-1:0][  NUM_HALF-1:0]                 result_flag_r;
  logic [     NUM_ANT-1:0][  NUM_HALF-1:0][ANT_DATA_W-1:0] result_data_r;
  logic [     NUM_ANT-1:0]                                 result_half_r;
  logic                                                    result_single_r;
  logic [RESULT_AGE_W-1:0]                                 result_age_r;
  logic [     NUM_ANT-1:0]                                 previous_found_r;
  logic [     NUM_ANT-1:0]                                 previous_flag_r;
  logic [     NUM_ANT-1:0][ANT_DATA_W-1:0]                 previous_data_r;
  logic                                                    previous_ok_r;
  logic                                                    c_single;

  assign c_single = tag_r[1].mode == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_found_r <= '0;
      result_single_r <= 1'b0;
      result_age_r <= '1;
      previous_found_r <= '0;
      previous_ok_r <= 1'b0;
    end else if (c_read) begin
      result_found_r <= found;
      result_single_r <= c_single;
      result_age_r <= '0;
      for (int a = 0; a < NUM_ANT; a++) begin
        previous_found_r[a] <= result_found_r[a][1];
      end
      previous_ok_r <= result_single_r && c_single && result_age_r == RESULT_AGE_W'(1);
    end else if (!(&result_age_r)) begin
      result_age_r <= result_age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_read) begin
      result_flag_r <= found_flag;
      result_data_r <= found_data;
      result_half_r <= c_half_r;
      for (int a = 0; a < NUM_ANT; a++) begin
        previous_flag_r[a] <= result_flag_r[a][1];
        previous_data_r[a] <= result_data_r[a][1];
      end
    end
  end

  // Read stage D registers
  logic [NUM_ANT-1:0] d_before_restart_r;

  always_ff @(posedge i_clk) begin
    d_before_restart_r <= c_before_restart_r;
  end

  // Pick each antenna's sample for this tick
  logic                                         d_sample;
  logic                                         d_odd;
  logic                                         d_single;
  logic        [   NUM_ANT-1:0]                 pick_found;
  logic        [   NUM_ANT-1:0]                 pick_flag;
  logic        [   NUM_ANT-1:0][ANT_DATA_W-1:0] pick_data;
  logic        [   NUM_ANT-1:0]                 missing;
  logic        [UNDERRUN_W-1:0]                 missing_count;
  ingest_out_t                                  data_nxt;

  assign d_sample = sample_r[2];
  assign d_odd = tag_r[2].tick[0];
  assign d_single = tag_r[2].mode == '0;

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      logic upper;
      upper = result_half_r[a] ^ (d_single && !d_odd);
      if (d_single && !d_odd && !result_half_r[a]) begin
        pick_found[a] = previous_ok_r && previous_found_r[a];
        pick_flag[a]  = previous_flag_r[a];
        pick_data[a]  = previous_data_r[a];
      end else begin
        pick_found[a] = result_found_r[a][upper];
        pick_flag[a]  = result_flag_r[a][upper];
        pick_data[a]  = result_data_r[a][upper];
      end
      // The odd tick uses the read of the tick before it
      if (result_age_r != ((d_single && d_odd) ? RESULT_AGE_W'(1) : RESULT_AGE_W'(0))) begin
        pick_found[a] = 1'b0;
      end
      missing[a] = d_before_restart_r[a] || !pick_found[a];
    end

    missing_count = '0;
    for (int a = 0; a < NUM_ANT; a++) begin
      missing_count = missing_count + UNDERRUN_W'(missing[a]);
    end

    data_nxt.strobe = d_sample;
    data_nxt.missing_any = d_sample && |missing;
    for (int a = 0; a < NUM_ANT; a++) begin
      data_nxt.flag[a] = missing[a] || pick_flag[a];
      data_nxt.sample[NUM_POL*a] = missing[a] ? '0 : pick_data[a][0+:2*SAMPLE_W];
      data_nxt.sample[NUM_POL*a+1] = missing[a] ? '0 : pick_data[a][2*SAMPLE_W+:2*SAMPLE_W];
    end
  end

  logic                               out_strobe_r;
  logic                               out_missing_any_r;
  logic [NUM_ANT-1:0]                 out_flag_r;
  logic [ NUM_AP-1:0][2*SAMPLE_W-1:0] out_sample_r;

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
    out_flag_r   <= data_nxt.flag;
    out_sample_r <= data_nxt.sample;
  end

  always_comb begin
    o_data.strobe = out_strobe_r;
    o_data.missing_any = out_missing_any_r;
    o_data.flag = out_flag_r;
    o_data.sample = out_sample_r;
  end

  assign o_tag = tag_r[NUM_READ_STAGES-1];

  function automatic logic [2:0] stride_mask(input logic [MODE_W-1:0] mode);
    return 3'((4'd1 << mode) - 1'b1);
  endfunction

  // Assertions
  a_read_on_even_ticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_read |-> !tag_r[0].tick[0])
  else $error("buffer read on an odd tick");

  a_reads_alternate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_read |=> !b_read)
  else $error("buffer read in two cycles running");

  a_write_in_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_write |-> !b_read)
  else $error("buffer write met a read");

  a_odd_tick_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    d_sample && d_single && d_odd && tag_r[3].valid |-> result_age_r == RESULT_AGE_W'(1))
  else $error("odd tick without the read of its pair");

  a_stage_used_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((stage_used_r + 1'b1) & stage_used_r) == '0)
  else $error("staging words not packed from entry 0");

  for (genvar e = 0; e < STAGE_DEPTH; e++) begin : g_stage_assert
    a_stage_word_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_used_r[e] |-> stage_valid_r[e] != '0)
    else $error("empty staging word");
  end

  a_restart_on_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag.restart |-> tick_sample)
  else $error("restart on a tick that is not a sample tick");

  a_offset_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_offset_active[0] && !i_offset_shadow[0])
  else $error("buffer index offset is odd");

endmodule
