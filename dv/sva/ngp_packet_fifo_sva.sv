// Concurrent twins of the ngp_packet_fifo proof, bound into every instance

module ngp_packet_fifo_sva #(
    parameter int SLOTS = 4,
    parameter int BEATS = 18,
    parameter int SHORT_BEATS = 10,
    parameter int WIDTH = 512
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_open,
    input logic                     i_open_short,
    input logic                     i_abandon,
    input logic                     i_close,
    input logic                     o_room,
    input logic [$clog2(SLOTS)-1:0] o_free_slot,
    input logic                     i_write,
    input logic [$clog2(SLOTS)-1:0] i_write_slot,
    input logic [$clog2(BEATS)-1:0] i_write_beat,
    input logic [        WIDTH-1:0] i_write_data,
    input logic                     o_out_tvalid,
    input logic                     i_out_tready,
    input logic [        WIDTH-1:0] o_out_tdata,
    input logic                     o_out_tlast,
    input logic [$clog2(SLOTS+1)-1:0] used_r
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BEAT_W = $clog2(BEATS);

  typedef logic [SLOT_W-1:0] slot_t;

  logic allocate;
  logic beat_out;
  logic packet_out;

  assign allocate   = i_open && o_room;
  assign beat_out   = o_out_tvalid && i_out_tready;
  assign packet_out = beat_out && o_out_tlast;

  // Reference slots and packets
  // A closed packet is queued with the beats written since it opened, and
  // each beat that leaves is checked against the head of that queue.
  typedef struct {
    logic [WIDTH-1:0] data[BEATS];
    logic             written[BEATS];
    int               beats;
  } packet_t;

  packet_t    slot_model[SLOTS];
  packet_t    sent_queue[$];
  slot_t      model_tail;
  int         model_open;
  int         model_closed;
  int         model_unsent;
  int         out_beat;
  logic       expect_known_r;
  logic [WIDTH-1:0] expect_data_r;
  int         expect_beats_r;
  slot_t      model_tail_r;
  int         model_open_r;
  int         model_closed_r;
  int         model_unsent_r;
  int         out_beat_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_tail   = '0;
      model_open   = 0;
      model_closed = 0;
      model_unsent = 0;
      out_beat     = 0;
      sent_queue.delete();
    end else begin
      if (beat_out && sent_queue.size() != 0) begin
        if (o_out_tlast) begin
          void'(sent_queue.pop_front());
          out_beat = 0;
        end else begin
          out_beat++;
        end
      end
      if (i_write) begin
        slot_model[i_write_slot].data[i_write_beat]    = i_write_data;
        slot_model[i_write_slot].written[i_write_beat] = 1'b1;
      end
      if (i_close) begin
        sent_queue.push_back(slot_model[slot_t'(model_tail - slot_t'(model_open))]);
      end
      if (allocate) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          slot_model[model_tail].written[beat] = 1'b0;
        end
        slot_model[model_tail].beats = i_open_short ? SHORT_BEATS : BEATS;
        model_tail++;
      end else if (i_abandon) begin
        model_tail--;
      end
      model_open   = model_open + int'(allocate) - int'(i_abandon) - int'(i_close);
      model_closed = model_closed + int'(i_close) - int'(packet_out);
      model_unsent = model_unsent + int'(i_close) - int'(packet_out);
    end
    model_tail_r   <= model_tail;
    model_open_r   <= model_open;
    model_closed_r <= model_closed;
    model_unsent_r <= model_unsent;
    out_beat_r     <= out_beat;
    expect_known_r <= sent_queue.size() != 0 && sent_queue[0].written[out_beat];
    expect_data_r  <= sent_queue.size() != 0 ? sent_queue[0].data[out_beat] : '0;
    expect_beats_r <= sent_queue.size() != 0 ? sent_queue[0].beats : BEATS;
  end

  // The checks start at the first reset
  bit checks_on_r;
  bit past_rst_n_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    past_rst_n_r <= i_rst_n;
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  logic checks_off;

  assign checks_off = !i_rst_n || !checks_on_r || !past_rst_n_r;

  // Assertions
  a_free_slot :
  assert property (@(posedge i_clk) disable iff (checks_off) o_free_slot == model_tail_r);

  a_room_exact :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_room == (model_open_r + model_closed_r != SLOTS));

  a_slots_exact :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   32'(used_r) == model_open_r + model_closed_r);

  a_only_closed_sent :
  assert property (@(posedge i_clk) disable iff (checks_off) o_out_tvalid |-> model_unsent_r != 0);

  a_last_beat_marked :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_out_tvalid |-> o_out_tlast == (out_beat_r == expect_beats_r - 1));

  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_out_tvalid && expect_known_r |-> o_out_tdata == expect_data_r);

  a_idle_after_reset :
  assert property (@(posedge i_clk) checks_on_r && i_rst_n && !past_rst_n_r |->
                   !o_out_tvalid && o_room && o_free_slot == '0);

endmodule

bind ngp_packet_fifo ngp_packet_fifo_sva #(
    .SLOTS(SLOTS),
    .BEATS(BEATS),
    .SHORT_BEATS(SHORT_BEATS),
    .WIDTH(WIDTH)
) u_packet_fifo_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_open      (i_open),
    .i_open_short(i_open_short),
    .i_abandon   (i_abandon),
    .i_close     (i_close),
    .o_room      (o_room),
    .o_free_slot (o_free_slot),
    .i_write     (i_write),
    .i_write_slot(i_write_slot),
    .i_write_beat(i_write_beat),
    .i_write_data(i_write_data),
    .o_out_tvalid(o_out_tvalid),
    .i_out_tready(i_out_tready),
    .o_out_tdata (o_out_tdata),
    .o_out_tlast (o_out_tlast),
    .used_r      (used_r)
);
