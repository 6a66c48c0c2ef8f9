// CRC-32 of the link frames, one 512-bit column per cycle.
//
// The bits of a column enter in the order of zlib's reflected CRC, bit 0 of
// byte 0 first. The data term of a column is formed in the first stage and
// the state is stepped in the second, so the feedback path holds only the
// 32x32 state matrix. A short column covers its first SHORT_BYTES bytes.
//
// A short column is taken as a whole one with its last bytes zero, whose term
// is the full term minus that of the last bytes. The state step then takes the
// term back over the zero bits with the inverse step matrix. The short flag
// thus stays off the XOR trees.
module ngp_crc32
  import ngp_pkg::*;
#(
    parameter int SHORT_BYTES = CRC_SHORT_BYTES
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  logic                i_first,
    input  logic                i_short,
    input  logic [COLUMN_W-1:0] i_data,
    output logic                o_valid,
    output logic [   CRC_W-1:0] o_crc
);

  localparam int SHORT_BITS = 8 * SHORT_BYTES;
  localparam int TAIL_BITS = COLUMN_W - SHORT_BITS;
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = '1;

  typedef logic [CRC_W-1:0][COLUMN_W-1:0] data_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;

  // One step with a zero data bit
  function automatic logic [CRC_W-1:0] step(logic [CRC_W-1:0] state);
    return (state >> 1) ^ (state[0] ? POLY : '0);
  endfunction

  // Inverse of one step. The top bit after a step is the bit that left
  // at the bottom, because the polynomial has its top bit set.
  function automatic logic [CRC_W-1:0] unstep(logic [CRC_W-1:0] state);
    logic [CRC_W-2:0] low;
    low = state[CRC_W-2:0] ^ (state[CRC_W-1] ? POLY[CRC_W-2:0] : '0);
    return {low, state[CRC_W-1]};
  endfunction

  // Row j holds the data bits that reach state bit j after a message of the
  // given length. The last bit in sees one step, each earlier one a step more.
  function automatic data_matrix_t data_matrix(int bits);
    data_matrix_t matrix;
    logic [CRC_W-1:0] column;
    for (int row = 0; row < CRC_W; row++) begin
      matrix[row] = '0;
    end
    column = POLY;
    for (int bit_index = bits - 1; bit_index >= 0; bit_index--) begin
      for (int row = 0; row < CRC_W; row++) begin
        matrix[row][bit_index] = column[row];
      end
      column = step(column);
    end
    return matrix;
  endfunction

  // Row j holds the state bits that reach state bit j over the same length
  function automatic state_matrix_t state_matrix(int bits);
    state_matrix_t matrix;
    logic [CRC_W-1:0] column;
    for (int col = 0; col < CRC_W; col++) begin
      column = CRC_W'(1) << col;
      for (int count = 0; count < bits; count++) begin
        column = step(column);
      end
      for (int row = 0; row < CRC_W; row++) begin
        matrix[row][col] = column[row];
      end
    end
    return matrix;
  endfunction

  // The same for steps taken back
  function automatic state_matrix_t unstep_matrix(int bits);
    state_matrix_t matrix;
    logic [CRC_W-1:0] column;
    for (int col = 0; col < CRC_W; col++) begin
      column = CRC_W'(1) << col;
      for (int count = 0; count < bits; count++) begin
        column = unstep(column);
      end
      for (int row = 0; row < CRC_W; row++) begin
        matrix[row][col] = column[row];
      end
    end
    return matrix;
  endfunction

  function automatic logic [CRC_W-1:0] apply(state_matrix_t matrix, logic [CRC_W-1:0] state);
    logic [CRC_W-1:0] result;
    for (int row = 0; row < CRC_W; row++) begin
      result[row] = ^(matrix[row] & state);
    end
    return result;
  endfunction

  localparam data_matrix_t DATA_FULL = data_matrix(COLUMN_W);
  localparam state_matrix_t STATE_FULL = state_matrix(COLUMN_W);
  localparam state_matrix_t STATE_SHORT = state_matrix(SHORT_BITS);
  localparam state_matrix_t UNSTEP_TAIL = unstep_matrix(TAIL_BITS);
  localparam logic [CRC_W-1:0] INIT_FULL = apply(STATE_FULL, INIT);
  localparam logic [CRC_W-1:0] INIT_SHORT = apply(STATE_SHORT, INIT);

  logic             valid1_r;
  logic             first1_r;
  logic             short1_r;
  logic [CRC_W-1:0] term1_r;
  logic [CRC_W-1:0] term_tail;
  logic [CRC_W-1:0] term_full;
  logic [CRC_W-1:0] term;
  logic             valid2_r;
  logic [CRC_W-1:0] state2_r;
  logic [CRC_W-1:0] state_nxt;

  // Stage 1: data term
  always_comb begin
    for (int row = 0; row < CRC_W; row++) begin
      term_full[row] = ^(i_data & DATA_FULL[row]);
      term_tail[row] = ^(i_data[COLUMN_W-1:SHORT_BITS] & DATA_FULL[row][COLUMN_W-1:SHORT_BITS]);
    end
    term = i_short ? term_full ^ term_tail : term_full;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      first1_r <= i_first;
      short1_r <= i_short;
      term1_r  <= term;
    end
  end

  // Stage 2: state step
  always_comb begin
    if (first1_r) begin
      state_nxt = short1_r ? INIT_SHORT ^ apply(UNSTEP_TAIL, term1_r) : INIT_FULL ^ term1_r;
    end else if (short1_r) begin
      state_nxt = apply(STATE_SHORT, state2_r) ^ apply(UNSTEP_TAIL, term1_r);
    end else begin
      state_nxt = apply(STATE_FULL, state2_r) ^ term1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      state2_r <= state_nxt;
    end
  end

  assign o_valid = valid2_r;
  assign o_crc   = ~state2_r;

  // Assertions
  if (SHORT_BYTES < 1 || SHORT_BYTES >= COLUMN_W / 8) begin : g_short_check
    $error("ngp_crc32 needs a short column shorter than a whole one");
  end

`ifndef SYNTHESIS
  // Simulation may start from random state, so the checks start at the first
  // reset.
  bit   checks_on_r;
  logic checks_off;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  assign checks_off = !i_rst_n || !checks_on_r;

  a_valid_follows :
  assert property (@(posedge i_clk) disable iff (checks_off) i_valid |=> ##1 o_valid);

  a_known_inputs :
  assert property (@(posedge i_clk) disable iff (checks_off) i_valid |-> !$isunknown(
      {i_first, i_short}
  ));
`endif

endmodule
