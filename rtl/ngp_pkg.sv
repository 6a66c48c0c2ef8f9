// Nagpur-BF shared parameters and types
package ngp_pkg;

  // Array sizes
  localparam int NUM_ANT = 16;
  localparam int NUM_POL = 2;
  localparam int NUM_AP = NUM_ANT * NUM_POL;
  localparam int NUM_SLOT = 4;
  localparam int NUM_CTX = 8;
  localparam int NUM_BEAM = NUM_SLOT * NUM_CTX;
  localparam int NUM_PAIR = NUM_ANT * NUM_BEAM;
  localparam int NUM_ELEM = NUM_SLOT * NUM_POL;
  localparam int NUM_LANE_PAIR = NUM_ANT * NUM_SLOT;
  localparam int NUM_LANE = NUM_LANE_PAIR * NUM_POL;
  localparam int NUM_LINK_LANE = 4;

  // Widths
  localparam int TICK_W = 64;
  localparam int MODE_W = 2;
  localparam int SAMPLE_W = 8;
  localparam int COEF_W = 18;
  localparam int NUM_BRANCH = 4;
  localparam int NUM_TAP = 8;
  localparam int NUM_COEF = NUM_BRANCH * NUM_TAP;
  localparam int BRANCH_W = 20;
  localparam int WINDOW_DEPTH = 32;
  localparam int WINDOW_CENTRE = 16;
  localparam int MAX_OFFSET = 15;
  localparam int OFFSET_W = 8;
  localparam int RESIDUE_W = 32;
  localparam int MU_W = 16;
  localparam int STEP_W = 32;
  localparam int PHASE_W = 24;
  localparam int WEIGHT_W = 18;
  localparam int GAIN_W = 16;
  localparam int LANE_OUT_W = 16;
  localparam int SUM_W = 24;
  localparam int COUNT_W = 5;
  localparam int COUNT_SUM_W = 15;
  localparam int DELAY_W = 8;
  localparam int SCALE_MULT_W = 16;
  localparam int SCALE_SHIFT_W = 5;
  localparam int OUT_SAMPLE_W = 8;
  localparam int ROW_W = NUM_ELEM * 2 * SUM_W;
  localparam int COLUMN_W = 512;
  localparam int LANE_WORD_W = 128;
  localparam int AXIS_W = 512;
  localparam int TUSER_W = 96;
  localparam int REG_ADDR_W = 16;
  localparam int REG_DATA_W = 32;
  localparam int TBL_ADDR_W = 16;
  localparam int TBL_DATA_W = 64;
  localparam int TBL_ID_W = 4;
  localparam int COUNTER_W = 32;

  // 4-bit input. Antennas a and a + 16 share buffer a, the filters of AP
  // 2a + pol and the window entries, and part again at the lanes.
  localparam int SAMPLE_4BIT_W = 4;
  localparam int NUM_ANT_4BIT = 2 * NUM_ANT;
  localparam int NUM_AP_4BIT = NUM_ANT_4BIT * NUM_POL;
  localparam int NUM_BEAM_4BIT = NUM_BEAM / 2;
  localparam int BRANCH_HALVES = 2;
  localparam int BRANCH_HALF_W = 11;
  localparam int BRANCH_HALF_ROUND = 12;
  localparam int HALF_EXPAND_SHIFT = 8;
  localparam int BRANCH_FIELD_W = BRANCH_HALVES * BRANCH_HALF_W;
  localparam int WINDOW_ENTRY_W = NUM_BRANCH * 2 * BRANCH_FIELD_W + BRANCH_HALVES;
  localparam int TAIL_SUM_W = SUM_W + 1;
  localparam int COUNT_SUM_4BIT_W = COUNT_SUM_W + 1;
  localparam int PKT_HEADER_BEATS = 2;
  localparam int PKT_PAYLOAD_BEATS_4BIT = 8;
  localparam int PKT_BEATS_4BIT = PKT_HEADER_BEATS + PKT_PAYLOAD_BEATS_4BIT;
  localparam int PKT_ROWS_PER_BEAT_4BIT = 8;
  localparam int PKT_WIDTH_BIT = 42;

  // Time units in ticks
  localparam int SAMPLES_PER_BLOCK = 64;
  localparam int FRAME_TICKS = 64;
  localparam int EPOCH_ALIGN = 512;
  localparam int EPOCH_MIN_LEAD = 2048;
  localparam int SWITCH_MARGIN = 64;
  localparam int START_BOUNDARIES = 3;
  localparam int H_STEP = 256;
  localparam int FAR_FUTURE = 384;
  localparam int UP_SLOTS = 6;
  localparam int SKEW_ROWS = 4096;
  localparam int COARSE_DEPTH = 512;
  localparam int MAX_LEAD_SAMPLES = 256;
  localparam int PKT_BEATS = 18;
  localparam int OUT_FIFO_PACKETS = 4;
  localparam logic [31:0] PKT_MAGIC = 32'h4E47_5042;
  localparam logic [7:0] PKT_VERSION = 8'd1;

  // Roles
  typedef enum logic [1:0] {
    ROLE_SINGLE = 2'd0,
    ROLE_HEAD   = 2'd1,
    ROLE_MIDDLE = 2'd2,
    ROLE_TAIL   = 2'd3
  } role_e;

  // Input width, CTRL.WIDTH
  typedef enum logic {
    WIDTH_8BIT = 1'b0,
    WIDTH_4BIT = 1'b1
  } width_e;

  // Schedule tag: one per core cycle, travels with the data it describes.
  // tick advances by one per cycle while valid, except after a timebase load,
  // whose first tag has run, restart and staged clear; staged selects the
  // shadow value of every staged setting (pending epoch and tick >= epoch).
  typedef struct packed {
    logic valid;
    logic run;
    logic restart;
    logic staged;
    logic [MODE_W-1:0] mode;
    logic [TICK_W-1:0] tick;
  } tag_t;

  // Complex values
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } sample_t;

  typedef struct packed {
    logic signed [BRANCH_W-1:0] im;
    logic signed [BRANCH_W-1:0] re;
  } branch_t;

  typedef struct packed {
    logic signed [WEIGHT_W-1:0] im;
    logic signed [WEIGHT_W-1:0] re;
  } weight_t;

  typedef struct packed {
    logic signed [GAIN_W-1:0] im;
    logic signed [GAIN_W-1:0] re;
  } gain_t;

  typedef struct packed {
    logic signed [LANE_OUT_W-1:0] im;
    logic signed [LANE_OUT_W-1:0] re;
  } lane_out_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } sum_t;

  // History window entry: four branch fields and a flag per half. With 8-bit
  // input a field holds the branch output sign-extended and both flags are
  // equal; with 4-bit input it holds antenna a + 16 above antenna a.
  typedef struct packed {
    logic signed [BRANCH_FIELD_W-1:0] im;
    logic signed [BRANCH_FIELD_W-1:0] re;
  } branch_field_t;

  typedef struct packed {
    logic [BRANCH_HALVES-1:0] flag;
    branch_field_t [NUM_BRANCH-1:0] branch;
  } window_entry_t;

  typedef window_entry_t [WINDOW_DEPTH-1:0] window_t;

  // Ingest to branch filters, one sample of every AP on sample ticks
  typedef struct packed {
    logic strobe;
    logic missing_any;
    logic [NUM_AP-1:0][BRANCH_HALVES-1:0] flag;
    sample_t [NUM_AP-1:0] sample;
  } ingest_out_t;

  // Where a pair takes its delay state from
  typedef enum logic [1:0] {
    FROM_ORIGIN = 2'd0,
    FROM_SECOND = 2'd1,
    FROM_STORE  = 2'd2
  } pair_source_e;

  // Engine and phasor to lanes: one pair result per cycle
  typedef struct packed {
    logic valid;
    logic [TICK_W-1:0] tick;
    logic [$clog2(NUM_CTX)-1:0] ctx;
    logic [$clog2(NUM_ANT)-1:0] antenna;
    logic [$clog2(NUM_SLOT)-1:0] slot;
    logic table_valid;
    logic signed [OFFSET_W-1:0] offset;
    logic [RESIDUE_W-1:0] residue;
    logic signed [STEP_W-1:0] step;
    weight_t weight_x;
    weight_t weight_y;
  } lane_load_t;

  // Beam sums of one tick, element e = 2 * slot + pol
  typedef sum_t [NUM_ELEM-1:0] row_t;

  // Per-frame fields, valid with the last row of a frame
  typedef struct packed {
    logic input_missing;
    logic upstream_missing;
    logic [4:0] chips;
    logic [NUM_BEAM-1:0][COUNT_SUM_W-1:0] count_sum;
  } frame_info_t;

  // Upstream words from the link receiver, in order, through the crossing
  // FIFO: header, 48 payload columns, trailer, then the verdict
  typedef enum logic [1:0] {
    UP_HEADER  = 2'd0,
    UP_PAYLOAD = 2'd1,
    UP_TRAILER = 2'd2,
    UP_VERDICT = 2'd3
  } up_kind_e;

  typedef struct packed {
    up_kind_e kind;
    logic [7:0] seq;
    logic commit;
    logic [COLUMN_W-1:0] data;
  } up_word_t;

  // Link lane words and frames
  localparam int PAYLOAD_COLUMNS = 48;
  localparam int FRAME_DATA_COLUMNS = PAYLOAD_COLUMNS + 2;
  localparam int ALIGN_INTERVAL = 64;
  localparam int RX_LANE_DEPTH = 128;
  localparam int MAX_LANE_SKEW = 32;
  localparam int CRC_W = 32;
  localparam int CRC_SHORT_BYTES = 60;
  localparam logic [7:0] LINK_IDLE_CODE = 8'h07;
  localparam logic [7:0] LINK_ALIGN_CODE = 8'h78;

  // Input width in the frame header, bit 77 of the reserved field below
  localparam int LINK_WIDTH_BIT = 77;

  typedef struct packed {
    logic [COLUMN_W-1:LINK_WIDTH_BIT+1] reserved;
    width_e width;
    logic [3:0] position;
    logic input_missing;
    logic upstream_missing;
    logic [4:0] chips;
    logic [MODE_W-1:0] mode;
    logic [TICK_W-1:0] stamp;
  } link_header_t;

  // Frame descriptor, core to link transmit domain, written at a frame's last
  // row. A cancel entry stands for a frame cut at the aligner after `words` of
  // its columns had gone into the transmit FIFO.
  localparam int TX_FRAME_WORDS = PAYLOAD_COLUMNS + 1;

  typedef struct packed {
    logic cancel;
    logic [$clog2(TX_FRAME_WORDS+1)-1:0] words;
    width_e width;
    logic [3:0] position;
    logic input_missing;
    logic upstream_missing;
    logic [4:0] chips;
    logic [MODE_W-1:0] mode;
    logic [TICK_W-1:0] stamp;
  } link_tx_desc_t;

  // Probe request and capture
  typedef struct packed {
    logic armed;
    logic [$clog2(NUM_ANT)-1:0] antenna;
    logic [$clog2(NUM_SLOT)-1:0] slot;
    logic [TICK_W-1:0] tick;
  } probe_req_t;

  typedef struct packed {
    logic done;
    logic [$clog2(NUM_CTX)-1:0] ctx;
    logic table_valid;
    logic clamped;
    logic signed [OFFSET_W-1:0] offset;
    logic [MU_W-1:0] mu;
    weight_t weight_x;
    weight_t weight_y;
  } probe_capture_t;

  // Spectral-kurtosis flagging
  localparam int SK_M_LOG2_MIN = 8;
  localparam int SK_M_LOG2_MAX = 16;
  localparam int SK_M_LOG2_W = 5;
  localparam int SK_M_LOG2_RESET = 10;
  localparam int SK_POWER_W = 16;
  localparam int SK_S1_W = SK_M_LOG2_MAX + 16;
  localparam int SK_S2_W = SK_M_LOG2_MAX + 31;
  localparam int SK_BOUND_W = 18;
  localparam int SK_BOUND_FRAC = 16;
  localparam int SK_FLOOR_W = 16;
  localparam int SK_R_LOW_RESET = 0;
  localparam int SK_R_HIGH_RESET = (1 << SK_BOUND_W) - 1;
  localparam int SK_FLOOR_RESET = 1;
  localparam int SK_START_SAMPLES = 256;
  localparam int SK_COPY_LAG = 16;
  localparam int SK_DECISION_LAT = 128;
  localparam int SK_REPORT_LAG = 10;
  localparam int NUM_SK_AP = NUM_AP_4BIT;
  localparam int SK_AP_W = $clog2(NUM_SK_AP);

  typedef struct packed {
    logic [SK_M_LOG2_W-1:0] m_log2;
    logic enable;
  } sk_ctrl_t;

  typedef struct packed {
    logic [SK_BOUND_W-1:0] r_low;
    logic [SK_BOUND_W-1:0] r_high;
    logic [SK_FLOOR_W-1:0] floor;
  } sk_bounds_t;

  // Capture request from the control unit. arm is a one-cycle strobe in the
  // cycle after the SK_CAP_ARM write's handshake, and ap and tick hold the
  // values SK_CAP_SEL and SK_CAP_TICK have in that cycle.
  typedef struct packed {
    logic arm;
    logic [SK_AP_W-1:0] ap;
    logic [TICK_W-1:0] tick;
  } sk_capture_req_t;

  typedef struct packed {
    logic tested;
    logic low;
    logic high;
    logic floor;
  } sk_outcome_t;

  // A completed capture, valid with done for one cycle
  typedef struct packed {
    logic done;
    sk_outcome_t outcome;
    logic [SK_S1_W-1:0] s1;
    logic [SK_S2_W-1:0] s2;
    logic [TICK_W-1:0] block_tick;
  } sk_capture_t;

  // Decision report towards the registers. The control unit registers every
  // field, so report (a one-cycle strobe with out_of_band, for SK_CNT and the
  // interrupt), flagged (the level SK_FLAGGED shows) and a capture's done are
  // driven in the cycle before the first read that must see them, that is
  // TB = B + SK_DECISION_LAT + SK_REPORT_LAG - 1 for a decision and
  // TB = E + SK_REPORT_LAG - 1 for a clear at an epoch.
  typedef struct packed {
    logic report;
    logic [NUM_ANT_4BIT-1:0] out_of_band;
    logic [NUM_ANT_4BIT-1:0] flagged;
  } sk_report_t;

  // Event strobes into the counters, one cycle each
  typedef struct packed {
    logic in_late;
    logic in_early;
    logic in_ts;
    logic [$clog2(NUM_ANT_4BIT+1)-1:0] underrun;
    logic [$clog2(NUM_LANE_PAIR+1)-1:0] clamp;
    logic [$clog2(NUM_AP_4BIT+1)-1:0] bf_sat;
    logic rx_crc;
    logic rx_align;
    logic [2:0] rx_lane_ovf;
    logic up_missing;
    logic up_stale;
    logic up_full;
    logic up_mode;
    logic up_match;
    logic tx_drop;
    logic pkt_drop;
    logic pkt_sent;
    logic frame_out;
  } events_t;

  // Interrupt bits
  localparam int IRQ_IN_LATE = 0;
  localparam int IRQ_IN_EARLY = 1;
  localparam int IRQ_IN_TS = 2;
  localparam int IRQ_CLAMP = 3;
  localparam int IRQ_SWITCH_LATE = 4;
  localparam int IRQ_RX_ALIGN = 5;
  localparam int IRQ_RX_CRC = 6;
  localparam int IRQ_UP_MISSING = 7;
  localparam int IRQ_TX_DROP = 8;
  localparam int IRQ_PKT_DROP = 9;
  localparam int IRQ_SK_FLAG = 10;
  localparam int NUM_IRQ = 11;

  // Reset Farrow coefficients, h[r][k] at index 8r + k
  function automatic logic signed [COEF_W-1:0] farrow_reset(input int index);
    case (index)
      3: return 18'sd65536;
      10: return -18'sd21845;
      11: return -18'sd32768;
      12: return 18'sd65536;
      13: return -18'sd10923;
      18: return 18'sd32768;
      19: return -18'sd65536;
      20: return 18'sd32768;
      26: return -18'sd10923;
      27: return 18'sd32768;
      28: return -18'sd32768;
      29: return 18'sd10923;
      default: return '0;
    endcase
  endfunction

  // Pipeline positions in core cycles. The control unit issues the schedule
  // tag SCHED_LEAD ticks ahead of the timebase; the top delays it for each
  // consumer from these latencies.
  localparam int SCHED_LEAD = 64;
  localparam int INGEST_READ_LAG = 6;
  localparam int INGEST_LAT = 4;
  localparam int BF_LAT = 5;
  localparam int LANE_LAT = 10;
  localparam int TREE_LAT = 2;
  localparam int LANE_LAG = INGEST_READ_LAG + INGEST_LAT + BF_LAT;
  localparam int ENGINE_LAT = 28;
  localparam int ALIGN_LAT = 10;
  localparam int TAIL_LAT = 73;
  // From a lane's offset check to the beamformer's clamp count
  localparam int CLAMP_LAG = 3;
  // From the coarse delay read to the beamformer's branch saturation count:
  // the filter's rounding stage and two counting stages after the ingest
  localparam int BF_SAT_LAG = INGEST_LAT + BF_LAT + 1;
  localparam int OUT_LATENCY = INGEST_READ_LAG + INGEST_LAT + BF_LAT + LANE_LAT + TREE_LAT + 1 +
      ALIGN_LAT + TAIL_LAT;

endpackage
