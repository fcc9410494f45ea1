// Reduced table sizes of both instances, small enough for a synthesized netlist to simulate in minutes.
package jsl_tb_sizes_pkg;
  import jsl_pkg::*;

  // SIZE PARAMETERS OF JSL_TOP
  // Synthesis of the reduced top reads its parameter values from these lines.
  localparam int QP_NUM_P = 16;
  localparam int BMP_NUM_P = 4;
  localparam int MR_NUM_P = 16;
  localparam int CNT_NUM_P = 256;
  localparam int CQ_NUM_P = 8;
  localparam int PEER_NUM_P = 8;
  localparam int RDJOB_NUM_P = 16;
  localparam int TXBUF_SLOTS_P = 64;
  localparam int RXBUF_ROWS_P = 64;

  // DERIVED
  localparam int CHUNK_NUM_P = CNT_NUM_P / 8;
  // The reset value of RX_RESERVE (128 chunks) is more than the 32 chunks here, which
  // would leave no chunk for sending, so the driver writes an eighth of the pool.
  localparam int RX_RESERVE_SET = CHUNK_NUM_P / 8;

endpackage
