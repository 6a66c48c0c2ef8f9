// Link receiver: four lane FIFOs, the alignment search, the deframer and the
// crossing into the core, where the words go to the upstream buffer.
//
// Deframed words pass a small FIFO in the receive domain, which stops the
// column take when it fills, so the lane FIFOs wait while the crossing FIFO
// is full. When the crossing FIFO is flushed by a reset on either side, the
// words of the frame in progress are dropped up to the next header, and a
// header that comes while the crossing is stopped drops its whole frame. So
// every frame the core sees starts with a header and ends with its verdict,
// or is cut by the flush.
module ngp_link_rx
  import ngp_pkg::*;
(
    input logic                                 i_rx_clk,
    input logic                                 i_rx_rst_n,
    input logic [NUM_LINK_LANE*LANE_WORD_W-1:0] i_rx_data,
    input logic [            NUM_LINK_LANE-1:0] i_rx_ctrl,
    input logic [            NUM_LINK_LANE-1:0] i_rx_valid,

    input logic        i_clk,
    input logic        i_rst_n,
    input role_e       i_role,
    input logic  [3:0] i_position,

    output logic     o_up_valid,
    output up_word_t o_up_word,
    output logic     o_up_flush,
    input  logic     i_up_ready,

    output logic       o_aligned,
    output logic       o_event_crc,
    output logic       o_event_align,
    output logic [2:0] o_event_lane_ovf
);

  localparam int WORD_W = $bits(up_word_t);
  localparam int SKID_DEPTH = 16;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int CROSSING_DEPTH_LOG2 = 5;
  localparam int NUM_EVENTS = 3;

  // Words still on their way from the lane heads when the take stops: the
  // column register, two word stages, the filter stage and one cycle of the
  // registered hold, with two to spare
  localparam int SKID_MARGIN = 8;
  localparam logic [SKID_COUNT_W-1:0] SKID_LIMIT = SKID_COUNT_W'(SKID_DEPTH - SKID_MARGIN);

  // Settings from the core
  logic                                          core_enable;
  logic     [              4:0]                  rx_settings;
  logic                                          rx_enable;
  logic     [              3:0]                  rx_position;

  // Lanes and search
  logic     [NUM_LINK_LANE-1:0]                  head_valid;
  logic     [NUM_LINK_LANE-1:0]                  head_align;
  logic     [NUM_LINK_LANE-1:0][            7:0] head_seq;
  logic     [NUM_LINK_LANE-1:0][LANE_WORD_W-1:0] head_data;
  logic     [NUM_LINK_LANE-1:0]                  pop;
  logic     [NUM_LINK_LANE-1:0]                  skip;
  logic     [NUM_LINK_LANE-1:0]                  overflow;
  logic                                          flush_lanes;
  logic                                          hold_r;
  logic                                          column_valid;
  logic                                          column_align;
  logic                                          column_header;
  logic                                          column_trailer;
  logic     [              7:0]                  column_seq;
  logic     [     COLUMN_W-1:0]                  column_data;
  logic                                          release_frame;
  logic                                          event_loss;
  logic                                          event_cut;
  logic                                          aligned;

  // Deframed words
  logic                                          frame_valid;
  up_word_t                                      frame_word;
  logic                                          event_check;
  logic                                          event_crc;
  logic                                          crc_pending_r;

  // Filter and skid FIFO
  logic                                          core_up_r;
  logic                                          core_up;
  logic                                          refuse;
  logic                                          wr_flush;
  logic                                          wr_ready;
  logic                                          stopped_r;
  logic                                          open_r;
  logic                                          keep;
  logic                                          skid_rst_n;
  logic                                          skid_ready;
  logic                                          skid_valid;
  up_word_t                                      skid_word;
  logic     [ SKID_COUNT_W-1:0]                  skid_count;
  logic                                          unused_skid_ready;

  // Core side
  logic                                          rd_valid;
  logic                                          aligned_sync;
  logic     [   NUM_EVENTS-1:0]                  core_events;

  // Role and position change only while the chip is stopped. Their
  // synchronizer is not reset, so that the lanes take words from the first
  // cycle after a receive reset.
  assign core_enable = i_role == ROLE_MIDDLE || i_role == ROLE_TAIL;

  ngp_sync #(
      .WIDTH(5)
  ) u_settings_sync (
      .i_clk  (i_rx_clk),
      .i_rst_n(1'b1),
      .i_async({core_enable, i_position}),
      .o_sync (rx_settings)
  );

  // Core out of reset, as seen here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_up_r <= 1'b0;
    end else begin
      core_up_r <= 1'b1;
    end
  end

  ngp_sync #(
      .WIDTH(1)
  ) u_core_up_sync (
      .i_clk  (i_rx_clk),
      .i_rst_n(i_rx_rst_n),
      .i_async(core_up_r),
      .o_sync (core_up)
  );

  assign rx_enable   = rx_settings[4];
  assign rx_position = rx_settings[3:0];

  // Lanes
  for (genvar lane = 0; lane < NUM_LINK_LANE; lane++) begin : g_lane
    ngp_link_rx_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk       (i_rx_clk),
        .i_rst_n     (i_rx_rst_n),
        .i_enable    (rx_enable),
        .i_valid     (i_rx_valid[lane]),
        .i_ctrl      (i_rx_ctrl[lane]),
        .i_data      (i_rx_data[lane*LANE_WORD_W+:LANE_WORD_W]),
        .o_head_valid(head_valid[lane]),
        .o_head_align(head_align[lane]),
        .o_head_seq  (head_seq[lane]),
        .o_head_data (head_data[lane]),
        .i_pop       (pop[lane]),
        .i_skip      (skip[lane]),
        .o_overflow  (overflow[lane]),
        .i_flush     (flush_lanes)
    );
  end

  // An overflow of any lane flushes all four and counts once. Flushing only
  // the full lane would leave the others behind it for good on a busy link.
  assign flush_lanes = |overflow;

  // Search
  ngp_link_rx_search u_search (
      .i_clk           (i_rx_clk),
      .i_rst_n         (i_rx_rst_n),
      .i_enable        (rx_enable),
      .i_head_valid    (head_valid),
      .i_head_align    (head_align),
      .i_head_seq      (head_seq),
      .i_head_data     (head_data),
      .i_overflow      (flush_lanes),
      .o_pop           (pop),
      .o_skip          (skip),
      .i_hold          (hold_r),
      .o_column_valid  (column_valid),
      .o_column_align  (column_align),
      .o_column_header (column_header),
      .o_column_trailer(column_trailer),
      .o_column_seq    (column_seq),
      .o_column_data   (column_data),
      .o_release       (release_frame),
      .o_event_loss    (event_loss),
      .o_event_cut     (event_cut),
      .o_aligned       (aligned)
  );

  // Deframer
  ngp_link_rx_frame u_frame (
      .i_clk           (i_rx_clk),
      .i_rst_n         (i_rx_rst_n),
      .i_position      (rx_position),
      .i_column_valid  (column_valid),
      .i_column_align  (column_align),
      .i_column_header (column_header),
      .i_column_trailer(column_trailer),
      .i_column_seq    (column_seq),
      .i_column_data   (column_data),
      .i_release       (release_frame),
      .o_valid         (frame_valid),
      .o_word          (frame_word),
      .o_event_check   (event_check)
  );

  // A failed check and a frame cut by an early ALIGN column can meet in one
  // cycle, and the second waits a cycle, as the event counter steps by one
  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      crc_pending_r <= 1'b0;
    end else begin
      crc_pending_r <= 2'(event_check) + 2'(event_cut) + 2'(crc_pending_r) > 2'd1;
    end
  end

  assign event_crc = event_check || event_cut || crc_pending_r;

  // Frame filter. A flush drops the rest of the current frame and empties
  // the skid FIFO, and headers are refused until the crossing runs again.
  // After a flush the crossing FIFO is empty, so its first ready means it
  // runs again. Headers are also refused while the core is in reset, where
  // a frame would wait without end. After a receive reset alone the header
  // waits in the skid FIFO for the crossing to start.
  assign refuse = stopped_r || !core_up;
  assign keep = frame_valid && !wr_flush && (frame_word.kind == UP_HEADER ? !refuse : open_r);

  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      stopped_r <= 1'b0;
      open_r <= 1'b0;
    end else begin
      if (wr_flush) begin
        stopped_r <= 1'b1;
      end else if (wr_ready) begin
        stopped_r <= 1'b0;
      end
      if (wr_flush) begin
        open_r <= 1'b0;
      end else if (frame_valid && frame_word.kind == UP_HEADER) begin
        open_r <= !refuse;
      end else if (frame_valid && frame_word.kind == UP_VERDICT) begin
        open_r <= 1'b0;
      end
    end
  end

  assign skid_rst_n = i_rx_rst_n && !wr_flush;

  ngp_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk     (i_rx_clk),
      .i_rst_n   (skid_rst_n),
      .i_wr_valid(keep),
      .o_wr_ready(skid_ready),
      .i_wr_data (frame_word),
      .o_rd_valid(skid_valid),
      .i_rd_ready(wr_ready),
      .o_rd_data (skid_word),
      .o_count   (skid_count)
  );

  assign unused_skid_ready = skid_ready;

  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      hold_r <= 1'b1;
    end else begin
      hold_r <= skid_count >= SKID_LIMIT;
    end
  end

  // Crossing into the core
  ngp_cdc_fifo #(
      .WIDTH     (WORD_W),
      .DEPTH_LOG2(CROSSING_DEPTH_LOG2)
  ) u_crossing (
      .i_wr_clk  (i_rx_clk),
      .i_wr_rst_n(i_rx_rst_n),
      .i_wr_valid(skid_valid),
      .o_wr_ready(wr_ready),
      .i_wr_data (skid_word),
      .o_wr_flush(wr_flush),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rst_n),
      .o_rd_valid(rd_valid),
      .i_rd_ready(i_up_ready),
      .o_rd_data (o_up_word),
      .o_rd_flush(o_up_flush)
  );

  // The read side's valid comes from registers that a core reset clears, so it
  // is low from the first edge that samples the reset
  assign o_up_valid = rd_valid;

  // Status and events
  ngp_sync #(
      .WIDTH(1)
  ) u_aligned_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(aligned),
      .o_sync (aligned_sync)
  );

  // The search state is masked in the roles that may leave the receive clock
  // idle, because that domain then keeps its power-up state. The words and
  // events need no mask. The crossing never restarts against a receive side
  // that stands still, and the core takes the event counts as it finds them
  // after its reset.
  assign o_aligned = aligned_sync && core_enable;

  ngp_link_rx_events #(
      .NUM_EVENTS(NUM_EVENTS)
  ) u_events (
      .i_rx_clk  (i_rx_clk),
      .i_rx_rst_n(i_rx_rst_n),
      .i_rx_event({flush_lanes, event_loss, event_crc}),
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_event   (core_events)
  );

  assign o_event_crc = core_events[0];
  assign o_event_align = core_events[1];
  assign o_event_lane_ovf = 3'(core_events[2]);

  // Assertions
