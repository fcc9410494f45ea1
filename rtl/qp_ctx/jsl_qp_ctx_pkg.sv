// Record layouts shared by the stages of the queue-pair context pipeline.
package jsl_qp_ctx_pkg;
  import jsl_pkg::*;

  // receive state, written back by every operation
  typedef struct packed {
    qp_state_e            state;
    logic [GEN_W-1:0]     gen;
    logic [PSN_W-1:0]     cum;          // next PSN expected
    logic [PSN_W-1:0]     high;         // highest PSN received while a gap is open
    logic                 bmp_valid;
    logic [BMP_IDX_W-1:0] bmp;
    logic                 gap_nacked;   // hole at cum NACKed
    logic [TICK_W-1:0]    gap_tick;     // tick at which the hole at cum was first overtaken
    logic [15:0]          rq_pi;        // receive ring producer index
    logic [15:0]          rq_ci;        // receive ring slots consumed
    logic [MSN_W-1:0]     head;         // oldest unretired receive MSN
    logic [MSG_WIN-1:0]   open;
    logic                 chunk_valid;
    chunk_t               chunk;
    logic [3:0]           lag;          // retirements not advertised while the pool is short
    logic [2:0]           rd_count;     // Reads whose READ_RESPs are not all sent
    logic [3:0]           rd_held;      // read job records held by the scheduler
  } ctx_dyn_t;

  // configuration, written only by commands
  typedef struct packed {
    logic [PEER_W-1:0]     peer;
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
    logic [15:0]           pd;
    logic [3:0]            mtu_log2;
    logic [63:0]           rq_base;
    logic [3:0]            rq_log2;
    logic [4:0]            rq_slot_log2;
    logic [KEY_W-1:0]      rq_lkey;
    logic [CQ_W-1:0]       recv_cq;
    logic [2:0]            max_rd;
  } ctx_cfg_t;

  // first packet of an open message
  typedef struct packed {
    logic [31:0] mlen;
    opcode_e     opcode;
  } ctx_msg_t;

  typedef struct packed {
    logic         valid;
    logic         ipv6;
    logic [127:0] ip;
  } ctx_peer_t;

  // operation moving down the pipeline
  typedef struct packed {
    logic             valid;
    ctx_kind_e        kind;
    logic             in_range;
    logic [QPN_W-1:0] qpn;
    rx_desc_t         desc;
    ctx_op_t          op;
  } ctx_pipe_t;

  // checks prepared ahead of the commit
  typedef struct packed {
    logic peer_ok;
    logic state_ok;
    logic gen_ok;
    logic tracked;     // carries a PSN of the receive sequence
    logic control;     // ACK, ACK_REQ, PROBE, PROBE_REPLY
    logic window_op;   // opens or continues a receive message
    logic opcode_bad;
    logic range_bad;
    logic mtu_bad;
    logic rq_empty;
    logic overrun;
    logic msn_out;
    logic slot_open;
    logic len_bad;
    logic jobs_full;
    logic op_live;     // internal operation matches the QP generation and state
  } ctx_flags_t;

  function automatic logic is_tracked(opcode_e opcode);
    return opcode inside {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ, OP_READ_RESP};
  endfunction

  function automatic logic is_control(opcode_e opcode);
    return opcode inside {OP_ACK, OP_ACK_REQ, OP_PROBE, OP_PROBE_REPLY};
  endfunction

  function automatic logic is_window_op(opcode_e opcode);
    return opcode inside {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ};
  endfunction

endpackage
