// Proof harness of the model-table AXI4 slave with a free master, free table
// data and free write lock

module ngp_table_axi_formal
  import ngp_pkg::*;
#(
    parameter int WORD_W = 12,
    parameter int TRACK_LOG2 = 3
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [  TBL_ID_W-1:0] i_tbl_awid,
    input logic [TBL_ADDR_W-1:0] i_tbl_awaddr,
    input logic [           7:0] i_tbl_awlen,
    input logic [           2:0] i_tbl_awsize,
    input logic [           1:0] i_tbl_awburst,
    input logic                  i_tbl_awvalid,
    input logic [TBL_DATA_W-1:0] i_tbl_wdata,
    input logic [           7:0] i_tbl_wstrb,
    input logic                  i_tbl_wlast,
    input logic                  i_tbl_wvalid,
    input logic                  i_tbl_bready,
    input logic [  TBL_ID_W-1:0] i_tbl_arid,
    input logic [TBL_ADDR_W-1:0] i_tbl_araddr,
    input logic [           7:0] i_tbl_arlen,
    input logic [           2:0] i_tbl_arsize,
    input logic [           1:0] i_tbl_arburst,
    input logic                  i_tbl_arvalid,
    input logic                  i_tbl_rready,
    input logic                  i_write_lock,
    input logic [TBL_DATA_W-1:0] i_acc_rdata
);

  localparam int TRACK = 2 ** TRACK_LOG2;

  typedef logic [TRACK_LOG2-1:0] index_t;
  typedef logic [TRACK_LOG2:0] count_t;

  logic                  awready;
  logic                  wready;
  logic [  TBL_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  arready;
  logic [  TBL_ID_W-1:0] rid;
  logic [TBL_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;

  ngp_table_axi #(
      .WORD_W(WORD_W)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tbl_awid   (i_tbl_awid),
      .i_tbl_awaddr (i_tbl_awaddr),
      .i_tbl_awlen  (i_tbl_awlen),
      .i_tbl_awsize (i_tbl_awsize),
      .i_tbl_awburst(i_tbl_awburst),
      .i_tbl_awvalid(i_tbl_awvalid),
      .o_tbl_awready(awready),
      .i_tbl_wdata  (i_tbl_wdata),
      .i_tbl_wstrb  (i_tbl_wstrb),
      .i_tbl_wlast  (i_tbl_wlast),
      .i_tbl_wvalid (i_tbl_wvalid),
      .o_tbl_wready (wready),
      .o_tbl_bid    (bid),
      .o_tbl_bresp  (bresp),
      .o_tbl_bvalid (bvalid),
      .i_tbl_bready (i_tbl_bready),
      .i_tbl_arid   (i_tbl_arid),
      .i_tbl_araddr (i_tbl_araddr),
      .i_tbl_arlen  (i_tbl_arlen),
      .i_tbl_arsize (i_tbl_arsize),
      .i_tbl_arburst(i_tbl_arburst),
      .i_tbl_arvalid(i_tbl_arvalid),
      .o_tbl_arready(arready),
      .o_tbl_rid    (rid),
      .o_tbl_rdata  (rdata),
      .o_tbl_rresp  (rresp),
      .o_tbl_rlast  (rlast),
      .o_tbl_rvalid (rvalid),
      .i_tbl_rready (i_tbl_rready),
      .i_write_lock (i_write_lock),
      .o_acc_en     (),
      .o_acc_we     (),
      .o_acc_word   (),
      .o_acc_wdata  (),
      .i_acc_rdata  (i_acc_rdata)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Write bursts in order of their address handshake: the id and length of
  // each, the beats still due on the oldest, and how many have all their
  // beats and wait for a response
  logic                aw_take;
  logic                w_take;
  logic                b_take;
  logic [TBL_ID_W-1:0] aw_id_r     [TRACK];
  logic [         7:0] aw_len_r    [TRACK];
  index_t              aw_tail_r;
  index_t              w_head_r;
  index_t              b_head_r;
  count_t              aw_count_r;
  count_t              w_done_r;
  logic [         7:0] w_beats_r;
  logic                w_last;

  assign aw_take = i_tbl_awvalid && awready;
  assign w_take  = i_tbl_wvalid && wready;
  assign b_take  = bvalid && i_tbl_bready;
  assign w_last  = w_beats_r == aw_len_r[w_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_tail_r  <= '0;
      w_head_r   <= '0;
      b_head_r   <= '0;
      aw_count_r <= '0;
      w_done_r   <= '0;
      w_beats_r  <= '0;
    end else begin
      if (aw_take) begin
        aw_id_r[aw_tail_r]  <= i_tbl_awid;
        aw_len_r[aw_tail_r] <= i_tbl_awlen;
        aw_tail_r           <= aw_tail_r + 1'b1;
      end
      if (w_take) begin
        w_beats_r <= w_last ? '0 : w_beats_r + 1'b1;
        if (w_last) begin
          w_head_r <= w_head_r + 1'b1;
        end
      end
      if (b_take) begin
        b_head_r <= b_head_r + 1'b1;
      end
      aw_count_r <= aw_count_r + count_t'(aw_take) - count_t'(b_take);
      w_done_r   <= w_done_r + count_t'(w_take && w_last) - count_t'(b_take);
    end
  end

  // Read bursts in order of their address handshake
  logic                ar_take;
  logic                r_take;
  logic [TBL_ID_W-1:0] ar_id_r     [TRACK];
  logic [         7:0] ar_len_r    [TRACK];
  index_t              ar_tail_r;
  index_t              r_head_r;
  count_t              ar_count_r;
  logic [         7:0] r_beats_r;

  assign ar_take = i_tbl_arvalid && arready;
  assign r_take  = rvalid && i_tbl_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_tail_r  <= '0;
      r_head_r   <= '0;
      ar_count_r <= '0;
      r_beats_r  <= '0;
    end else begin
      if (ar_take) begin
        ar_id_r[ar_tail_r]  <= i_tbl_arid;
        ar_len_r[ar_tail_r] <= i_tbl_arlen;
        ar_tail_r           <= ar_tail_r + 1'b1;
      end
      if (r_take) begin
        r_beats_r <= rlast ? '0 : r_beats_r + 1'b1;
        if (rlast) begin
          r_head_r <= r_head_r + 1'b1;
        end
      end
      ar_count_r <= ar_count_r + count_t'(ar_take) - count_t'(r_take && rlast);
    end
  end

  // Previous cycle of each response channel
  logic                  b_wait_r = 1'b0;
  logic [  TBL_ID_W-1:0] b_id_r;
  logic [           1:0] b_resp_r;
  logic                  r_wait_r = 1'b0;
  logic [  TBL_ID_W-1:0] r_id_r;
  logic [TBL_DATA_W-1:0] r_data_r;
  logic [           1:0] r_resp_r;
  logic                  r_last_r;

  always_ff @(posedge i_clk) begin
    b_wait_r <= i_rst_n && bvalid && !i_tbl_bready;
    b_id_r   <= bid;
    b_resp_r <= bresp;
    r_wait_r <= i_rst_n && rvalid && !i_tbl_rready;
    r_id_r   <= rid;
    r_data_r <= rdata;
    r_resp_r <= rresp;
    r_last_r <= rlast;
  end

  // Properties
  always_comb begin
    if (started_r && i_rst_n) begin
      p_tracking_room : assert (32'(aw_count_r) < TRACK && 32'(ar_count_r) < TRACK);
      p_b_only_after_all_beats : assert (!bvalid || w_done_r != '0);
      p_b_id_in_order : assert (!bvalid || bid == aw_id_r[b_head_r]);
      p_b_held : assert (!b_wait_r || (bvalid && bid == b_id_r && bresp == b_resp_r));
      p_r_only_for_request : assert (!rvalid || ar_count_r != '0);
      p_r_id_in_order : assert (!rvalid || rid == ar_id_r[r_head_r]);
      p_r_last_on_last_beat : assert (!rvalid || rlast == (r_beats_r == ar_len_r[r_head_r]));
      p_r_held :
      assert (!r_wait_r || (rvalid && rid == r_id_r && rdata == r_data_r && rresp == r_resp_r &&
                            rlast == r_last_r));
    end
  end

endmodule
