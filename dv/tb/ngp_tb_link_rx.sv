// Link receiver bench wrapper with flat port names for the cocotb drivers

module ngp_tb_link_rx
  import ngp_pkg::*;
(
    input  logic         rx_clk,
    input  logic         rx_rst_n,
    input  logic [511:0] rx_data,
    input  logic [  3:0] rx_ctrl,
    input  logic [  3:0] rx_valid,
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  1:0] role,
    input  logic [  3:0] position,
    output logic         up_valid,
    output logic [  1:0] up_kind,
    output logic [  7:0] up_seq,
    output logic         up_commit,
    output logic [511:0] up_data,
    output logic         up_flush,
    input  logic         up_ready,
    output logic         aligned,
    output logic         event_crc,
    output logic         event_align,
    output logic [  2:0] event_lane_ovf
);

  up_word_t up_word;

  ngp_link_rx dut (
      .i_rx_clk        (rx_clk),
      .i_rx_rst_n      (rx_rst_n),
      .i_rx_data       (rx_data),
      .i_rx_ctrl       (rx_ctrl),
      .i_rx_valid      (rx_valid),
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_role          (role_e'(role)),
      .i_position      (position),
      .o_up_valid      (up_valid),
      .o_up_word       (up_word),
      .o_up_flush      (up_flush),
      .i_up_ready      (up_ready),
      .o_aligned       (aligned),
      .o_event_crc     (event_crc),
      .o_event_align   (event_align),
      .o_event_lane_ovf(event_lane_ovf)
  );

  assign up_kind   = up_word.kind;
  assign up_seq    = up_word.seq;
  assign up_commit = up_word.commit;
  assign up_data   = up_word.data;

endmodule
