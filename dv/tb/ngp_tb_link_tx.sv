// Testbench top for the link transmitter, with flat ports for the cocotb drivers

module ngp_tb_link_tx
  import ngp_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [                          1:0] role,
    input  logic [                          3:0] position,
    input  logic                                 width,
    input  logic [             $bits(tag_t)-1:0] row_tag,
    input  logic [                    ROW_W-1:0] row,
    input  logic [      $bits(frame_info_t)-1:0] frame,
    output logic                                 tx_drop,
    input  logic                                 tx_clk,
    input  logic                                 tx_rst_n,
    output logic [NUM_LINK_LANE*LANE_WORD_W-1:0] tx_data,
    output logic [            NUM_LINK_LANE-1:0] tx_ctrl,
    output logic [            NUM_LINK_LANE-1:0] tx_valid
);

  ngp_link_tx dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_role    (role_e'(role)),
      .i_width   (width_e'(width)),
      .i_position(position),
      .i_row_tag (row_tag),
      .i_row     (row),
      .i_frame   (frame),
      .o_tx_drop (tx_drop),
      .i_tx_clk  (tx_clk),
      .i_tx_rst_n(tx_rst_n),
      .o_tx_data (tx_data),
      .o_tx_ctrl (tx_ctrl),
      .o_tx_valid(tx_valid)
  );

endmodule
