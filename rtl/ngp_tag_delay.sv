// Fixed delay line for the schedule tag
module ngp_tag_delay
  import ngp_pkg::*;
#(
    parameter int DELAY = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  tag_t i_tag,
    output tag_t o_tag
);

  if (DELAY == 0) begin : g_wire
    assign o_tag = i_tag;
  end else begin : g_line
    tag_t stage_r[DELAY];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int i = 0; i < DELAY; i++) begin
          stage_r[i] <= '0;
        end
      end else begin
        stage_r[0] <= i_tag;
        for (int i = 1; i < DELAY; i++) begin
          stage_r[i] <= stage_r[i-1];
        end
      end
    end

    assign o_tag = stage_r[DELAY-1];
  end

  // Assertions
`ifndef SYNTHESIS
  initial begin
    assert (DELAY >= 0)
    else $fatal(1, "negative tag delay");
  end
`endif

endmodule
