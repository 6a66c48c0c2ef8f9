// Proof harness of the CRC unit against the bitwise reference, for whole
// columns as the deframer feeds them

module ngp_crc32_formal
  import ngp_pkg::*;
  import ngp_crc32_reference_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_valid,
    input logic                i_first,
    input logic                i_short,
    input logic [COLUMN_W-1:0] i_data
);

  logic             crc_valid;
  logic [CRC_W-1:0] crc;

  ngp_crc32 u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_short(i_short),
      .i_data (i_data),
      .o_valid(crc_valid),
      .o_crc  (crc)
  );

  // Start in reset, whole columns only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!(i_valid && i_short));
  end

  // Reference in two stages as the unit has them. The CRC is linear in
  // register and data, so the first stage steps the column into a zero
  // register and the second adds the stepped register.
  logic        accept;
  logic        accept1_r = 1'b0;
  logic        first1_r;
  logic [31:0] term1_r;
  logic        accept2_r = 1'b0;
  logic        known_r = 1'b0;
  logic [31:0] state_r;

  assign accept = i_valid && i_rst_n;

  always_ff @(posedge i_clk) begin
    accept1_r <= accept;
    if (i_valid) begin
      first1_r <= i_first;
      term1_r  <= column_term(i_data);
    end
  end

  always_ff @(posedge i_clk) begin
    accept2_r <= accept1_r && i_rst_n;
    if (accept1_r) begin
      state_r <= (first1_r ? INIT_STEPPED : state_step(state_r)) ^ term1_r;
      known_r <= known_r || first1_r;
    end
  end

  // Properties: the output is valid two cycles after each accepted column
  // and then carries the inverted register over every column since the last
  // first one. The rest are induction helpers that hold the unit's stages to
  // the reference's.
  always_comb begin
    if (started_r) begin
      p_crc_valid : assert (crc_valid == accept2_r);
      p_crc_value : assert (!(crc_valid && known_r) || crc == ~state_r);
      p_stage1_in_step : assert (u_dut.valid1_r == accept1_r);
      if (u_dut.valid1_r) begin
        p_first_in_step : assert (u_dut.first1_r == first1_r && !u_dut.short1_r);
        p_term_in_step : assert (u_dut.term1_r == term1_r);
      end
      p_state_in_step : assert (!known_r || u_dut.state2_r == state_r);
    end
  end

endmodule