`ifndef SYNTHESIS
  // Simulation may start from random state, so each side's checks start at
  // its first reset
  bit rx_checks_on_r;
  bit core_checks_on_r;

  initial rx_checks_on_r = 1'b0;
  initial core_checks_on_r = 1'b0;

  always @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      rx_checks_on_r <= 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_checks_on_r <= 1'b1;
    end
  end

  logic rx_checks_off;
  logic core_checks_off;

  assign rx_checks_off   = !i_rx_rst_n || !rx_checks_on_r;
  assign core_checks_off = !i_rst_n || !core_checks_on_r;

  a_crc_events_apart :
  assert property (@(posedge i_rx_clk) disable iff (rx_checks_off)
      !(event_check && event_cut && crc_pending_r));

  a_skid_never_full :
  assert property (@(posedge i_rx_clk) disable iff (!skid_rst_n || rx_checks_off) keep |-> skid_ready);

  a_header_opens_closed :
  assert property (@(posedge i_rx_clk) disable iff (rx_checks_off)
      keep && frame_word.kind == UP_HEADER |-> !open_r);

  a_words_in_frame :
  assert property (@(posedge i_rx_clk) disable iff (rx_checks_off)
      keep && frame_word.kind != UP_HEADER |-> open_r);

  a_no_up_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_up_valid);

  a_up_word_held :
  assert property (@(posedge i_clk) disable iff (core_checks_off)
      o_up_valid && !i_up_ready && !o_up_flush |=> !o_up_valid || $stable(
      o_up_word
  ));

  // A stop of the crossing, as after a receive reset, drops the valid at once
  // and raises the flush in the next cycle
  a_up_drop_flushed :
  assert property (@(posedge i_clk) disable iff (core_checks_off)
      o_up_valid && !i_up_ready && !o_up_flush ##1 !o_up_valid |=> o_up_flush);

  // Receive clock still since the last core reset
  int   rx_edges;
  int   rx_edges_at_reset;
  logic rx_still;

  initial rx_edges = 0;

  always @(posedge i_rx_clk) begin
    rx_edges <= rx_edges + 1;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_edges_at_reset <= rx_edges;
    end
  end

  assign rx_still = rx_edges == rx_edges_at_reset;

  // Roles without the receive clock
  a_unaligned_outside_role :
  assert property (@(posedge i_clk) disable iff (core_checks_off) !core_enable |-> !o_aligned);

  a_still_domain_unseen :
  assert property (@(posedge i_clk) disable iff (core_checks_off)
      !core_enable && rx_still |-> !o_up_valid && !o_up_flush && !o_aligned &&
      !o_event_crc && !o_event_align && o_event_lane_ovf == '0);
`endif

endmodule
