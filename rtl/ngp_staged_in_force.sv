// Staged bit of a tag as seen at the stage where it picks a staged setting
//
// Tags tagged staged for an epoch are still in flight when the epoch ends,
// and the control unit then offers the merged active copy on its shadow
// outputs. A new epoch can be armed before the last of them reaches this
// stage, and the shadow outputs then carry the new epoch's values. We mark the
// rest of the staged run at this stage as stale from the end of the epoch, so
// that those ticks take the active copy, which holds their epoch's values.
// A timebase load ends the epoch as well, and its idle tag clears the mark.
// That is safe because tags issued after a load are staged only for an epoch
// armed after it, and tags of the old timebase that reach a stage after the
// load are not handled.
module ngp_staged_in_force (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_epoch_pending,
    input  logic i_staged,
    input  logic i_restart,
    output logic o_staged
);

  logic pending_r;
  logic stale_r;
  logic epoch_end;

  assign epoch_end = pending_r && !i_epoch_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      stale_r   <= 1'b0;
    end else begin
      pending_r <= i_epoch_pending;
      stale_r   <= (stale_r || epoch_end) && i_staged;
    end
  end

  assign o_staged = i_staged && !stale_r;

  // Assertions
`ifndef SYNTHESIS
  a_stale_run_before_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r && i_staged |-> !i_restart)
  else $error("the restart of a new epoch was taken for a tick of the epoch that ended");
`endif

endmodule
