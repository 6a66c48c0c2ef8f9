// Spectral-kurtosis flagging
module ngp_sk
  import ngp_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  width_e                             i_width,
    input  logic                               i_running,
    input  logic                               i_epoch_pending,
    input  tag_t                               i_tag,
    input  ingest_out_t                        i_data,
    input  sk_ctrl_t                           i_ctrl_active,
    input  sk_ctrl_t                           i_ctrl_shadow,
    input  sk_bounds_t                         i_bounds,
    input  sk_capture_req_t                    i_capture_req,
    output logic            [NUM_ANT_4BIT-1:0] o_flag,
    output sk_report_t                         o_report,
    output sk_capture_t                        o_capture
);

  logic unused;

  assign unused = ^{i_width, i_running, i_epoch_pending, i_tag, i_data, i_ctrl_active,
                    i_ctrl_shadow, i_bounds, i_capture_req};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_flag <= '0;
      o_report <= '0;
      o_capture <= '0;
    end
  end

endmodule
