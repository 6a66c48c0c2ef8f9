// Concurrent twins of the table slave proof, bound into every instance

module ngp_table_axi_sva
  import ngp_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [  TBL_ID_W-1:0] i_tbl_awid,
    input logic [           7:0] i_tbl_awlen,
    input logic                  i_tbl_awvalid,
    input logic                  o_tbl_awready,
    input logic                  i_tbl_wvalid,
    input logic                  o_tbl_wready,
    input logic [  TBL_ID_W-1:0] o_tbl_bid,
    input logic [           1:0] o_tbl_bresp,
    input logic                  o_tbl_bvalid,
    input logic                  i_tbl_bready,
    input logic [  TBL_ID_W-1:0] i_tbl_arid,
    input logic [           7:0] i_tbl_arlen,
    input logic                  i_tbl_arvalid,
    input logic                  o_tbl_arready,
    input logic [  TBL_ID_W-1:0] o_tbl_rid,
    input logic [TBL_DATA_W-1:0] o_tbl_rdata,
    input logic [           1:0] o_tbl_rresp,
    input logic                  o_tbl_rlast,
    input logic                  o_tbl_rvalid,
    input logic                  i_tbl_rready
);

  typedef struct {
    logic [TBL_ID_W-1:0] id;
    int                  len;
  } burst_t;

  // Reference bursts
  // Write bursts wait for their beats and then for their response, read
  // bursts for their beats, each in order of the address handshake.
  burst_t              write_queue[$];
  logic [TBL_ID_W-1:0] answer_queue[$];
  burst_t              read_queue[$];
  int                  write_beats;
  int                  read_beats;
  logic                b_due_r;
  logic [TBL_ID_W-1:0] b_id_r;
  logic                r_due_r;
  logic [TBL_ID_W-1:0] r_id_r;
  logic                r_last_due_r;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_queue.delete();
      answer_queue.delete();
      read_queue.delete();
      write_beats = 0;
      read_beats  = 0;
    end else begin
      if (o_tbl_bvalid && i_tbl_bready && answer_queue.size() != 0) begin
        void'(answer_queue.pop_front());
      end
      if (i_tbl_wvalid && o_tbl_wready && write_queue.size() != 0) begin
        if (write_beats == write_queue[0].len) begin
          answer_queue.push_back(write_queue[0].id);
          void'(write_queue.pop_front());
          write_beats = 0;
        end else begin
          write_beats++;
        end
      end
      if (i_tbl_awvalid && o_tbl_awready) begin
        write_queue.push_back('{i_tbl_awid, int'(i_tbl_awlen)});
      end
      if (o_tbl_rvalid && i_tbl_rready && read_queue.size() != 0) begin
        if (o_tbl_rlast) begin
          void'(read_queue.pop_front());
          read_beats = 0;
        end else begin
          read_beats++;
        end
      end
      if (i_tbl_arvalid && o_tbl_arready) begin
        read_queue.push_back('{i_tbl_arid, int'(i_tbl_arlen)});
      end
    end
    b_due_r      <= answer_queue.size() != 0;
    b_id_r       <= answer_queue.size() != 0 ? answer_queue[0] : '0;
    r_due_r      <= read_queue.size() != 0;
    r_id_r       <= read_queue.size() != 0 ? read_queue[0].id : '0;
    r_last_due_r <= read_queue.size() != 0 && read_beats == read_queue[0].len;
  end

  // The checks start at the first reset
  bit checks_on_r;

  initial checks_on_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      checks_on_r <= 1'b1;
    end
  end

  logic checks_off;

  assign checks_off = !i_rst_n || !checks_on_r;

  // Assertions
  a_b_only_after_all_beats :
  assert property (@(posedge i_clk) disable iff (checks_off) o_tbl_bvalid |-> b_due_r);

  a_b_id_in_order :
  assert property (@(posedge i_clk) disable iff (checks_off) o_tbl_bvalid |-> o_tbl_bid == b_id_r);

  a_b_held :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_tbl_bvalid && !i_tbl_bready |=> o_tbl_bvalid && $stable(o_tbl_bid) &&
                   $stable(o_tbl_bresp));

  a_r_only_for_request :
  assert property (@(posedge i_clk) disable iff (checks_off) o_tbl_rvalid |-> r_due_r);

  a_r_id_in_order :
  assert property (@(posedge i_clk) disable iff (checks_off) o_tbl_rvalid |-> o_tbl_rid == r_id_r);

  a_r_last_on_last_beat :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_tbl_rvalid |-> o_tbl_rlast == r_last_due_r);

  a_r_held :
  assert property (@(posedge i_clk) disable iff (checks_off)
                   o_tbl_rvalid && !i_tbl_rready |=> o_tbl_rvalid && $stable(o_tbl_rid) &&
                   $stable(o_tbl_rdata) && $stable(o_tbl_rresp) && $stable(o_tbl_rlast));

endmodule

bind ngp_table_axi ngp_table_axi_sva u_table_axi_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_tbl_awid   (i_tbl_awid),
    .i_tbl_awlen  (i_tbl_awlen),
    .i_tbl_awvalid(i_tbl_awvalid),
    .o_tbl_awready(o_tbl_awready),
    .i_tbl_wvalid (i_tbl_wvalid),
    .o_tbl_wready (o_tbl_wready),
    .o_tbl_bid    (o_tbl_bid),
    .o_tbl_bresp  (o_tbl_bresp),
    .o_tbl_bvalid (o_tbl_bvalid),
    .i_tbl_bready (i_tbl_bready),
    .i_tbl_arid   (i_tbl_arid),
    .i_tbl_arlen  (i_tbl_arlen),
    .i_tbl_arvalid(i_tbl_arvalid),
    .o_tbl_arready(o_tbl_arready),
    .o_tbl_rid    (o_tbl_rid),
    .o_tbl_rdata  (o_tbl_rdata),
    .o_tbl_rresp  (o_tbl_rresp),
    .o_tbl_rlast  (o_tbl_rlast),
    .o_tbl_rvalid (o_tbl_rvalid),
    .i_tbl_rready (i_tbl_rready)
);
