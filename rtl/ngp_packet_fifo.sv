// Output FIFO of whole beam packets. Each packet has a fixed slot of BEATS
// beats (18) in the RAM, so a packet is given room when it opens and written in
// any beat order. Packets become readable in order when they close, and a
// slot is free again once its last beat has been accepted on the stream.
module ngp_packet_fifo
  import ngp_pkg::*;
#(
    parameter int SLOTS = OUT_FIFO_PACKETS,
    parameter int BEATS = PKT_BEATS,
    parameter int WIDTH = AXIS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    input  logic                                i_open,
    input  logic                                i_abandon,
    input  logic                                i_close,
    output logic                     o_room,
    output logic [$clog2(SLOTS)-1:0] o_free_slot,
    input  logic                     i_write,
    input  logic [$clog2(SLOTS)-1:0] i_write_slot,
    input  logic [$clog2(BEATS)-1:0] i_write_beat,
    input  logic [        WIDTH-1:0] i_write_data,

    // Beam packet stream
    output logic             o_out_tvalid,
    input  logic             i_out_tready,
    output logic [WIDTH-1:0] o_out_tdata,
    output logic             o_out_tlast
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int BEAT_W = $clog2(BEATS);
  localparam int DEPTH = SLOTS * BEATS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int SKID_DEPTH = 4;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ADDR_W-1:0] addr_t;

  function automatic addr_t beat_addr(slot_t slot, logic [BEAT_W-1:0] beat);
    return addr_t'(slot) * addr_t'(BEATS) + addr_t'(beat);
  endfunction

  slot_t                    head_r;
  slot_t                    tail_r;
  logic  [SLOT_COUNT_W-1:0] used_r;
  logic  [SLOT_COUNT_W-1:0] closed_r;
  logic  [      BEAT_W-1:0] read_beat_r;
  logic                     read;
  logic                     read_last;
  logic                     accept_last;
  logic                     allocate;
  logic                     in_flight_r;
  logic                     in_flight_last_r;
  logic  [       WIDTH-1:0] ram_rdata;
  logic                     skid_ready;
  logic  [SKID_COUNT_W-1:0] skid_count;
  logic                     skid_last;

  // Slot accounting
  assign allocate = i_open && o_room;
  assign o_room = used_r != SLOT_COUNT_W'(SLOTS);
  assign o_free_slot = tail_r;

  // We read ahead only as far as the skid buffer can take what is in flight
  assign read = closed_r != '0 && 32'(skid_count) + 32'(in_flight_r) < SKID_DEPTH;
  assign read_last = read && read_beat_r == BEAT_W'(BEATS - 1);

  // A slot stays taken while its last beat waits in the skid buffer, so a
  // stalled MAC leaves room for exactly four packets
  assign accept_last = o_out_tvalid && i_out_tready && o_out_tlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      used_r <= '0;
      closed_r <= '0;
      read_beat_r <= '0;
      in_flight_r <= 1'b0;
      in_flight_last_r <= 1'b0;
    end else begin
      if (allocate) begin
        tail_r <= tail_r + 1'b1;
      end else if (i_abandon) begin
        tail_r <= tail_r - 1'b1;
      end

      // An abandon and the last beat of an older packet can fall in one cycle
      used_r <= used_r + SLOT_COUNT_W'(allocate) - SLOT_COUNT_W'(i_abandon) -
          SLOT_COUNT_W'(accept_last);

      case ({
        i_close, read_last
      })
        2'b10:   closed_r <= closed_r + 1'b1;
        2'b01:   closed_r <= closed_r - 1'b1;
        default: ;
      endcase

      if (read) begin
        read_beat_r <= read_last ? '0 : read_beat_r + 1'b1;
      end
      if (read_last) begin
        head_r <= head_r + 1'b1;
      end
      in_flight_r <= read;
      in_flight_last_r <= read_last;
    end
  end

  ngp_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_beats (
      .i_clk     (i_clk),
      .i_wr_rst_n(i_rst_n),
      .i_we      (i_write),
      .i_waddr   (beat_addr(i_write_slot, i_write_beat)),
      .i_wdata   (i_write_data),
      .i_rd_rst_n(i_rst_n),
      .i_re      (read),
      .i_raddr   (beat_addr(head_r, read_beat_r)),
      .o_rdata   (ram_rdata)
  );

  // Skid buffer in front of the MAC
  ngp_fifo #(
      .WIDTH(WIDTH + 1),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(in_flight_r),
      .o_wr_ready(skid_ready),
      .i_wr_data ({in_flight_last_r, ram_rdata}),
      .o_rd_valid(o_out_tvalid),
      .i_rd_ready(i_out_tready),
      .o_rd_data ({skid_last, o_out_tdata}),
      .o_count   (skid_count)
  );

  // Last flag masked by the valid, because the skid array is not reset
  assign o_out_tlast = o_out_tvalid && skid_last;

  // Assertions
`ifndef SYNTHESIS
  // Packets whose last beat has been read but not yet accepted
  logic [SLOT_COUNT_W-1:0] draining_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= '0;
    end else begin
      draining_r <= draining_r + SLOT_COUNT_W'(read_last) - SLOT_COUNT_W'(accept_last);
    end
  end

  a_used_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= SLOT_COUNT_W'(SLOTS));

  a_used_matches_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_r[SLOT_W-1:0] == tail_r - head_r + SLOT_W'(draining_r));

  a_closed_within_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_r <= used_r);

  // The tail closes a packet two cycles into the next frame, so a cut after two
  // rows closes the older packet as it abandons the newer one. Both must be open.
  a_abandon_open_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abandon |-> used_r > closed_r + SLOT_COUNT_W'(i_close) && !i_open);

  a_close_open_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |-> used_r > closed_r);

  a_skid_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r |-> skid_ready);

  a_write_not_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write && closed_r != '0 |-> i_write_slot != head_r);

  a_tvalid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_out_tvalid);

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_out_tvalid && !i_out_tready |=> o_out_tvalid && $stable(
      o_out_tdata
  ) && $stable(
      o_out_tlast
  ));
`endif

endmodule
