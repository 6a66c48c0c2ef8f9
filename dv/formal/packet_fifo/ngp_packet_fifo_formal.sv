// Proof harness of ngp_packet_fifo with free inputs that keep to the tail's
// rules: a close ends the oldest open packet, an abandon the newest, and
// writes go to open packets only. Packets are short or full length at random.

module ngp_packet_fifo_formal #(
    parameter int SLOTS = 2,
    parameter int BEATS = 2,
    parameter int SHORT_BEATS = 1,
    parameter int WIDTH = 1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_open,
    input logic                     i_open_short,
    input logic                     i_abandon,
    input logic                     i_close,
    input logic                     i_write,
    input logic [$clog2(SLOTS)-1:0] i_write_slot,
    input logic [$clog2(BEATS)-1:0] i_write_beat,
    input logic [        WIDTH-1:0] i_write_data,
    input logic                     i_out_tready,
    input logic                     i_watch,
    input logic [$clog2(BEATS)-1:0] i_watch_beat
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BEAT_W = $clog2(BEATS);
  localparam int COUNT_W = $clog2(SLOTS + 1);

  // Packets whose slot is free may still wait in the skid buffer
  localparam int UNSENT_W = COUNT_W + 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [UNSENT_W-1:0] unsent_t;

  logic              room;
  slot_t             free_slot;
  logic              out_tvalid;
  logic  [WIDTH-1:0] out_tdata;
  logic              out_tlast;

  ngp_packet_fifo #(
      .SLOTS(SLOTS),
      .BEATS(BEATS),
      .SHORT_BEATS(SHORT_BEATS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_open      (i_open),
      .i_open_short(i_open_short),
      .i_abandon   (i_abandon),
      .i_close     (i_close),
      .o_room      (room),
      .o_free_slot (free_slot),
      .i_write     (i_write),
      .i_write_slot(i_write_slot),
      .i_write_beat(i_write_beat),
      .i_write_data(i_write_data),
      .o_out_tvalid(out_tvalid),
      .i_out_tready(i_out_tready),
      .o_out_tdata (out_tdata),
      .o_out_tlast (out_tlast)
  );

  // Start in reset
  logic started_r = 1'b0;
  logic past_rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    past_rst_n_r <= i_rst_n;
  end

  // Reference slots
  // Open packets are the newest model_open allocations before model_tail.
  // Closed packets hold their slot until their last beat is accepted on the
  // stream, and until then they are counted in model_unsent too.
  logic allocate;
  logic beat_out;
  logic packet_out;
  logic slot_freed;
  slot_t model_tail_r;
  count_t model_open_r;
  count_t model_closed_r;
  unsent_t model_unsent_r;
  slot_t write_age;
  logic [BEAT_W-1:0] out_beat_r;
  slot_t model_head_r;
  logic [SLOTS-1:0] model_short_r;
  logic [BEAT_W-1:0] model_last_beat;

  assign allocate = i_open && room;
  assign beat_out = out_tvalid && i_out_tready;
  assign packet_out = beat_out && out_tlast;
  assign slot_freed = packet_out;
  assign write_age = model_tail_r - 1'b1 - i_write_slot;

  // The packet on the stream holds the oldest slot until its last beat goes
  assign model_last_beat = model_short_r[model_head_r] ? BEAT_W'(SHORT_BEATS - 1) :
      BEAT_W'(BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_tail_r   <= '0;
      model_open_r   <= '0;
      model_closed_r <= '0;
      model_unsent_r <= '0;
      out_beat_r     <= '0;
      model_head_r   <= '0;
      model_short_r  <= '0;
    end else begin
      if (allocate) begin
        model_short_r[model_tail_r] <= i_open_short;
      end
      if (packet_out) begin
        model_head_r <= model_head_r + 1'b1;
      end
      if (allocate) begin
        model_tail_r <= model_tail_r + 1'b1;
      end else if (i_abandon) begin
        model_tail_r <= model_tail_r - 1'b1;
      end
      model_open_r   <= model_open_r + count_t'(allocate) - count_t'(i_abandon) - count_t'(i_close);
      model_closed_r <= model_closed_r + count_t'(i_close) - count_t'(slot_freed);
      model_unsent_r <= model_unsent_r + unsent_t'(i_close) - unsent_t'(packet_out);
      if (beat_out) begin
        out_beat_r <= out_tlast ? '0 : out_beat_r + 1'b1;
      end
    end
  end

  // Rules of the tail
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_abandon || (!i_open && model_open_r > count_t'(i_close)));
      assume (!i_close || model_open_r != '0);
      assume (!i_write || (32'(write_age) < 32'(model_open_r) && 32'(i_write_beat) < BEATS &&
                           (!model_short_r[i_write_slot] || 32'(i_write_beat) < SHORT_BEATS)));
      assume (32'(i_watch_beat) < BEATS);
    end
  end

  // One watched beat of one watched packet
  // older_open counts the open packets ahead of it, younger_open those
  // opened after it, and ahead the closed packets still to be sent first.
  logic                 watch_armed_r;
  logic                 watch_closed_r;
  slot_t                watch_slot_r;
  logic    [BEAT_W-1:0] watch_beat_r;
  logic    [ WIDTH-1:0] watch_data_r;
  logic                 watch_written_r;
  count_t               older_open_r;
  count_t               younger_open_r;
  unsent_t              ahead_r;
  logic                 watch_closing;
  logic                 watch_abandoned;
  logic                 watch_sending;

  assign watch_closing   = watch_armed_r && !watch_closed_r && i_close && older_open_r == '0;
  assign watch_abandoned = watch_armed_r && !watch_closed_r && i_abandon && younger_open_r == '0;
  assign watch_sending   = watch_armed_r && watch_closed_r && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_armed_r <= 1'b0;
    end else if (!watch_armed_r) begin
      if (allocate && i_watch) begin
        watch_armed_r   <= 1'b1;
        watch_closed_r  <= 1'b0;
        watch_slot_r    <= model_tail_r;
        watch_beat_r    <= i_watch_beat;
        watch_written_r <= 1'b0;
        older_open_r    <= model_open_r - count_t'(i_close);
        younger_open_r  <= '0;
      end
    end else begin
      if (!watch_closed_r) begin
        if (i_write && i_write_slot == watch_slot_r && i_write_beat == watch_beat_r) begin
          watch_data_r    <= i_write_data;
          watch_written_r <= 1'b1;
        end
        if (i_close && older_open_r != '0) begin
          older_open_r <= older_open_r - 1'b1;
        end
        if (allocate) begin
          younger_open_r <= younger_open_r + 1'b1;
        end else if (i_abandon && younger_open_r != '0) begin
          younger_open_r <= younger_open_r - 1'b1;
        end
        if (watch_closing) begin
          watch_closed_r <= 1'b1;
          ahead_r        <= model_unsent_r - unsent_t'(packet_out);
        end
        if (watch_abandoned) begin
          watch_armed_r <= 1'b0;
        end
      end else begin
        if (packet_out && ahead_r != '0) begin
          ahead_r <= ahead_r - 1'b1;
        end
        if (packet_out && ahead_r == '0) begin
          watch_armed_r <= 1'b0;
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (started_r && i_rst_n && past_rst_n_r) begin
      p_free_slot : assert (free_slot == model_tail_r);
      p_room_exact : assert (room == (32'(model_open_r) + 32'(model_closed_r) != SLOTS));
      p_slots_exact : assert (u_dut.used_r == model_open_r + model_closed_r);
      p_only_closed_sent : assert (!out_tvalid || model_unsent_r != '0);
      p_last_beat_marked : assert (!out_tvalid || out_tlast == (out_beat_r == model_last_beat));
      p_watched_beat :
      assert (!(watch_sending && watch_written_r && out_tvalid && out_beat_r == watch_beat_r) ||
              out_tdata == watch_data_r);
    end
    if (started_r && !past_rst_n_r) begin
      p_idle_after_reset : assert (!out_tvalid && room && free_slot == '0);
    end
  end

endmodule
