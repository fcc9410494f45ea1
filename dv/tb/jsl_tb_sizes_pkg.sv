// Table sizes of both instances at full size.
package jsl_tb_sizes_pkg;
  import jsl_pkg::*;

  // SIZE PARAMETERS OF JSL_TOP
  localparam int QP_NUM_P = QP_NUM;
  localparam int BMP_NUM_P = BMP_NUM;
  localparam int MR_NUM_P = MR_NUM;
  localparam int CNT_NUM_P = CNT_NUM;
  localparam int CQ_NUM_P = CQ_NUM;
  localparam int PEER_NUM_P = PEER_NUM;
  localparam int RDJOB_NUM_P = RDJOB_NUM;
  localparam int TXBUF_SLOTS_P = TXBUF_SLOTS;
  localparam int RXBUF_ROWS_P = RXBUF_ROWS;

  // DERIVED
  localparam int CHUNK_NUM_P = CNT_NUM_P / 8;
  localparam int RX_RESERVE_SET = -1;  // RX_RESERVE left at its reset value

endpackage
