// Event strobes from the receive domain to the core.
//
// Each event steps a gray-coded counter in the receive domain, and the core
// turns every step of its synchronized copy into one strobe, one per cycle,
// so events in consecutive receive cycles are all counted. While the
// receive domain is in reset, or the core has just left its own, the core
// follows the counters without strobes, because they jump back to zero or
// were not yet seen. The running flag stays low for a few receive cycles
// after every reset, so that the core sees even a one-cycle reset.
module ngp_link_rx_events #(
    parameter int NUM_EVENTS = 1
) (
    input  logic                  i_rx_clk,
    input  logic                  i_rx_rst_n,
    input  logic [NUM_EVENTS-1:0] i_rx_event,
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic [NUM_EVENTS-1:0] o_event
);

  localparam int COUNT_W = 4;
  localparam int FLAG_STAGES = 2;
  localparam int COUNT_STAGES = FLAG_STAGES + 1;
  localparam int SETTLE_CYCLES = 3;
  localparam int RUNNING_DELAY = 2;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t gray_to_bin(count_t gray);
    count_t bin;
    bin[COUNT_W-1] = gray[COUNT_W-1];
    for (int bit_index = COUNT_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  // Receive side
  logic   [RUNNING_DELAY-1:0] rx_warmup_r;
  logic                       rx_running_r;
  count_t [   NUM_EVENTS-1:0] rx_bin_r;
  count_t [   NUM_EVENTS-1:0] rx_gray_r;
  count_t [   NUM_EVENTS-1:0] rx_bin_nxt;

  // Core side
  logic                       running;
  logic   [SETTLE_CYCLES-1:0] settle_r;
  logic                       active;
  count_t [   NUM_EVENTS-1:0] synced_gray;
  count_t [   NUM_EVENTS-1:0] synced;
  count_t [   NUM_EVENTS-1:0] seen_r;
  logic   [   NUM_EVENTS-1:0] event_r;

  // Receive counters and running flag
  always_comb begin
    for (int index = 0; index < NUM_EVENTS; index++) begin
      rx_bin_nxt[index] = rx_bin_r[index] + count_t'(i_rx_event[index]);
    end
  end

  always_ff @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      rx_warmup_r <= '0;
      rx_running_r <= 1'b0;
      rx_bin_r <= '0;
      rx_gray_r <= '0;
    end else begin
      rx_warmup_r <= {rx_warmup_r[RUNNING_DELAY-2:0], 1'b1};
      rx_running_r <= rx_warmup_r[RUNNING_DELAY-1];
      rx_bin_r <= rx_bin_nxt;
      for (int index = 0; index < NUM_EVENTS; index++) begin
        rx_gray_r[index] <= rx_bin_nxt[index] ^ (rx_bin_nxt[index] >> 1);
      end
    end
  end

  // The flag is low for at least three link cycles (7,680 ps), so at least
  // two core edges sample it low wherever a reset falls. The counters take
  // one stage more than the flag, so the core drops out of its active state
  // no later than the cycle in which their jump back to zero arrives, even when
  // the two synchronizers resolve a cycle apart.
  ngp_sync #(
      .WIDTH (1),
      .STAGES(FLAG_STAGES)
  ) u_running_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(rx_running_r),
      .o_sync (running)
  );

  ngp_sync #(
      .WIDTH (NUM_EVENTS * COUNT_W),
      .STAGES(COUNT_STAGES)
  ) u_count_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(rx_gray_r),
      .o_sync (synced_gray)
  );

  // The running flag must hold for a few cycles before strobes start, which
  // covers its shorter path when it rises
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else begin
      settle_r <= {settle_r[SETTLE_CYCLES-2:0], running};
    end
  end

  assign active = running && &settle_r;

  always_comb begin
    for (int index = 0; index < NUM_EVENTS; index++) begin
      synced[index] = gray_to_bin(synced_gray[index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r  <= '0;
      event_r <= '0;
    end else begin
      for (int index = 0; index < NUM_EVENTS; index++) begin
        event_r[index] <= active && seen_r[index] != synced[index];
        if (!active) begin
          seen_r[index] <= synced[index];
        end else if (seen_r[index] != synced[index]) begin
          seen_r[index] <= seen_r[index] + 1'b1;
        end
      end
    end
  end

  assign o_event = event_r;

  // Assertions
`ifndef SYNTHESIS
  // Simulation may start from random state, so each side's checks start at
  // its first reset
  bit rx_checks_on_r;
  bit core_checks_on_r;

  initial rx_checks_on_r = 1'b0;
  initial core_checks_on_r = 1'b0;

  always @(posedge i_rx_clk) begin
    if (!i_rx_rst_n) begin
      rx_checks_on_r <= 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_checks_on_r <= 1'b1;
    end
  end

  logic rx_checks_off;
  logic core_checks_off;

  assign rx_checks_off   = !i_rx_rst_n || !rx_checks_on_r;
  assign core_checks_off = !i_rst_n || !core_checks_on_r;

  a_rx_gray_step :
  assert property (@(posedge i_rx_clk) disable iff (rx_checks_off) $past(
      i_rx_rst_n
  ) |-> $countones(
      rx_gray_r ^ $past(rx_gray_r)
  ) <= NUM_EVENTS);

  // A backlog near the counter range would lose events
  for (genvar index = 0; index < NUM_EVENTS; index++) begin : g_backlog
    a_backlog_small :
    assert property (@(posedge i_clk) disable iff (core_checks_off || !active)
        count_t'(synced[index] - seen_r[index]) < count_t'(2 ** (COUNT_W - 1)));
  end

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> o_event == '0);

  a_running_low_after_reset :
  assert property (@(posedge i_rx_clk) disable iff (!rx_checks_on_r)
      !i_rx_rst_n |=> !rx_running_r [* RUNNING_DELAY + 1]);
`endif

endmodule
