// Proof harness of the receiver's relock bound: four lanes and the search,
// fed by a transmitter model over lanes with fixed skew

module ngp_link_rx_relock_formal
  import ngp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Transmitter choices
    input logic i_tx_start,

    // Lane skews, taken in the first cycle
    input logic [NUM_LINK_LANE-1:0][1:0] i_skew,

    // Lane words before the link is clean
    input logic                          i_clean,
    input logic [NUM_LINK_LANE-1:0]      i_fault_valid,
    input logic [NUM_LINK_LANE-1:0][1:0] i_fault_kind,
    input logic [NUM_LINK_LANE-1:0][1:0] i_fault_age
);

  localparam int MAX_SKEW = 1;
  localparam int FRAME_COLUMNS = FRAME_DATA_COLUMNS + 1;
  localparam int ALIGN_INTERVAL = 3;

  // Relock bound: the 400 link cycles of the product, scaled by the sum it
  // was derived from (fill 128, frame 51, idle interval 64, frame 51 and
  // skew 32, 326 cycles in all) taken at these sizes, rounded up
  localparam int FILL = RX_LANE_DEPTH;
  localparam int RELOCK_CYCLES = ((FILL + 2 * FRAME_COLUMNS + ALIGN_INTERVAL + MAX_SKEW) * 400 + 325) / 326;

  typedef enum logic [1:0] {
    COLUMN_IDLE,
    COLUMN_ALIGN,
    COLUMN_DATA
  } column_e;

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
  end

  // Transmitter: frames of an ALIGN column and FRAME_DATA_COLUMNS data
  // columns when it likes, and an idle ALIGN column ALIGN_INTERVAL cycles
  // after the last ALIGN column
  logic    [               1:0] tx_left_r;
  logic    [               2:0] tx_since_r;
  logic    [               7:0] tx_seq_r;
  column_e                      tx_kind;
  logic                         tx_align;

  always_comb begin
    if (tx_left_r != '0) begin
      tx_kind = COLUMN_DATA;
    end else if (i_tx_start || 32'(tx_since_r) >= ALIGN_INTERVAL) begin
      tx_kind = COLUMN_ALIGN;
    end else begin
      tx_kind = COLUMN_IDLE;
    end
  end

  assign tx_align = tx_kind == COLUMN_ALIGN;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      tx_left_r  <= '0;
      tx_since_r <= '0;
      tx_seq_r   <= '0;
    end else begin
      if (tx_align) begin
        tx_left_r  <= 2'(FRAME_DATA_COLUMNS);
        tx_since_r <= 3'd1;
        tx_seq_r   <= tx_seq_r + 1'b1;
      end else begin
        if (tx_kind == COLUMN_DATA) begin
          tx_left_r <= tx_left_r - 1'b1;
        end
        if (32'(tx_since_r) < ALIGN_INTERVAL) begin
          tx_since_r <= tx_since_r + 1'b1;
        end
      end
    end
  end

  // Columns sent, newest first, and the number of the last ALIGN column
  column_e [MAX_SKEW:0]      sent_kind_r;
  logic    [MAX_SKEW:0][7:0] sent_seq_r;
  logic    [           7:0] last_seq_r;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      sent_kind_r <= {(MAX_SKEW + 1) {COLUMN_IDLE}};
      last_seq_r  <= '1;
    end else begin
      sent_kind_r <= {sent_kind_r[MAX_SKEW-1:0], tx_kind};
      sent_seq_r  <= {sent_seq_r[MAX_SKEW-1:0], tx_seq_r};
      if (tx_align) begin
        last_seq_r <= tx_seq_r;
      end
    end
  end

  // Lanes. Once clean, lane l carries the column sent skew[l] cycles ago.
  // Before that it carries nothing, IDLE, a data word or the ALIGN word of
  // one of the last three ALIGN columns, which covers corrupted, dropped,
  // inserted and repeated words and slips. A forged ALIGN word is left out.
  logic [NUM_LINK_LANE-1:0][1:0] skew_r;
  logic                          clean_r = 1'b0;
  logic                          clean;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      skew_r <= i_skew;
    end
    clean_r <= clean;
  end

  assign clean = clean_r || (started_r && i_clean);

  always_comb begin
    for (int lane = 0; lane < NUM_LINK_LANE; lane++) begin
      assume (32'(i_skew[lane]) <= MAX_SKEW);
      assume (i_fault_age[lane] != 2'd3);
    end
  end

  logic    [NUM_LINK_LANE-1:0]                  lane_valid;
  logic    [NUM_LINK_LANE-1:0]                  lane_ctrl;
  logic    [NUM_LINK_LANE-1:0][LANE_WORD_W-1:0] lane_data;
  column_e [NUM_LINK_LANE-1:0]                  lane_kind;
  logic    [NUM_LINK_LANE-1:0][            7:0] lane_seq;

  always_comb begin
    for (int lane = 0; lane < NUM_LINK_LANE; lane++) begin
      if (clean) begin
        lane_valid[lane] = 1'b1;
        lane_kind[lane]  = sent_kind_r[skew_r[lane]];
        lane_seq[lane]   = sent_seq_r[skew_r[lane]];
      end else begin
        lane_valid[lane] = i_fault_valid[lane];
        lane_kind[lane]  = i_fault_kind[lane] == 2'd3 ? COLUMN_DATA : column_e'(i_fault_kind[lane]);
        lane_seq[lane]   = last_seq_r - 8'(i_fault_age[lane]);
      end
      lane_ctrl[lane] = lane_kind[lane] != COLUMN_DATA;
      case (lane_kind[lane])
        COLUMN_IDLE: lane_data[lane] = LANE_WORD_W'(LINK_IDLE_CODE);
        COLUMN_ALIGN:
        lane_data[lane] = LANE_WORD_W'({~lane_seq[lane], lane_seq[lane], 8'(lane), LINK_ALIGN_CODE});
        default: lane_data[lane] = '0;
      endcase
    end
  end

  // Receiver: lanes and search as the link receiver connects them, enabled,
  // with the crossing always taking words
  logic [NUM_LINK_LANE-1:0]                  head_valid;
  logic [NUM_LINK_LANE-1:0]                  head_align;
  logic [NUM_LINK_LANE-1:0][            7:0] head_seq;
  logic [NUM_LINK_LANE-1:0][LANE_WORD_W-1:0] head_data;
  logic [NUM_LINK_LANE-1:0]                  pop;
  logic [NUM_LINK_LANE-1:0]                  skip;
  logic [NUM_LINK_LANE-1:0]                  overflow;
  logic                                      flush_lanes;
  logic                                      aligned;

  for (genvar lane = 0; lane < NUM_LINK_LANE; lane++) begin : g_lane
    ngp_link_rx_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (1'b1),
        .i_valid     (lane_valid[lane]),
        .i_ctrl      (lane_ctrl[lane]),
        .i_data      (lane_data[lane]),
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

  assign flush_lanes = |overflow;

  ngp_link_rx_search u_search (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (1'b1),
      .i_head_valid    (head_valid),
      .i_head_align    (head_align),
      .i_head_seq      (head_seq),
      .i_head_data     (head_data),
      .i_overflow      (flush_lanes),
      .o_pop           (pop),
      .o_skip          (skip),
      .i_hold          (1'b0),
      .o_column_valid  (),
      .o_column_align  (),
      .o_column_header (),
      .o_column_trailer(),
      .o_column_seq    (),
      .o_column_data   (),
      .o_release       (),
      .o_event_loss    (),
      .o_event_cut     (),
      .o_aligned       (aligned)
  );

  // Cycles since the link became clean
  localparam int CLEAN_W = $clog2(RELOCK_CYCLES + 1);

  logic [CLEAN_W-1:0] clean_cycles_r = '0;

  always_ff @(posedge i_clk) begin
    if (clean && 32'(clean_cycles_r) < RELOCK_CYCLES) begin
      clean_cycles_r <= clean_cycles_r + 1'b1;
    end
  end

  // Property
  always_comb begin
    if (started_r) begin
      p_relock : assert (32'(clean_cycles_r) < RELOCK_CYCLES || aligned);
    end
  end

endmodule
