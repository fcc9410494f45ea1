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

  // packet descriptor kept per TX buffer slot
  typedef struct packed {
    tx_pkt_t pkt;
    sent_t   info;
  } desc_t;

  typedef struct packed {
    desc_t desc;
    logic  failed;  // a payload beat came back with an error
  } out_t;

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

  // ENGINE STATE
  localparam int JOB_SLOTS = RD_HELD;  // jobs not fully sent plus sent ones awaiting their ACK
  localparam int JSLOT_W = $clog2(JOB_SLOTS);

  typedef struct packed {
    logic [PSN_W-1:0]   first_psn;
    logic [PSN_W-1:0]   npkts;
    logic [31:0]        mlen;
    logic [RDJOB_W-1:0] job;
  } job_slot_t;

  typedef struct packed {
    qp_state_e                 state;
    logic [GEN_W-1:0]          gen;
    logic [PEER_W-1:0]         peer;
    logic [WIRE_QPN_W-1:0]     rqpn;
    logic [GEN_W-1:0]          rgen;
    logic [3:0]                mtu_log2;
    logic [63:0]               sq_base;
    logic [3:0]                sq_log2;
    logic [15:0]               ci;
    logic [MSN_W-1:0]          msn_fetch;    // next MSN given to a fetched WQE
    logic [MSN_W-1:0]          msn_send;     // message being segmented
    logic [PSN_W-1:0]          pkt_idx;      // packets sent of msn_send
    logic [PSN_W-1:0]          next_psn;
    logic [PSN_W-1:0]          psn0;
    logic [CHUNK_W-1:0]        chunk;
    logic                      chunk_valid;
    logic [23:0]               send_count;
    logic [JSLOT_W-1:0]        jhead;
    logic [JSLOT_W:0]          jcount;
    logic [JSLOT_W:0]          jdone;        // jobs from the head fully sent
    logic [PSN_W-1:0]          jpkt;         // packets sent of the current job
    job_slot_t [JOB_SLOTS-1:0] jobs;
    logic [2:0]                max_rd;
  } qp_t;

  typedef struct packed {
    logic             valid;
    logic [GEN_W-1:0] gen;
    logic [PSN_W-1:0] una;
    logic [MSN_W-1:0] credit;
  } ack_t;

  typedef struct packed {
    logic [PSN_W-1:0] first_psn;
    logic [23:0]      recv_idx;
  } lane_psn_t;

  // engine operations
  typedef enum logic [2:0] {
    OP_NONE,
    OP_SWEEP,
    OP_CMD,
    OP_RUN,
    OP_RETX,
    OP_POP
  } op_e;


  typedef struct packed {
    cmd_op_e               op;
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;
    qp_state_e             state;
    logic [PEER_W-1:0]     peer;
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
    logic [3:0]            mtu_log2;
    logic [63:0]           sq_base;
    logic [3:0]            sq_log2;
    logic [PSN_W-1:0]      send_psn;
    logic [2:0]            max_rd;
  } cmd_latch_t;

  // create, destroy and move to RESET start a new incarnation of the QP
  function automatic logic restarts_qp(cmd_op_e op, qp_state_e state);
    return op == CMD_QP_CREATE || op == CMD_QP_DESTROY || op == CMD_QP_MODIFY && state == QPS_RESET;
  endfunction

  // packets for a payload of len bytes at an MTU of 2^mtu_log2
  function automatic logic [PSN_W-1:0] packets_of(logic [31:0] len, logic [3:0] mtu_log2);
    logic [32:0] rounded;
    rounded = {1'b0, len} + ((33'd1 << mtu_log2) - 33'd1);
    return (len == 0) ? PSN_W'(1) : PSN_W'(rounded >> mtu_log2);
  endfunction

endpackage
