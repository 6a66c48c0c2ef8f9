// AXI4 slave of the model tables, turning bursts into 64-bit word accesses.
//
// One burst at a time owns the table port, so a read burst sees a concurrent
// write burst either entirely or not at all. Address and burst fields are
// held in one register per channel, the next burst of each channel waits
// there, and the owner alternates when both channels have a burst waiting.
// Every beat gets its own decision, and a write burst answers the worst one.

module ngp_table_axi
  import ngp_pkg::*;
#(
    parameter int WORD_W = 12
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [  TBL_ID_W-1:0] i_tbl_awid,
    input  logic [TBL_ADDR_W-1:0] i_tbl_awaddr,
    input  logic [           7:0] i_tbl_awlen,
    input  logic [           2:0] i_tbl_awsize,
    input  logic [           1:0] i_tbl_awburst,
    input  logic                  i_tbl_awvalid,
    output logic                  o_tbl_awready,
    input  logic [TBL_DATA_W-1:0] i_tbl_wdata,
    input  logic [           7:0] i_tbl_wstrb,
    input  logic                  i_tbl_wlast,
    input  logic                  i_tbl_wvalid,
    output logic                  o_tbl_wready,
    output logic [  TBL_ID_W-1:0] o_tbl_bid,
    output logic [           1:0] o_tbl_bresp,
    output logic                  o_tbl_bvalid,
    input  logic                  i_tbl_bready,
    input  logic [  TBL_ID_W-1:0] i_tbl_arid,
    input  logic [TBL_ADDR_W-1:0] i_tbl_araddr,
    input  logic [           7:0] i_tbl_arlen,
    input  logic [           2:0] i_tbl_arsize,
    input  logic [           1:0] i_tbl_arburst,
    input  logic                  i_tbl_arvalid,
    output logic                  o_tbl_arready,
    output logic [  TBL_ID_W-1:0] o_tbl_rid,
    output logic [TBL_DATA_W-1:0] o_tbl_rdata,
    output logic [           1:0] o_tbl_rresp,
    output logic                  o_tbl_rlast,
    output logic                  o_tbl_rvalid,
    input  logic                  i_tbl_rready,
    input  logic                  i_write_lock,
    output logic                  o_acc_en,
    output logic                  o_acc_we,
    output logic [    WORD_W-1:0] o_acc_word,
    output logic [TBL_DATA_W-1:0] o_acc_wdata,
    input  logic [TBL_DATA_W-1:0] i_acc_rdata
);

  localparam int BEAT_ADDR_W = TBL_ADDR_W + 1;
  localparam logic [BEAT_ADDR_W-1:0] MAP_END = BEAT_ADDR_W'('h4200);
  localparam logic [2:0] SIZE_WORD = 3'd3;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [7:0] STROBE_ALL = 8'hFF;
  localparam int B_DEPTH = 2;
  localparam int R_DEPTH = 4;
  localparam int B_W = TBL_ID_W + 2;
  localparam int R_W = TBL_ID_W + TBL_DATA_W + 2 + 1;

  // Port owner
  localparam logic [1:0] OWNER_NONE = 2'd0;
  localparam logic [1:0] OWNER_WRITE = 2'd1;
  localparam logic [1:0] OWNER_READ = 2'd2;

  // Held bursts
  logic                         aw_held_r;
  logic [         TBL_ID_W-1:0] aw_id_r;
  logic [       TBL_ADDR_W-1:0] aw_addr_r;
  logic [                  7:0] aw_len_r;
  logic [                  2:0] aw_size_r;
  logic [                  1:0] aw_burst_r;
  logic                         ar_held_r;
  logic [         TBL_ID_W-1:0] ar_id_r;
  logic [       TBL_ADDR_W-1:0] ar_addr_r;
  logic [                  7:0] ar_len_r;
  logic [                  2:0] ar_size_r;
  logic [                  1:0] ar_burst_r;
  logic                         aw_take;
  logic                         ar_take;

  // Owner and bursts in progress
  logic [                  1:0] owner_r;
  logic [                  1:0] owner_nxt;
  logic                         last_write_r;
  logic                         start_write;
  logic                         start_read;

  logic [         TBL_ID_W-1:0] wr_id_r;
  logic [      BEAT_ADDR_W-1:0] wr_addr_r;
  logic [                  7:0] wr_left_r;
  logic [                  2:0] wr_size_r;
  logic [                  1:0] wr_burst_r;
  logic [                  1:0] wr_resp_r;
  logic                         wr_beat;
  logic                         wr_last;
  logic                         wr_decerr;
  logic                         wr_slverr;
  logic [                  1:0] wr_beat_resp;
  logic [                  1:0] wr_burst_resp;

  logic [         TBL_ID_W-1:0] rd_id_r;
  logic [      BEAT_ADDR_W-1:0] rd_addr_r;
  logic [                  7:0] rd_left_r;
  logic [                  2:0] rd_size_r;
  logic [                  1:0] rd_burst_r;
  logic                         rd_beat;
  logic                         rd_last;
  logic                         rd_decerr;
  logic                         rd_slverr;
  logic                         rd_room;

  // Read beat waiting for its data
  logic                         rd_pend_r;
  logic [         TBL_ID_W-1:0] rd_pend_id_r;
  logic [                  1:0] rd_pend_resp_r;
  logic                         rd_pend_last_r;

  // Response queues
  logic                         b_push;
  logic                         b_push_ready;
  logic [              B_W-1:0] b_head;
  logic                         b_valid;
  logic [$clog2(B_DEPTH+1)-1:0] b_count;
  logic                         r_push;
  logic                         r_push_ready;
  logic [              R_W-1:0] r_entry;
  logic [              R_W-1:0] r_head;
  logic                         r_valid;
  logic [$clog2(R_DEPTH+1)-1:0] r_count;
  logic [       TBL_DATA_W-1:0] r_data;

  // Address and burst holding registers
  assign o_tbl_awready = i_rst_n && !aw_held_r;
  assign o_tbl_arready = i_rst_n && !ar_held_r;
  assign aw_take = i_tbl_awvalid && o_tbl_awready;
  assign ar_take = i_tbl_arvalid && o_tbl_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      ar_held_r <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_held_r <= 1'b1;
      end else if (start_write) begin
        aw_held_r <= 1'b0;
      end
      if (ar_take) begin
        ar_held_r <= 1'b1;
      end else if (start_read) begin
        ar_held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_id_r    <= i_tbl_awid;
      aw_addr_r  <= i_tbl_awaddr;
      aw_len_r   <= i_tbl_awlen;
      aw_size_r  <= i_tbl_awsize;
      aw_burst_r <= i_tbl_awburst;
    end
    if (ar_take) begin
      ar_id_r    <= i_tbl_arid;
      ar_addr_r  <= i_tbl_araddr;
      ar_len_r   <= i_tbl_arlen;
      ar_size_r  <= i_tbl_arsize;
      ar_burst_r <= i_tbl_arburst;
    end
  end

  // Owner arbitration, alternating when both wait
  always_comb begin
    start_write = 1'b0;
    start_read  = 1'b0;
    if (owner_r == OWNER_NONE) begin
      if (aw_held_r && (!ar_held_r || !last_write_r)) begin
        start_write = 1'b1;
      end else if (ar_held_r) begin
        start_read = 1'b1;
      end
    end
  end

  always_comb begin
    owner_nxt = owner_r;
    if (start_write) begin
      owner_nxt = OWNER_WRITE;
    end else if (start_read) begin
      owner_nxt = OWNER_READ;
    end else if (wr_beat && wr_last) begin
      owner_nxt = OWNER_NONE;
    end else if (rd_beat && rd_last) begin
      owner_nxt = OWNER_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r <= OWNER_NONE;
      last_write_r <= 1'b0;
    end else begin
      owner_r <= owner_nxt;
      if (start_write) begin
        last_write_r <= 1'b1;
      end else if (start_read) begin
        last_write_r <= 1'b0;
      end
    end
  end

  // Write beats
  assign wr_last = wr_left_r == '0;
  assign o_tbl_wready = i_rst_n && owner_r == OWNER_WRITE && (!wr_last || b_push_ready);
  assign wr_beat = i_tbl_wvalid && o_tbl_wready;

  assign wr_decerr = wr_addr_r >= MAP_END;
  assign wr_slverr = wr_size_r != SIZE_WORD || !(wr_burst_r == BURST_FIXED ||
      wr_burst_r == BURST_INCR) || i_tbl_wstrb != STROBE_ALL || i_write_lock;

  always_comb begin
    if (wr_decerr) begin
      wr_beat_resp = RESP_DECERR;
    end else if (wr_slverr) begin
      wr_beat_resp = RESP_SLVERR;
    end else begin
      wr_beat_resp = RESP_OKAY;
    end
  end

  assign wr_burst_resp = wr_beat_resp > wr_resp_r ? wr_beat_resp : wr_resp_r;

  always_ff @(posedge i_clk) begin
    if (start_write) begin
      wr_id_r    <= aw_id_r;
      wr_addr_r  <= BEAT_ADDR_W'(aw_addr_r);
      wr_left_r  <= aw_len_r;
      wr_size_r  <= aw_size_r;
      wr_burst_r <= aw_burst_r;
      wr_resp_r  <= RESP_OKAY;
    end else if (wr_beat) begin
      if (wr_burst_r != BURST_FIXED) begin
        wr_addr_r <= wr_addr_r + (BEAT_ADDR_W'(1) << wr_size_r);
      end
      wr_left_r <= wr_left_r - 1'b1;
      wr_resp_r <= wr_burst_resp;
    end
  end

  // Read beats, issued while the response queue has room for their data
  assign rd_last = rd_left_r == '0;
  assign rd_room = 32'(r_count) + 32'(rd_pend_r) < R_DEPTH;
  assign rd_beat = i_rst_n && owner_r == OWNER_READ && rd_room;

  assign rd_decerr = rd_addr_r >= MAP_END;
  assign rd_slverr = rd_size_r != SIZE_WORD || !(rd_burst_r == BURST_FIXED ||
      rd_burst_r == BURST_INCR);

  always_ff @(posedge i_clk) begin
    if (start_read) begin
      rd_id_r    <= ar_id_r;
      rd_addr_r  <= BEAT_ADDR_W'(ar_addr_r);
      rd_left_r  <= ar_len_r;
      rd_size_r  <= ar_size_r;
      rd_burst_r <= ar_burst_r;
    end else if (rd_beat) begin
      if (rd_burst_r != BURST_FIXED) begin
        rd_addr_r <= rd_addr_r + (BEAT_ADDR_W'(1) << rd_size_r);
      end
      rd_left_r <= rd_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
    end else begin
      rd_pend_r <= rd_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_beat) begin
      rd_pend_id_r   <= rd_id_r;
      rd_pend_last_r <= rd_last;
      if (rd_decerr) begin
        rd_pend_resp_r <= RESP_DECERR;
      end else if (rd_slverr) begin
        rd_pend_resp_r <= RESP_SLVERR;
      end else begin
        rd_pend_resp_r <= RESP_OKAY;
      end
    end
  end

  // Table port
  always_comb begin
    o_acc_en   = 1'b0;
    o_acc_we   = 1'b0;
    o_acc_word = WORD_W'(rd_addr_r >> 3);
    if (wr_beat && wr_beat_resp == RESP_OKAY) begin
      o_acc_en   = 1'b1;
      o_acc_we   = 1'b1;
      o_acc_word = WORD_W'(wr_addr_r >> 3);
    end else if (rd_beat && !rd_decerr && !rd_slverr) begin
      o_acc_en = 1'b1;
    end
  end

  assign o_acc_wdata = i_tbl_wdata;

  // Write responses
  assign b_push = wr_beat && wr_last;

  ngp_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(b_push),
      .o_wr_ready(b_push_ready),
      .i_wr_data ({wr_id_r, wr_burst_resp}),
      .o_rd_valid(b_valid),
      .i_rd_ready(i_tbl_bready && i_rst_n),
      .o_rd_data (b_head),
      .o_count   (b_count)
  );

  assign o_tbl_bvalid = b_valid && i_rst_n;

  // Response fields but the read data are masked by their valid, because the
  // queues' arrays are not reset
  assign o_tbl_bid = o_tbl_bvalid ? b_head[B_W-1-:TBL_ID_W] : '0;
  assign o_tbl_bresp = o_tbl_bvalid ? b_head[1:0] : '0;

  // Read responses
  assign r_data = rd_pend_resp_r == RESP_OKAY ? i_acc_rdata : '0;
  assign r_push = rd_pend_r;
  assign r_entry = {rd_pend_id_r, r_data, rd_pend_resp_r, rd_pend_last_r};

  ngp_fifo #(
      .WIDTH(R_W),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(r_push),
      .o_wr_ready(r_push_ready),
      .i_wr_data (r_entry),
      .o_rd_valid(r_valid),
      .i_rd_ready(i_tbl_rready && i_rst_n),
      .o_rd_data (r_head),
      .o_count   (r_count)
  );

  assign o_tbl_rvalid = r_valid && i_rst_n;
  assign o_tbl_rid = o_tbl_rvalid ? r_head[R_W-1-:TBL_ID_W] : '0;
  assign o_tbl_rdata = r_head[3+:TBL_DATA_W];
  assign o_tbl_rresp = o_tbl_rvalid ? r_head[2:1] : '0;
  assign o_tbl_rlast = o_tbl_rvalid && r_head[0];

  // Assertions
