// Types shared by the send scheduler blocks.
package jsl_tx_sched_pkg;
  import jsl_pkg::*;

  localparam int MSN_LANES = SMT_PER_QP;
  localparam int LANE_W = $clog2(SMT_PER_QP);
  localparam int SLOT_ROWS = MTU_MAX / MAC_BEAT_BYTES;  // 256-byte rows per slot
  localparam int SLOT_WORDS = MTU_MAX / AXI_BEAT_BYTES;  // 128-byte words per slot

  // one packet chosen by the engine
  typedef struct packed {
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;
    logic                  resp;      // READ_RESP of a read job
    logic                  retx;
    logic [CNT_IDX_W-1:0]  cnt_idx;
    logic [RDJOB_W-1:0]    job;
    logic [PSN_W-1:0]      psn;
    logic [MSN_W-1:0]      msn;
    logic [31:0]           moff;
    logic [PAYLEN_W-1:0]   pay_len;
    logic                  last;
    logic [23:0]           recv_idx;
    logic [PEER_W-1:0]     peer;
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
  } pkt_job_t;

  typedef struct packed {
    logic [QPN_W-1:0]   qpn;
    logic [GEN_W-1:0]   gen;
    logic [CHUNK_W-1:0] chunk;
    logic [MSN_W-1:0]   msn;
    logic [15:0]        wqe_idx;
    logic [63:0]        addr;
    logic [3:0]         count;
    logic [3:0]         mtu_log2;
    logic               flush;     // QP in ERROR, every WQE completes with FLUSH
  } fetch_req_t;

  // WQE fields kept per send record
  typedef struct packed {
    opcode_e          opcode;
    logic [31:0]      len;
    logic [63:0]      remote_va;
    logic [KEY_W-1:0] rkey;
    logic [31:0]      imm;
    logic [63:0]      local_va;
  } smt_wqe_t;

  // record fields the engine compares and segments with
  typedef struct packed {
    opcode_e          opcode;
    logic [31:0]      len;
    logic [PSN_W-1:0] npkts;
  } smt_lane_t;

  typedef struct packed {
    logic [CNT_IDX_W-1:0] cnt_idx;
    smt_wqe_t             wqe;
    smt_lane_t            lane;
  } wqe_wr_t;

  typedef struct packed {
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;
    logic [PEER_W-1:0]     peer;
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
    logic [63:0]           haddr;
    logic [31:0]           mlen;
    logic [23:0]           rd_tag;
    logic [MSN_W-1:0]      msn;
  } job_rec_t;

  typedef struct packed {
    logic [QPN_W-1:0]   qpn;
    logic [GEN_W-1:0]   gen;
    logic [RDJOB_W-1:0] job;
    logic [31:0]        mlen;
  } job_run_t;

  typedef struct packed {
    logic [QPN_W-1:0]   qpn;
    logic [GEN_W-1:0]   gen;
    logic [RDJOB_W-1:0] job;
    logic               sent;  // fully sent, the record stays until acknowledged
  } job_free_t;

  // packets for a payload of len bytes at an MTU of 2^mtu_log2
  function automatic logic [PSN_W-1:0] packets_of(logic [31:0] len, logic [3:0] mtu_log2);
    logic [32:0] rounded;
    rounded = {1'b0, len} + ((33'd1 << mtu_log2) - 33'd1);
    return (len == 0) ? PSN_W'(1) : PSN_W'(rounded >> mtu_log2);
  endfunction

endpackage
