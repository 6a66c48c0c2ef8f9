// Receiver sizes of the relock proof: the codes and widths of the product,
// with a short frame and a small lane FIFO

package ngp_pkg;

  localparam int NUM_LINK_LANE = 4;
  localparam int COLUMN_W = 512;
  localparam int LANE_WORD_W = 128;
  localparam int PAYLOAD_COLUMNS = 0;
  localparam int FRAME_DATA_COLUMNS = PAYLOAD_COLUMNS + 2;
  localparam int RX_LANE_DEPTH = 8;
  localparam logic [7:0] LINK_IDLE_CODE = 8'h07;
  localparam logic [7:0] LINK_ALIGN_CODE = 8'h78;

endpackage
