// Shared widths, encodings and descriptor types of the transport.
package jsl_pkg;

  // Some constants are published for software and the testbenches only.
  /* verilator lint_off UNUSEDPARAM */

  // SIZES
  localparam int QP_NUM = 4096;  // queue pairs
  localparam int QPN_W = 12;
  localparam int WIRE_QPN_W = 24;
  localparam int GEN_W = 8;
  localparam int PSN_W = 24;
  localparam int MSN_W = 24;
  localparam int WIN = 256;  // receive and send window in PSNs
  localparam int BMP_NUM = 512;  // receive bitmaps and sender scoreboards
  localparam int BMP_IDX_W = 9;
  localparam int TICK_W = 16;  // microsecond ticks of the loss decision
  localparam int LEFT_W = 9;  // ticks until a hole is old, up to 256
  localparam int MR_NUM = 16384;
  localparam int MR_IDX_W = 14;
  localparam int KEY_W = 32;
  localparam int MR_TAG_W = KEY_W - MR_IDX_W;
  localparam int CNT_NUM = 4096;  // message counters
  localparam int CNT_IDX_W = 12;
  localparam int CHUNK_NUM = 512;  // counter chunks of eight
  localparam int CHUNK_W = 9;
  localparam int MSG_WIN = 8;  // messages open per QP and direction
  localparam int CQ_NUM = 256;
  localparam int CQ_W = 8;
  localparam int PEER_NUM = 1024;
  localparam int PEER_W = 10;
  localparam int PATH_NUM = 32;
  localparam int PATH_W = 5;
  localparam int RDJOB_NUM = 512;
  localparam int RDJOB_W = 9;
  localparam int MAX_RD = 4;
  localparam int RD_HELD = 2 * MAX_RD;  // read job records one QP may hold
  localparam int TXBUF_SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int RXBUF_ROWS = 256;
  localparam int ROW_W = 8;
  localparam int MTU_MAX = 4096;
  localparam int PAYLEN_W = 13;  // 0 to 4096 bytes
  localparam int SMT_PER_QP = 8;
  localparam int TIMER_SLOTS = 1024;
  localparam int RETRY_LIMIT = 7;

  // STREAM AND HOST WIDTHS
  localparam int MAC_DW = 2048;
  localparam int MAC_KW = MAC_DW / 8;
  localparam int MAC_BEAT_BYTES = MAC_KW;
  localparam int AXI_AW = 64;
  localparam int AXI_DW = 1024;
  localparam int AXI_SW = AXI_DW / 8;
  localparam int AXI_IDW = 6;
  localparam int AXI_BEAT_BYTES = AXI_SW;
  localparam int AXI_WR_IDS = 64;
  localparam int AXI_RD_IDS = 32;
  localparam int AXI_CQE_IDS = 8;  // write IDs kept for CQEs
  localparam int AXI_WR_MAX_BEATS = 16;
  localparam int AXI_RD_MAX_BEATS = 32;
  localparam int HOST_PORTS = 2;
  localparam int AXI_USER_W = 64;  // client tag echoed with B and R

  localparam int APB_AW = 16;
  localparam int APB_DW = 32;

  // FIXED LATENCIES OF LOOKUP PORTS
  localparam int CHK_LAT = 4;  // protection check port, request to response
  localparam int PATH_LAT = 2;  // path selector lookup
  localparam int RXBUF_LAT = 2;  // RX buffer read
  localparam int TXBUF_LAT = 2;  // TX buffer read
  localparam int VERDICT_SLACK = 16;  // verdicts a sink takes after raising hold

  // TRANSPORT HEADER
  localparam logic [7:0] TH_VERSION = 8'd1;
  localparam int TH_BASE_BYTES = 24;
  localparam int TH_SACK_BYTES = 32;

  // byte offsets inside the transport header, big-endian fields
  localparam int TH_OFF_VER = 0;
  localparam int TH_OFF_OPCODE = 1;
  localparam int TH_OFF_FLAGS = 2;
  localparam int TH_OFF_PATH = 3;
  localparam int TH_OFF_DQPN = 4;  // 3 bytes
  localparam int TH_OFF_DGEN = 7;
  localparam int TH_OFF_PSN = 8;  // 3 bytes, byte 11 reserved
  localparam int TH_OFF_MSN = 12;  // 3 bytes, byte 15 reserved
  localparam int TH_OFF_MOFF = 16;
  localparam int TH_OFF_MLEN = 20;
  localparam int TH_OFF_VA = 24;  // WRITE, WRITE_IMM, READ_REQ
  localparam int TH_OFF_RKEY = 32;
  localparam int TH_OFF_IMM = 36;  // WRITE_IMM
  localparam int TH_OFF_RREQ_TAG = 36;  // READ_REQ, byte 36 reserved, tag in 37..39
  localparam int TH_OFF_RECV_IDX = 24;  // SEND, byte 24 reserved, index in 25..27
  localparam int TH_OFF_RRESP_TAG = 24;  // READ_RESP, byte 24 reserved, tag in 25..27
  localparam int TH_OFF_ACK_PSN = 24;  // ACK, byte 24 reserved
  localparam int TH_OFF_ACK_CREDIT = 28;  // ACK, byte 28 reserved
  localparam int TH_OFF_ACK_NACK = 32;
  localparam int TH_OFF_ACK_ECN_PATH = 33;
  localparam int TH_OFF_ACK_FLAGS = 34;  // bit 0 SACK present, byte 35 reserved
  localparam int TH_OFF_ACK_SACK = 36;  // 32 bytes, bit i of byte k is PSN cum + 8k + i

  localparam int FLAG_LAST = 0;
  localparam int FLAG_ACKREQ = 1;
  localparam int FLAG_ECN_ECHO = 2;
  localparam int FLAG_RETX = 3;

  typedef enum logic [3:0] {
    OP_WRITE       = 4'd0,
    OP_WRITE_IMM   = 4'd1,
    OP_SEND        = 4'd2,
    OP_READ_REQ    = 4'd3,
    OP_READ_RESP   = 4'd4,
    OP_ACK         = 4'd5,
    OP_PROBE       = 4'd6,
    OP_PROBE_REPLY = 4'd7,
    OP_ACK_REQ     = 4'd8
  } opcode_e;

  typedef enum logic [3:0] {
    NACK_NONE     = 4'd0,
    NACK_GAP      = 4'd1,
    NACK_RESOURCE = 4'd2,
    NACK_RNR      = 4'd3,
    NACK_PROT     = 4'd4,
    NACK_INVALID  = 4'd5,
    NACK_REMOTE   = 4'd6
  } nack_e;

  // transport header length for an opcode
  function automatic int unsigned th_bytes(opcode_e opcode, logic sack_present);
    case (opcode)
      OP_WRITE:     return 36;
      OP_WRITE_IMM: return 40;
      OP_SEND:      return 28;
      OP_READ_REQ:  return 40;
      OP_READ_RESP: return 28;
      OP_ACK:       return sack_present ? 68 : 36;
      default:      return TH_BASE_BYTES;
    endcase
  endfunction

  // parsed transport header, the same on both sides of the wire
  typedef struct packed {
    opcode_e               opcode;
    logic [3:0]            flags;
    logic [PATH_W-1:0]     path;
    logic [WIRE_QPN_W-1:0] dqpn;
    logic [GEN_W-1:0]      dgen;
    logic [PSN_W-1:0]      psn;
    logic [MSN_W-1:0]      msn;
    logic [31:0]           moff;
    logic [31:0]           mlen;
    logic [63:0]           va;
    logic [KEY_W-1:0]      rkey;
    logic [31:0]           imm;
    logic [23:0]           recv_idx;
    logic [23:0]           rd_tag;        // {msn[11:0], send counter index}
    logic [PSN_W-1:0]      ack_psn;
    logic [MSN_W-1:0]      ack_credit;
    nack_e                 nack;
    logic [PATH_W-1:0]     ecn_path;
    logic                  sack_present;
    logic [WIN-1:0]        sack;
  } th_t;

  // QP STATES AND COMMANDS
  typedef enum logic [2:0] {
    QPS_NONE  = 3'd0,  // not created or destroyed
    QPS_RESET = 3'd1,
    QPS_RTR   = 3'd2,
    QPS_RTS   = 3'd3,
    QPS_ERROR = 3'd4
  } qp_state_e;

  typedef enum logic [3:0] {
    CMD_NOP        = 4'd0,
    CMD_QP_CREATE  = 4'd1,  // new generation, state RESET, full configuration
    CMD_QP_MODIFY  = 4'd2,  // new generation, state from cfg.state
    CMD_QP_DESTROY = 4'd3,  // new generation, state NONE
    CMD_QP_ATTR    = 4'd4,  // path mask, timeout, reorder time; generation kept
    CMD_QP_ERROR   = 4'd5,  // hardware move to ERROR; generation kept
    CMD_MR_WRITE   = 4'd6,
    CMD_PEER_WRITE = 4'd7,
    CMD_CQ_WRITE   = 4'd8
  } cmd_op_e;

  localparam int RIGHT_LOCAL_WRITE = 0;
  localparam int RIGHT_REMOTE_WRITE = 1;
  localparam int RIGHT_REMOTE_READ = 2;

  typedef struct packed {
    qp_state_e             state;
    logic [PEER_W-1:0]     peer;
    logic [WIRE_QPN_W-1:0] rqpn;          // QP number at the peer
    logic [GEN_W-1:0]      rgen;          // generation of the peer QP
    logic [15:0]           pd;
    logic [3:0]            mtu_log2;      // 8 to 12
    logic [63:0]           sq_base;
    logic [3:0]            sq_log2;       // entries, 64 bytes each
    logic [CQ_W-1:0]       send_cq;
    logic [63:0]           rq_base;
    logic [3:0]            rq_log2;       // slots
    logic [4:0]            rq_slot_log2;  // slot bytes
    logic [KEY_W-1:0]      rq_lkey;
    logic [CQ_W-1:0]       recv_cq;
    logic [2:0]            max_rd;
    logic [7:0]            reorder_us;    // reorder time
    logic [9:0]            timeout_us;    // initial retransmission timeout
    logic [PATH_NUM-1:0]   path_mask;
    logic [PSN_W-1:0]      send_psn;      // first PSN sent
    logic [PSN_W-1:0]      recv_psn;      // first PSN expected
  } qp_cfg_t;

  typedef struct packed {
    logic                valid;
    logic [MR_TAG_W-1:0] tag;
    logic [15:0]         pd;
    logic [2:0]          rights;
    logic [63:0]         base;
    logic [47:0]         len;
  } mr_t;

  typedef struct packed {
    logic         valid;
    logic [47:0]  mac;
    logic         vlan_en;
    logic [15:0]  vlan_tci;
    logic         ipv6;
    logic [127:0] ip;        // IPv4 in bits 31:0
  } peer_t;

  typedef struct packed {
    logic        valid;
    logic [63:0] base;
    logic [4:0]  log2;    // entries, 32 bytes each
    logic        irq_en;
  } cq_t;

  typedef struct packed {
    cmd_op_e             op;
    logic [QPN_W-1:0]    qpn;
    logic [GEN_W-1:0]    gen;    // generation after the command
    qp_cfg_t             cfg;
    logic [MR_IDX_W-1:0] index;  // MR, peer or CQ entry
    mr_t                 mr;
    peer_t               peer;
    cq_t                 cq;
  } cmd_t;

  // units on the command bus, in engine port order
  localparam int CMDU_CTX = 0;
  localparam int CMDU_PLACE = 1;
  localparam int CMDU_CMPL = 2;
  localparam int CMDU_ACK = 3;
  localparam int CMDU_SCHED = 4;
  localparam int CMDU_RETX = 5;
  localparam int CMDU_PATH = 6;
  localparam int CMDU_BUILD = 7;
  localparam int CMD_UNITS = 8;

  // sources of QP error events and of counter events
  localparam int ERRS_CTX = 0;
  localparam int ERRS_CMPL = 1;
  localparam int ERRS_SCHED = 2;
  localparam int ERRS_RETX = 3;
  localparam int ERR_SOURCES = 4;
  localparam int CNTS_PARSE = 0;
  localparam int CNTS_RETX = 1;
  localparam int CNTS_BUILD = 2;
  localparam int CNTS_CMPL = 3;
  localparam int CNTS_PATH = 4;
  localparam int CNTS_ACK = 5;
  localparam int CNTS_CQ_FULL = 6;
  localparam int CNT_SOURCES = 7;

  // GLOBAL CONFIGURATION FROM REGISTERS
  typedef struct packed {
    logic             enable;
    logic [15:0]      udp_dport;
    logic [47:0]      local_mac;
    logic [31:0]      local_ip4;
    logic [127:0]     local_ip6;
    logic [7:0]       ip_ttl;
    logic [5:0]       steer_bit;
    logic [7:0]       ack_count;     // accepted packets per coalesced ACK
    logic [15:0]      ack_delay;     // cycles before a timer ACK
    logic [9:0]       us_cycles;     // cycles per microsecond
    logic [CHUNK_W:0] rx_reserve;    // counter chunks kept for receive windows
    logic [3:0]       strike_limit;
    logic [15:0]      probe_us;
  } cfg_t;

  // DROP CAUSES AND COUNTERS
  typedef enum logic [5:0] {
    DROP_NONE        = 6'd0,
    DROP_MAC_ERR     = 6'd1,
    DROP_RUNT        = 6'd2,
    DROP_ETHERTYPE   = 6'd3,
    DROP_VLAN        = 6'd4,
    DROP_DST_ADDR    = 6'd5,
    DROP_IP4_CSUM    = 6'd6,
    DROP_IP_HDR      = 6'd7,   // version, options, fragment
    DROP_IP_LEN      = 6'd8,
    DROP_UDP_LEN     = 6'd9,
    DROP_UDP_PORT    = 6'd10,
    DROP_TH_HDR      = 6'd11,  // version, opcode, length for the opcode
    DROP_CRC         = 6'd12,
    DROP_NO_BUF      = 6'd13,
    DROP_QPN_RANGE   = 6'd14,
    DROP_QP_STATE    = 6'd15,
    DROP_GEN         = 6'd16,
    DROP_SRC         = 6'd17,
    DROP_PSN_WINDOW  = 6'd18,
    DROP_DUPLICATE   = 6'd19,
    DROP_BMP_POOL    = 6'd20,
    DROP_MSG_WINDOW  = 6'd21,  // message window or counter chunk pool
    DROP_MSG_LEN     = 6'd22,
    DROP_PAY_MTU     = 6'd23,
    DROP_KEY         = 6'd24,
    DROP_PD          = 6'd25,
    DROP_ACCESS      = 6'd26,
    DROP_BOUNDS      = 6'd27,
    DROP_RQ_EMPTY    = 6'd28,
    DROP_RQ_OVERRUN  = 6'd29,
    DROP_READ_TAG    = 6'd30,
    DROP_READ_LEN    = 6'd31,
    DROP_READ_JOBS   = 6'd32,
    DROP_ACK_WINDOW  = 6'd33,
    DROP_OPCODE_ROLE = 6'd34,  // opcode not valid for the QP or message
    DROP_MSG_RANGE   = 6'd35,  // offset and payload outside the message length
    DROP_DISABLED    = 6'd36,  // frame started while CTRL.enable was clear
    DROP_ACK_FULL    = 6'd37   // NACK or ECN echo with the ACK queue full while disabled
  } drop_e;

  localparam int DROP_CAUSES = 38;

  typedef enum logic [5:0] {
    CNT_RETX_NACK    = 6'd48,  // packets resent after loss detection
    CNT_RETX_TIMEOUT = 6'd49,  // packets resent after a timeout
    CNT_TIMEOUTS     = 6'd50,
    CNT_ACK_REQ      = 6'd51,  // ACK_REQ packets sent
    CNT_RX_PKTS      = 6'd52,  // packets accepted
    CNT_TX_PKTS      = 6'd53,  // packets sent
    CNT_QP_ERRORS    = 6'd54,
    CNT_CQ_FULL      = 6'd55,  // retirements held by a full CQ
    CNT_CQE_ERRORS   = 6'd56,  // CQE writes answered with an error
    CNT_CHUNK_WAITS  = 6'd57,  // QP directions queued for a counter chunk
    CNT_RATE_DROP    = 6'd58   // rate hook events lost on a full queue
  } cnt_extra_e;

  localparam int CNT_IDS = 64;
  typedef logic [5:0] cnt_id_t;  // drop_e value or cnt_extra_e value

  // COMPLETION STATUS
  typedef enum logic [7:0] {
    ST_OK          = 8'd0,
    ST_FLUSH       = 8'd1,  // flushed by the error state
    ST_RETRY       = 8'd2,  // retry limit
    ST_REMOTE_PROT = 8'd3,  // fatal NACK, protection
    ST_REMOTE_INV  = 8'd4,  // fatal NACK, invalid request
    ST_REMOTE_ERR  = 8'd5,  // fatal NACK, remote failure
    ST_LOCAL_HOST  = 8'd6,  // AXI error response
    ST_LOCAL_PROT  = 8'd7   // READ_RESP refused at the requester
  } status_e;

  // HOST MEMORY FORMATS, little-endian, byte 0 in bits 7:0
  localparam int WQE_BYTES = 64;
  localparam int CQE_BYTES = 32;

  typedef struct packed {
    logic [159:0] rsvd;       // 44
    logic [31:0]  rkey;       // 40
    logic [63:0]  remote_va;  // 32
    logic [31:0]  imm;        // 28
    logic [31:0]  lkey;       // 24
    logic [63:0]  local_va;   // 16
    logic [63:0]  wr_id;      // 8
    logic [31:0]  length;     // 4
    logic [15:0]  rsvd2;      // 2
    logic [7:0]   flags;      // 1
    logic [7:0]   opcode;     // 0, opcode_e of WRITE, WRITE_IMM, SEND, READ_REQ
  } wqe_t;

  localparam int CQE_FLAG_PHASE = 0;  // flips on every pass around the ring
  localparam int CQE_FLAG_IMM = 1;
  localparam int CQE_FLAG_RECV = 2;

  typedef struct packed {
    logic [7:0]  gen;       // 31
    logic [7:0]  flags;     // 30
    logic [7:0]  status;    // 29
    logic [7:0]  opcode;    // 28
    logic [31:0] recv_idx;  // 24
    logic [31:0] msn;       // 20
    logic [31:0] qpn;       // 16
    logic [31:0] imm;       // 12
    logic [31:0] byte_len;  // 8
    logic [63:0] wr_id;     // 0, send side; receive side gives zero
  } cqe_t;

  // RECEIVE DESCRIPTOR, parser to context pipeline
  typedef struct packed {
    logic [ROW_W-1:0]    row;        // first buffer row of the frame
    logic [ROW_W-1:0]    end_row;    // row after the last row of the frame
    logic [7:0]          pay_off;    // payload byte in the first beat
    logic [PAYLEN_W-1:0] pay_len;
    logic                ipv6;
    logic [127:0]        src_ip;
    logic                ecn_ce;
    logic [15:0]         udp_sport;
    th_t                 th;
  } rx_desc_t;

  // INTERNAL OPERATIONS INTO THE CONTEXT PIPELINE
  typedef enum logic [2:0] {
    CTX_PKT      = 3'd0,
    CTX_PROBE    = 3'd1,  // ACK timer, returns the receive state
    CTX_RETIRE   = 3'd2,  // receive message retired
    CTX_JOB_FREE = 3'd3,  // read job record returned
    CTX_RQ_POST  = 3'd4,  // receive ring producer index
    CTX_CMD      = 3'd5,
    CTX_JOB_SENT = 3'd6   // read job fully sent, its record stays
  } ctx_kind_e;

  typedef struct packed {
    ctx_kind_e          kind;
    logic [QPN_W-1:0]   qpn;
    logic [GEN_W-1:0]   gen;
    logic [MSN_W-1:0]   msn;
    opcode_e            opcode;
    logic [RDJOB_W-1:0] rdjob;
    logic [23:0]        index;   // receive ring producer index
    logic               hole;    // probe of the hole timer
  } ctx_op_t;

  // VERDICT, context pipeline to every receive-side unit
  typedef enum logic [1:0] {
    VD_ACCEPT = 2'd0,
    VD_DUP    = 2'd1,
    VD_DROP   = 2'd2
  } decision_e;

  typedef struct packed {
    ctx_kind_e             kind;
    decision_e             decision;
    drop_e                 cause;
    rx_desc_t              desc;
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;
    logic [PEER_W-1:0]     peer;
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
    logic [CQ_W-1:0]       recv_cq;
    // placement
    logic [63:0]           haddr;
    logic [CNT_IDX_W-1:0]  cnt_idx;
    logic                  msg_open;       // first accepted packet of its message
    // receive state after this operation
    logic [PSN_W-1:0]      cum_psn;
    logic [MSN_W-1:0]      credit;
    logic                  credit_moved;
    logic                  sack_present;
    logic [WIN-1:0]        sack;           // bit i is PSN cum_psn + i
    nack_e                 nack;
    logic [PSN_W-1:0]      nack_psn;
    logic                  gap_wait;       // a hole is held and not yet NACKed
    logic                  gap_start;      // the hole at cum_psn took its tick here
    logic [LEFT_W-1:0]     gap_left;       // ticks until that hole is old
    logic                  hole_probe;     // verdict of a hole timer probe
    // read job and retire
    logic [RDJOB_W-1:0]    rdjob;
    logic [MSN_W-1:0]      retire_msn;
    opcode_e               retire_opcode;
  } verdict_t;

  // PROTECTION CHECK PORT
  typedef enum logic [2:0] {
    CHK_WRITE     = 3'd0,
    CHK_SEND      = 3'd1,
    CHK_READ_REQ  = 3'd2,
    CHK_READ_RESP = 3'd3,
    CHK_MR_WRITE  = 3'd4   // slot of an MR_WRITE, no packet check
  } chk_kind_e;

  typedef struct packed {
    chk_kind_e        kind;
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [15:0]      pd;
    logic [KEY_W-1:0] key;
    logic [63:0]      addr;    // first byte, READ_RESP: offset only
    logic [31:0]      len;     // bytes touched
    logic [23:0]      rd_tag;
    logic [31:0]      mlen;
  } chk_req_t;

  typedef struct packed {
    logic                 ok;
    drop_e                cause;
    logic [63:0]          haddr;
    logic [CNT_IDX_W-1:0] cnt_idx;  // READ_RESP: the Read's send counter
  } chk_rsp_t;

  // POOLS
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [RDJOB_W-1:0] rdjob_t;

  // RX AND TX BUFFERS
  typedef logic [ROW_W-1:0] rxbuf_req_t;
  typedef logic [MAC_DW-1:0] rxbuf_rsp_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [4:0]        beat;  // 256-byte beat within the 4 KB slot
  } txbuf_req_t;
  typedef logic [MAC_DW-1:0] txbuf_rsp_t;

  // TRANSMIT PACKETS, scheduler, ACK generator, path selector and
  // retransmission tracker to the egress builder
  typedef struct packed {
    th_t                 th;
    logic [PEER_W-1:0]   peer;
    logic [15:0]         udp_sport;
    logic                has_payload;
    logic [SLOT_W-1:0]   slot;
    logic [PAYLEN_W-1:0] pay_len;
  } tx_pkt_t;

  // SCHEDULER AND RETRANSMISSION TRACKER
  typedef struct packed {
    logic [QPN_W-1:0]     qpn;
    logic [GEN_W-1:0]     gen;
    logic [PSN_W-1:0]     psn;
    logic [MSN_W-1:0]     msn;
    opcode_e              opcode;
    logic                 last;       // last PSN of its message
    logic                 resend;     // not the first send of this PSN
    logic                 read_resp;  // PSN of a read job, outside the MSN window
    logic [CNT_IDX_W-1:0] cnt_idx;
  } sent_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [PSN_W-1:0] una;
    logic [MSN_W-1:0] credit;  // peer MSN credit, messages below credit + 8 may start
  } ackinfo_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [PSN_W-1:0] psn;
    logic [8:0]       count;    // PSNs from psn on
    logic             timeout;
  } rtq_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [MSN_W-1:0] msn;
    status_e          status;  // ST_OK or the fatal NACK's status
  } msgack_t;

  typedef struct packed {
    logic [QPN_W-1:0]     qpn;
    logic [GEN_W-1:0]     gen;
    logic [MSN_W-1:0]     msn;
    logic [CNT_IDX_W-1:0] cnt_idx;
    opcode_e              opcode;
    status_e              status;
  } retire_t;

  // send message opened by the scheduler when its WQE is fetched
  typedef struct packed {
    logic [QPN_W-1:0]     qpn;
    logic [GEN_W-1:0]     gen;
    logic [MSN_W-1:0]     msn;
    logic [CNT_IDX_W-1:0] cnt_idx;
    opcode_e              opcode;
    logic [31:0]          len;
    logic [63:0]          wr_id;
    logic [15:0]          wqe_idx;
    status_e              status;   // not ST_OK: the message is done with this status
    logic                 mark;     // only puts status on an open message
  } msgopen_t;

  // read placement table entry, one per send counter
  typedef struct packed {
    logic                 valid;
    logic [CNT_IDX_W-1:0] cnt_idx;
    logic [QPN_W-1:0]     qpn;
    logic [GEN_W-1:0]     gen;
    logic [MSN_W-1:0]     msn;
    logic [63:0]          va;
    logic [31:0]          len;
    logic [KEY_W-1:0]     lkey;
  } rdtab_t;

  // PATH SELECTOR
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [PSN_W-1:0] psn;
    logic             resend;
  } path_req_t;

  typedef struct packed {
    logic [PATH_W-1:0] path;
    logic [15:0]       udp_sport;
  } path_rsp_t;

  // UDP source port of a path; the fabric steers on bits 4:0
  function automatic logic [15:0] sport_of(logic [PATH_W-1:0] path, logic [QPN_W-1:0] qpn);
    return {2'b11, qpn[8:0] ^ {6'd0, qpn[11:9]}, path};
  endfunction

  typedef enum logic [1:0] {
    RATE_ECN     = 2'd0,
    RATE_LOSS    = 2'd1,
    RATE_TIMEOUT = 2'd2
  } rate_kind_e;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [PSN_W-1:0]  psn;
    logic [PATH_W-1:0] path;  // valid for RATE_ECN, taken from the ACK
    rate_kind_e        kind;
  } loss_t;

  typedef struct packed {
    logic [QPN_W-1:0]  qpn;
    logic [PATH_W-1:0] path;
    rate_kind_e        kind;
  } rate_t;

  // HOST PORT CLIENTS
  typedef struct packed {
    logic [AXI_AW-1:0]     addr;
    logic [7:0]            len;   // beats minus one
    logic [AXI_USER_W-1:0] user;
  } axi_req_t;

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    logic [AXI_SW-1:0] strb;
    logic              last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_USER_W-1:0] user;
    logic                  err;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_DW-1:0]     data;
    logic                  last;
    logic [AXI_USER_W-1:0] user;
    logic                  err;
  } axi_r_t;

  // placement bytes returned by write responses
  typedef struct packed {
    logic [CNT_IDX_W-1:0] cnt_idx;
    logic [QPN_W-1:0]     qpn;
    logic [GEN_W-1:0]     gen;
    logic [12:0]          bytes;
    logic                 err;
    logic                 send_side;  // READ_RESP bytes on a send counter
  } bytes_t;

  // DOORBELLS AND EVENTS
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [15:0]      pi;
  } sq_db_t;

  typedef struct packed {
    logic [CQ_W-1:0] cq;
    logic [15:0]     ci;
    logic            arm;
  } cq_db_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    status_e          status;
  } qp_err_t;

  typedef struct packed {
    logic [CQ_W-1:0] cq;
    logic [15:0]     index;
  } cqe_err_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
