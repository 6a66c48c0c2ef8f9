// Concurrent twins of the crossing FIFO proof, bound into every instance. The
// proof tags each word with its place in the write order. Here the data is
// the bench's own, so the word shown is matched against the record of words
// written, from the first one still allowed.

module ngp_cdc_fifo_sva #(
    parameter int WIDTH = 64,
    parameter int DEPTH_LOG2 = 4,
    parameter int RESTART_CYCLES = 32
) (
    input logic             i_wr_clk,
    input logic             i_wr_rst_n,
    input logic             i_wr_valid,
    input logic             o_wr_ready,
    input logic [WIDTH-1:0] i_wr_data,
    input logic             i_rd_clk,
    input logic             i_rd_rst_n,
    input logic             o_rd_valid,
    input logic             i_rd_ready,
    input logic [WIDTH-1:0] o_rd_data,
    input logic             o_rd_flush,
    input logic             wr_run,
    input logic             rd_run
);

  typedef struct {
    logic [WIDTH-1:0] data;
    longint           place;
  } entry_t;

  // Write record
  entry_t written             [$];
  longint pushes = 0;
  longint wr_reset_place = 0;
  bit     wr_checks_on = 1'b0;

  always @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_reset_place = pushes;
      wr_checks_on   = 1'b1;
    end else if (i_wr_valid && o_wr_ready) begin
      written.push_back('{i_wr_data, pushes});
      pushes++;
    end
  end

  // Read record
  // No word placed below the floor may be shown. A read reset raises it to
  // every word written so far, a read side flush to every word written before
  // the last write reset.
  longint floor_place = 0;
  longint last_place = -1;
  bit     gap_allowed = 1'b1;
  bit     rd_checks_on = 1'b0;

  // The word shown is stable between read edges, so it is matched at the
  // falling edge and the assertions sample the result at the next rising edge
  bit     shown_allowed;
  bit     shown_next;
  longint shown_place;

  always @(negedge i_rd_clk) begin
    shown_allowed = 1'b0;
    shown_next    = 1'b0;
    shown_place   = -1;
    foreach (written[index]) begin
      if (written[index].place > last_place && written[index].place >= floor_place &&
          written[index].data == o_rd_data) begin
        shown_allowed = 1'b1;
        shown_place   = written[index].place;
        break;
      end
    end
    shown_next = shown_allowed && shown_place == last_place + 1;
  end

  always @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      floor_place  = pushes;
      gap_allowed  = 1'b1;
      rd_checks_on = 1'b1;
    end else begin
      if (o_rd_flush) begin
        floor_place = wr_reset_place > floor_place ? wr_reset_place : floor_place;
        gap_allowed = 1'b1;
      end
      if (o_rd_valid && i_rd_ready && shown_allowed) begin
        last_place  = shown_place;
        gap_allowed = 1'b0;
      end
    end
    while (written.size() != 0 && (written[0].place <= last_place || written[0].place < floor_place)) begin
      void'(written.pop_front());
    end
  end

  // Restart record
  // Edges of each clock since either reset was last seen low, and whether
  // each side has run since
  int restart_wr_edges = 0;
  int restart_rd_edges = 0;
  bit wr_ran = 1'b0;
  bit rd_ran = 1'b0;

  always @(posedge i_wr_clk) begin
    if (!i_wr_rst_n || !i_rd_rst_n) begin
      restart_wr_edges = 0;
      restart_rd_edges = 0;
      wr_ran           = 1'b0;
      rd_ran           = 1'b0;
    end else begin
      if (restart_wr_edges < RESTART_CYCLES) begin
        restart_wr_edges++;
      end
      wr_ran |= wr_run;
    end
  end

  always @(posedge i_rd_clk) begin
    if (!i_wr_rst_n || !i_rd_rst_n) begin
      restart_wr_edges = 0;
      restart_rd_edges = 0;
      wr_ran           = 1'b0;
      rd_ran           = 1'b0;
    end else begin
      if (restart_rd_edges < RESTART_CYCLES) begin
        restart_rd_edges++;
      end
      rd_ran |= rd_run;
    end
  end

  logic checks_off;
  logic restart_checks_off;
  logic restart_due;

  assign checks_off = !i_rd_rst_n || !rd_checks_on || !wr_checks_on;
  assign restart_checks_off = !rd_checks_on || !wr_checks_on;
  assign restart_due = restart_wr_edges == RESTART_CYCLES && restart_rd_edges == RESTART_CYCLES;

  // Assertions
  // A word shown was written, after the last one taken and after every flush
  a_shown_written_in_order :
  assert property (@(posedge i_rd_clk) disable iff (checks_off) o_rd_valid |-> shown_allowed);

  // With no flush or read reset since the last word taken, none is skipped
  a_shown_none_lost :
  assert property (@(posedge i_rd_clk) disable iff (checks_off)
                   o_rd_valid && !gap_allowed |-> shown_next);

  // From the first edge that samples its reset, a side takes nothing
  a_none_taken_in_reset_wr :
  assert property (@(posedge i_wr_clk) disable iff (!wr_checks_on) !i_wr_rst_n |=> !o_wr_ready);

  a_none_taken_in_reset_rd :
  assert property (@(posedge i_rd_clk) disable iff (!rd_checks_on) !i_rd_rst_n |=> !o_rd_valid);

  // Both sides run again within RESTART_CYCLES cycles of each clock after the last reset
  a_both_sides_restart :
  assert property (@(posedge i_rd_clk) disable iff (restart_checks_off) restart_due |-> wr_ran && rd_ran);

endmodule

bind ngp_cdc_fifo ngp_cdc_fifo_sva #(
    .WIDTH     (WIDTH),
    .DEPTH_LOG2(DEPTH_LOG2)
) u_cdc_fifo_sva (
    .i_wr_clk  (i_wr_clk),
    .i_wr_rst_n(i_wr_rst_n),
    .i_wr_valid(i_wr_valid),
    .o_wr_ready(o_wr_ready),
    .i_wr_data (i_wr_data),
    .i_rd_clk  (i_rd_clk),
    .i_rd_rst_n(i_rd_rst_n),
    .o_rd_valid(o_rd_valid),
    .i_rd_ready(i_rd_ready),
    .o_rd_data (o_rd_data),
    .o_rd_flush(o_rd_flush),
    .wr_run    (wr_run),
    .rd_run    (rd_run)
);