`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tbl_bvalid && !i_tbl_bready |=> o_tbl_bvalid && $stable(
      {o_tbl_bid, o_tbl_bresp}
  ));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tbl_rvalid && !i_tbl_rready |=>
                   o_tbl_rvalid && $stable(
      {o_tbl_rid, o_tbl_rdata, o_tbl_rresp, o_tbl_rlast}
  ));

  a_idle_in_reset :
  assert property (@(posedge i_clk)
                   !i_rst_n |-> !o_tbl_awready && !o_tbl_wready && !o_tbl_bvalid &&
                   !o_tbl_arready && !o_tbl_rvalid);

  a_b_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_push |-> b_push_ready);

  a_r_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_push |-> r_push_ready);

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   owner_r != 2'd3 && !(wr_beat && rd_beat) && !(start_write && start_read));

  a_start_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (start_write || start_read) |-> owner_r == OWNER_NONE);

  a_b_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(b_count) <= B_DEPTH);

  // The master keeps its side of each handshake
  a_aw_master_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tbl_awvalid && !o_tbl_awready |=> i_tbl_awvalid &&
                   $stable(
      {i_tbl_awid, i_tbl_awaddr, i_tbl_awlen, i_tbl_awsize, i_tbl_awburst}
  ));

  a_w_master_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tbl_wvalid && !o_tbl_wready |=> i_tbl_wvalid &&
                   $stable(
      {i_tbl_wdata, i_tbl_wstrb, i_tbl_wlast}
  ));

  a_ar_master_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tbl_arvalid && !o_tbl_arready |=> i_tbl_arvalid &&
                   $stable(
      {i_tbl_arid, i_tbl_araddr, i_tbl_arlen, i_tbl_arsize, i_tbl_arburst}
  ));

  a_wlast_matches_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_beat |-> i_tbl_wlast == wr_last);
`endif

endmodule
