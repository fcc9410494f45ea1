// Types shared by the placement engine and its lanes.
package jsl_place_pkg;
  import jsl_pkg::*;

  localparam int LANES = HOST_PORTS;
  localparam int PAGE_BYTES = 4096;

  // what a write response must return, carried in the burst user field
  typedef struct packed {
    logic                 epoch;
    logic                 send_side;
    logic [12:0]          bytes;
    logic [GEN_W-1:0]     gen;
    logic [QPN_W-1:0]     qpn;
    logic [CNT_IDX_W-1:0] cnt_idx;
  } place_user_t;

  // part of a packet that falls in one host page
  typedef struct packed {
    logic [63:0]          haddr;      // first byte
    logic [PAYLEN_W-1:0]  len;        // 1 to 4096 bytes
    logic [ROW_W-1:0]     row_first;  // first RX buffer row to read
    logic [5:0]           row_count;
    logic [6:0]           rot;        // byte rotation from half-rows to host beats
    logic                 odd_start;  // first half-row is the upper half of its row
    logic [5:0]           beats;
    logic                 epoch;
    logic                 send_side;
    logic [GEN_W-1:0]     gen;
    logic [QPN_W-1:0]     qpn;
    logic [CNT_IDX_W-1:0] cnt_idx;
  } seg_t;

endpackage
