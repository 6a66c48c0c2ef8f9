// Test top of four beam lanes, one per slot, and one adder tree, with flat vectors
module ngp_tb_beam_lane
  import ngp_pkg::*;
#(
    parameter int FIRST_ANTENNA = 0,
    parameter int FIRST_SLOT = 0,
    parameter int SECOND_ANTENNA = 6,
    parameter int SECOND_SLOT = 1,
    parameter int THIRD_ANTENNA = 9,
    parameter int THIRD_SLOT = 2,
    parameter int LAST_ANTENNA = NUM_ANT - 1,
    parameter int LAST_SLOT = NUM_SLOT - 1
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic [             $bits(tag_t)-1:0]                        tag_next,
    input  logic                                                        width,
    input  logic [          $bits(window_t)-1:0]                        window_x,
    input  logic [          $bits(window_t)-1:0]                        window_y,
    input  logic [       $bits(lane_load_t)-1:0]                        load,
    input  logic [       $bits(probe_req_t)-1:0]                        probe,
    output logic [                  NUM_POL-1:0][$bits(lane_out_t)-1:0] first_out,
    output logic                                                        first_contrib,
    output logic                                                        first_clamp,
    output logic [   $bits(probe_capture_t)-1:0]                        first_probe,
    output logic [                  NUM_POL-1:0][$bits(lane_out_t)-1:0] second_out,
    output logic                                                        second_contrib,
    output logic                                                        second_clamp,
    output logic [   $bits(probe_capture_t)-1:0]                        second_probe,
    output logic [                  NUM_POL-1:0][$bits(lane_out_t)-1:0] third_out,
    output logic                                                        third_contrib,
    output logic                                                        third_clamp,
    output logic [   $bits(probe_capture_t)-1:0]                        third_probe,
    output logic [                  NUM_POL-1:0][$bits(lane_out_t)-1:0] last_out,
    output logic                                                        last_contrib,
    output logic                                                        last_clamp,
    output logic [   $bits(probe_capture_t)-1:0]                        last_probe,
    input  logic [NUM_ANT*$bits(lane_out_t)-1:0]                        tree_lane,
    input  logic [                  NUM_ANT-1:0]                        tree_contrib,
    output logic [             $bits(sum_t)-1:0]                        tree_sum,
    output logic [                  COUNT_W-1:0]                        tree_count,
    output logic [                          7:0]                        lane_lat,
    output logic [                          7:0]                        tree_lat
);

  // The lanes see the tag one cycle after i_tag_next, as in the beamformer
  tag_t tag_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r <= tag_next;
    end
  end

  width_e width_setting;

  assign width_setting = width_e'(width);

  lane_out_t first_out_x;
  lane_out_t first_out_y;
  lane_out_t second_out_x;
  lane_out_t second_out_y;
  lane_out_t third_out_x;
  lane_out_t third_out_y;
  lane_out_t last_out_x;
  lane_out_t last_out_y;
  probe_capture_t first_capture;
  probe_capture_t second_capture;
  probe_capture_t third_capture;
  probe_capture_t last_capture;

  // A gate-level run holds the netlist of lane 0 alone, whose parameters
  // synthesis has fixed
`ifdef NGP_GATE_FIRST_LANE
  ngp_beam_lane u_first (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_tag_next(tag_next),
      .i_tag     (tag_r),
      .i_width   (width_setting),
      .i_window_x(window_x),
      .i_window_y(window_y),
      .i_load    (load),
      .i_probe   (probe),
      .o_out_x   (first_out_x),
      .o_out_y   (first_out_y),
      .o_contrib (first_contrib),
      .o_clamp   (first_clamp),
      .o_probe   (first_capture)
  );

  assign second_out_x = '0;
  assign second_out_y = '0;
  assign second_contrib = 1'b0;
  assign second_clamp = 1'b0;
  assign second_capture = '0;
  assign third_out_x = '0;
  assign third_out_y = '0;
  assign third_contrib = 1'b0;
  assign third_clamp = 1'b0;
  assign third_capture = '0;
  assign last_out_x = '0;
  assign last_out_y = '0;
  assign last_contrib = 1'b0;
  assign last_clamp = 1'b0;
  assign last_capture = '0;
`else
  ngp_beam_lane #(
      .ANTENNA(FIRST_ANTENNA),
      .SLOT   (FIRST_SLOT)
  ) u_first (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_tag_next(tag_next),
      .i_tag     (tag_r),
      .i_width   (width_setting),
      .i_window_x(window_x),
      .i_window_y(window_y),
      .i_load    (load),
      .i_probe   (probe),
      .o_out_x   (first_out_x),
      .o_out_y   (first_out_y),
      .o_contrib (first_contrib),
      .o_clamp   (first_clamp),
      .o_probe   (first_capture)
  );

  ngp_beam_lane #(
      .ANTENNA(SECOND_ANTENNA),
      .SLOT   (SECOND_SLOT)
  ) u_second (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_tag_next(tag_next),
      .i_tag     (tag_r),
      .i_width   (width_setting),
      .i_window_x(window_x),
      .i_window_y(window_y),
      .i_load    (load),
      .i_probe   (probe),
      .o_out_x   (second_out_x),
      .o_out_y   (second_out_y),
      .o_contrib (second_contrib),
      .o_clamp   (second_clamp),
      .o_probe   (second_capture)
  );

  ngp_beam_lane #(
      .ANTENNA(THIRD_ANTENNA),
      .SLOT   (THIRD_SLOT)
  ) u_third (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_tag_next(tag_next),
      .i_tag     (tag_r),
      .i_width   (width_setting),
      .i_window_x(window_x),
      .i_window_y(window_y),
      .i_load    (load),
      .i_probe   (probe),
      .o_out_x   (third_out_x),
      .o_out_y   (third_out_y),
      .o_contrib (third_contrib),
      .o_clamp   (third_clamp),
      .o_probe   (third_capture)
  );

  ngp_beam_lane #(
      .ANTENNA(LAST_ANTENNA),
      .SLOT   (LAST_SLOT)
  ) u_last (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_tag_next(tag_next),
      .i_tag     (tag_r),
      .i_width   (width_setting),
      .i_window_x(window_x),
      .i_window_y(window_y),
      .i_load    (load),
      .i_probe   (probe),
      .o_out_x   (last_out_x),
      .o_out_y   (last_out_y),
      .o_contrib (last_contrib),
      .o_clamp   (last_clamp),
      .o_probe   (last_capture)
  );
`endif

  assign first_out = {first_out_y, first_out_x};
  assign second_out = {second_out_y, second_out_x};
  assign third_out = {third_out_y, third_out_x};
  assign last_out = {last_out_y, last_out_x};
  assign first_probe = first_capture;
  assign second_probe = second_capture;
  assign third_probe = third_capture;
  assign last_probe = last_capture;

  sum_t sum;

  ngp_adder_tree u_tree (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_lane   (tree_lane),
      .i_contrib(tree_contrib),
      .o_sum    (sum),
      .o_count  (tree_count)
  );

  assign tree_sum = sum;
  assign lane_lat = 8'(LANE_LAT);
  assign tree_lat = 8'(TREE_LAT);

endmodule
