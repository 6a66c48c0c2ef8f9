// Timebase, schedule tag, epochs and staged settings of the control unit.
//
// We keep the 64-bit timebase and issue the schedule tag SCHED_LEAD ticks
// ahead of it, so every unit gets its tick, mode and staged-select bit from
// one place. Staged settings live here as shadow and active copies; units pick
// per tag, and the copies merge when the tail reports that the epoch tick has
// passed, or at a timebase load. Register writes arrive decoded from the
// register file.
module ngp_ctrl_time
  import ngp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sync,
    input logic i_enable,

    // Register writes
    input logic [           7:2] i_write_addr,
    input logic [REG_DATA_W-1:0] i_write_data,
    input logic                  i_write_tb_load_lo,
    input logic                  i_write_tb_load_hi,
    input logic                  i_write_tb_arm,
    input logic                  i_write_epoch_lo,
    input logic                  i_write_epoch_hi,
    input logic                  i_write_epoch_arm,
    input logic                  i_write_mode,
    input logic                  i_write_delay,
    input logic                  i_write_farrow,
    input logic                  i_write_scale,
    input logic                  i_write_sk_ctrl,

    // Timebase and run state
    output logic [TICK_W-1:0] o_tb,
    output logic              o_tb_running,
    output logic              o_tb_armed,
    output logic [TICK_W-1:0] o_tb_load,
    output logic              o_running,
    output logic              o_accept,
    output logic [TICK_W-1:0] o_start_tick,
    output tag_t              o_sched,

    // Staged settings
    output logic                                     o_epoch_pending,
    output logic     [      TICK_W-1:0]              o_epoch_tick,
    output logic                                     o_epoch_arm_ok,
    output logic     [      MODE_W-1:0]              o_mode_active,
    output logic     [      MODE_W-1:0]              o_mode_shadow,
    output logic     [      MODE_W-1:0]              o_mode_written,
    output logic     [NUM_ANT_4BIT-1:0][DELAY_W-1:0] o_delay_active,
    output logic     [NUM_ANT_4BIT-1:0][DELAY_W-1:0] o_delay_shadow,
    output logic     [NUM_ANT_4BIT-1:0][DELAY_W-1:0] o_delay_written,
    output logic     [    NUM_COEF-1:0][ COEF_W-1:0] o_coef_active,
    output logic     [    NUM_COEF-1:0][ COEF_W-1:0] o_coef_shadow,
    output logic     [    NUM_COEF-1:0][ COEF_W-1:0] o_coef_written,
    output logic     [  2*NUM_BEAM-1:0][       20:0] o_scale_active,
    output logic     [  2*NUM_BEAM-1:0][       20:0] o_scale_shadow,
    output logic     [  2*NUM_BEAM-1:0][       20:0] o_scale_written,
    output sk_ctrl_t                                 o_sk_ctrl_active,
    output sk_ctrl_t                                 o_sk_ctrl_shadow,
    output sk_ctrl_t                                 o_sk_ctrl_written,
    input  logic                                     i_epoch_passed
);

  localparam int EPOCH_ALIGN_W = $clog2(EPOCH_ALIGN);
  localparam int TICK_HALF_W = TICK_W / 2;
  localparam logic [TICK_HALF_W-1:0] TICK_LOW_LAST = '1;
  localparam logic [20:0] SCALE_RESET = 21'h07_0001;
  localparam sk_ctrl_t SK_CTRL_RESET = '{m_log2: SK_M_LOG2_W'(SK_M_LOG2_RESET), enable: 1'b0};
  localparam int SK_M_LSB = 8;

  // Timebase and schedule state
  logic [TICK_W-1:0] tb_r;
  logic tb_running_r;
  logic tb_armed_r;
  logic [TICK_W-1:0] tb_load_r;
  logic [TICK_W-1:0] tb_load_lead_r;
  logic [TICK_W-1:0] tb_epoch_limit_r;
  logic tb_load_now;

  logic accept;
  logic load_stop_r;
  logic running;
  logic started_r;
  logic [TICK_W-1:0] start_tick_r;
  logic [TICK_W-1:0] start_before_r;

  tag_t sched_r;
  logic sched_carry_r;
  logic sched_run_nxt;
  logic sched_restart_nxt;
  logic sched_staged_nxt;

  // Staged settings
  logic staged_write_ok;
  logic epoch_arm_ok;
  logic epoch_pending_r;
  logic epoch_end;
  logic [TICK_W-1:0] epoch_tick_r;
  logic [TICK_W-1:0] epoch_before_r;
  logic [MODE_W-1:0] mode_active_r;
  logic [MODE_W-1:0] mode_shadow_r;
  logic [NUM_ANT_4BIT-1:0][DELAY_W-1:0] delay_active_r;
  logic [NUM_ANT_4BIT-1:0][DELAY_W-1:0] delay_shadow_r;
  logic [NUM_COEF-1:0][COEF_W-1:0] coef_active_r;
  logic [NUM_COEF-1:0][COEF_W-1:0] coef_shadow_r;
  logic [2*NUM_BEAM-1:0][20:0] scale_active_r;
  logic [2*NUM_BEAM-1:0][20:0] scale_shadow_r;
  sk_ctrl_t sk_ctrl_active_r;
  sk_ctrl_t sk_ctrl_shadow_r;
  sk_ctrl_t sk_ctrl_data;

  // Timebase load
  assign tb_load_now = tb_armed_r && i_sync && !i_write_tb_arm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_r <= '0;
      tb_running_r <= 1'b0;
      tb_armed_r <= 1'b0;
      tb_load_r <= '0;
    end else begin
      if (tb_load_now) begin
        tb_r <= tb_load_r;
        tb_running_r <= 1'b1;
        tb_armed_r <= 1'b0;
      end else begin
        if (tb_running_r) begin
          tb_r <= tb_r + 1'b1;
        end
        if (i_write_tb_arm) begin
          tb_armed_r <= i_write_data[0];
        end
      end
      if (i_write_tb_load_lo) begin
        tb_load_r[31:0] <= i_write_data;
      end
      if (i_write_tb_load_hi) begin
        tb_load_r[63:32] <= i_write_data;
      end
    end
  end

  // Precomputed sums, kept off the write and load paths
  always_ff @(posedge i_clk) begin
    tb_load_lead_r   <= tb_load_r + TICK_W'(SCHED_LEAD);
    tb_epoch_limit_r <= tb_r + TICK_W'(EPOCH_MIN_LEAD + 1);
    epoch_before_r   <= epoch_tick_r - 1'b1;
  end

  // A load while running stops the old run in the next cycle, which is also
  // the new run's first cycle. The input is accepted in both runs, so accept
  // stays high through the load while running drops for the stop cycle only.
  assign accept  = i_enable && tb_running_r;
  assign running = accept && !load_stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_stop_r <= 1'b0;
    end else begin
      load_stop_r <= tb_load_now && tb_running_r;
    end
  end

  // Start tick, taken from TB in the first cycle of a run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      start_tick_r <= '0;
      start_before_r <= '0;
    end else if (!accept || tb_load_now) begin
      started_r <= 1'b0;
    end else if (!started_r) begin
      started_r <= 1'b1;
      start_tick_r <= {
        tb_r[TICK_W-1:EPOCH_ALIGN_W] + (TICK_W - EPOCH_ALIGN_W)'(START_BOUNDARIES),
        EPOCH_ALIGN_W'(0)
      };
      start_before_r <= {
        tb_r[TICK_W-1:EPOCH_ALIGN_W] + (TICK_W - EPOCH_ALIGN_W)'(START_BOUNDARIES - 1),
        {EPOCH_ALIGN_W{1'b1}}
      };
    end
  end

  // Schedule tag, SCHED_LEAD ticks ahead of the timebase. epoch_before_r
  // trails the epoch register by a cycle, which is safe because an arm is
  // always a later write than the epoch tick it uses.
  assign sched_run_nxt = running && started_r && sched_r.tick >= start_before_r;
  assign sched_restart_nxt = (running && started_r && sched_r.tick == start_before_r) ||
      (epoch_pending_r && sched_r.tick == epoch_before_r);
  assign sched_staged_nxt = epoch_pending_r && sched_r.tick >= epoch_before_r;

  // The tick counts in two halves to keep a 64-bit carry chain out of the
  // cycle. sched_carry_r is set while the low half is all ones, one cycle
  // before that half wraps, and then steps the high half.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_r <= '0;
      sched_carry_r <= 1'b0;
    end else if (tb_load_now) begin
      sched_r.valid <= 1'b1;
      sched_r.run <= 1'b0;
      sched_r.restart <= 1'b0;
      sched_r.staged <= 1'b0;
      sched_r.mode <= mode_active_r;
      sched_r.tick <= tb_load_lead_r;
      sched_carry_r <= tb_load_lead_r[TICK_HALF_W-1:0] == TICK_LOW_LAST;
    end else if (tb_running_r) begin
      sched_r.valid <= 1'b1;
      sched_r.run <= sched_run_nxt;
      sched_r.restart <= sched_restart_nxt;
      sched_r.staged <= sched_staged_nxt;
      sched_r.mode <= sched_staged_nxt ? mode_shadow_r : mode_active_r;
      sched_r.tick[TICK_HALF_W-1:0] <= sched_r.tick[TICK_HALF_W-1:0] + 1'b1;
      if (sched_carry_r) begin
        sched_r.tick[TICK_W-1:TICK_HALF_W] <= sched_r.tick[TICK_W-1:TICK_HALF_W] + 1'b1;
      end
      sched_carry_r <= sched_r.tick[TICK_HALF_W-1:0] == TICK_LOW_LAST - 1'b1;
    end
  end

  // Epoch arm and merge of the staged settings. A timebase load ends the
  // epoch at once, so no tag issued after the load is staged for it, and an
  // arm in the load cycle is refused because it was checked against the old
  // timebase.
  assign staged_write_ok = !epoch_pending_r;
  assign epoch_arm_ok = tb_running_r && !tb_load_now && !epoch_pending_r &&
      epoch_tick_r[EPOCH_ALIGN_W-1:0] == '0 && epoch_tick_r >= tb_epoch_limit_r;
  assign epoch_end = epoch_pending_r && (i_epoch_passed || tb_load_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_pending_r <= 1'b0;
      epoch_tick_r <= '0;
    end else begin
      if (i_write_epoch_arm && i_write_data[0] && epoch_arm_ok) begin
        epoch_pending_r <= 1'b1;
      end else if (epoch_end) begin
        epoch_pending_r <= 1'b0;
      end
      if (i_write_epoch_lo && staged_write_ok) begin
        epoch_tick_r[31:0] <= i_write_data;
      end
      if (i_write_epoch_hi && staged_write_ok) begin
        epoch_tick_r[63:32] <= i_write_data;
      end
    end
  end

  // Shadow writes also set the active copy while the timebase is stopped
  assign sk_ctrl_data = '{m_log2: i_write_data[SK_M_LSB+:SK_M_LOG2_W], enable: i_write_data[0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_active_r <= '0;
      mode_shadow_r <= '0;
      sk_ctrl_active_r <= SK_CTRL_RESET;
      sk_ctrl_shadow_r <= SK_CTRL_RESET;
      delay_active_r <= '0;
      delay_shadow_r <= '0;
      for (int i = 0; i < NUM_COEF; i++) begin
        coef_active_r[i] <= farrow_reset(i);
        coef_shadow_r[i] <= farrow_reset(i);
      end
      for (int i = 0; i < 2 * NUM_BEAM; i++) begin
        scale_active_r[i] <= SCALE_RESET;
        scale_shadow_r[i] <= SCALE_RESET;
      end
    end else if (epoch_pending_r) begin
      if (epoch_end) begin
        mode_active_r <= mode_shadow_r;
        delay_active_r <= delay_shadow_r;
        coef_active_r <= coef_shadow_r;
        scale_active_r <= scale_shadow_r;
        sk_ctrl_active_r <= sk_ctrl_shadow_r;
      end
    end else begin
      if (i_write_sk_ctrl) begin
        sk_ctrl_shadow_r <= sk_ctrl_data;
        if (!tb_running_r) begin
          sk_ctrl_active_r <= sk_ctrl_data;
        end
      end
      if (i_write_mode) begin
        mode_shadow_r <= i_write_data[MODE_W-1:0];
        if (!tb_running_r) begin
          mode_active_r <= i_write_data[MODE_W-1:0];
        end
      end
      if (i_write_delay) begin
        delay_shadow_r[i_write_addr[6:2]] <= i_write_data[DELAY_W-1:0];
        if (!tb_running_r) begin
          delay_active_r[i_write_addr[6:2]] <= i_write_data[DELAY_W-1:0];
        end
      end
      if (i_write_farrow) begin
        coef_shadow_r[i_write_addr[6:2]] <= i_write_data[COEF_W-1:0];
        if (!tb_running_r) begin
          coef_active_r[i_write_addr[6:2]] <= i_write_data[COEF_W-1:0];
        end
      end
      if (i_write_scale) begin
        scale_shadow_r[i_write_addr[7:2]] <= i_write_data[20:0];
        if (!tb_running_r) begin
          scale_active_r[i_write_addr[7:2]] <= i_write_data[20:0];
        end
      end
    end
  end

  // Outputs
  assign o_tb = tb_r;
  assign o_tb_running = tb_running_r;
  assign o_tb_armed = tb_armed_r;
  assign o_tb_load = tb_load_r;
  assign o_running = running;
  assign o_accept = accept;
  assign o_start_tick = start_tick_r;
  assign o_sched = sched_r;
  assign o_epoch_pending = epoch_pending_r;
  assign o_epoch_tick = epoch_tick_r;
  assign o_epoch_arm_ok = epoch_arm_ok;
  assign o_mode_active = mode_active_r;
  assign o_delay_active = delay_active_r;
  assign o_coef_active = coef_active_r;
  assign o_scale_active = scale_active_r;
  assign o_mode_written = mode_shadow_r;
  assign o_delay_written = delay_shadow_r;
  assign o_coef_written = coef_shadow_r;
  assign o_scale_written = scale_shadow_r;
  assign o_sk_ctrl_active = sk_ctrl_active_r;
  assign o_sk_ctrl_written = sk_ctrl_shadow_r;

  // Rows tagged staged can still be in flight when the epoch clears, and the
  // shadows may be rewritten at once, so they see the merged active copy then
  assign o_mode_shadow = epoch_pending_r ? mode_shadow_r : mode_active_r;
  assign o_delay_shadow = epoch_pending_r ? delay_shadow_r : delay_active_r;
  assign o_coef_shadow = epoch_pending_r ? coef_shadow_r : coef_active_r;
  assign o_scale_shadow = epoch_pending_r ? scale_shadow_r : scale_active_r;
  assign o_sk_ctrl_shadow = epoch_pending_r ? sk_ctrl_shadow_r : sk_ctrl_active_r;

  // Assertions
`ifndef SYNTHESIS
  // A load, also one while running, sets the tick of the next cycle
  a_tick_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_sched.valid && $past(
      o_sched.valid
  ) && !$past(
      tb_load_now
  ) |-> o_sched.tick == $past(
      o_sched.tick
  ) + 1'b1);
  // Units downstream skip their tick check on a tag like this
  a_load_tag_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      tb_load_now
  ) |-> !o_sched.run && !o_sched.restart && !o_sched.staged);
  a_load_ends_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      tb_load_now
  ) |-> !epoch_pending_r && !o_sched.staged);
  a_staged_only_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $rose(
      o_sched.staged
  ) |-> epoch_pending_r);
  a_no_shadow_change_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && epoch_pending_r && $past(
      epoch_pending_r
  ) |-> $stable(
      mode_shadow_r
  ) && $stable(
      coef_shadow_r
  ) && $stable(
      scale_shadow_r
  ) && $stable(
      delay_shadow_r
  ) && $stable(
      sk_ctrl_shadow_r
  ));
  a_carry_low_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sched_carry_r == (o_sched.tick[TICK_HALF_W-1:0] == TICK_LOW_LAST));
  a_load_stops_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tb_load_now && running |=> !running && !started_r);
  a_run_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sched.run |-> o_sched.tick >= start_tick_r);
`endif

endmodule
