// Internal types of the retransmission tracker.
package jsl_retx_pkg;
  import jsl_pkg::*;

  localparam int SLOT_NUM_W = 11;  // timer slot number, the wheel index and a lap bit
  localparam int TIMEOUT_W = 10;  // microseconds
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_MAX = 10'd1000;
  localparam int OFFSET_W = 8;  // PSN offset inside the send window
  localparam int COUNT_W = 9;  // PSNs in one run, 1 to 256
  localparam int READS_W = 4;  // acknowledged Reads not yet retired
  localparam int RUN_MAX = 8;  // sent packets in one run
  localparam int RUN_W = 4;
  localparam int SENTQ_DEPTH = 16;
  localparam int STALE_W = 2;  // stale plain ACKs discarded into one queued ACK
  localparam int BALANCE_MAX = 16;  // ACK operations less sent packets, either way
  localparam int BALANCE_W = 6;

  // scoreboard entry, both bitmaps relative to una
  typedef struct packed {
    logic [WIN-1:0] refused;  // named by a resource or RNR NACK
    logic [WIN-1:0] sacked;
  } board_t;

  // ACK verdict as kept in the input queue
  typedef struct packed {
    logic [QPN_W-1:0]   qpn;
    logic [GEN_W-1:0]   gen;
    logic [PSN_W-1:0]   ack_psn;
    logic [MSN_W-1:0]   credit;
    nack_e              nack;
    logic [PSN_W-1:0]   nack_psn;
    logic               ecn_echo;
    logic [PATH_W-1:0]  ecn_path;
    logic               sack_present;
    logic [WIN-1:0]     sack;
    logic [STALE_W-1:0] stale;
  } ack_item_t;

  // run of sent packets of one QP, packet i with PSN psn + i and MSN msn + i
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [PSN_W-1:0] psn;
    logic [MSN_W-1:0] msn;
    opcode_e          opcode;     // of the first packet
    logic             last;       // of the first packet, set in every later one
    logic             read_resp;
    logic [RUN_W-1:0] count;      // 1 to RUN_MAX
  } sent_run_t;

  // Read retirement from the completion tracker
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [MSN_W-1:0] msn;
  } read_done_t;

  // command fields the window uses
  typedef struct packed {
    cmd_op_e               op;
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;
    qp_state_e             state;
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
    logic [PEER_W-1:0]     peer;
    logic [TIMEOUT_W-1:0]  timeout;
    logic [PATH_NUM-1:0]   path_mask;
    logic [PSN_W-1:0]      send_psn;
  } cmd_fields_t;

  // resend request from the window to the retransmit queue
  typedef enum logic [1:0] {
    RS_LOSS    = 2'd0,  // hole named by a gap NACK
    RS_TIMEOUT = 2'd1,  // PSNs older than the timer after a timeout
    RS_NACK    = 2'd2   // PSNs named by resource or RNR NACKs
  } resend_kind_e;

  typedef struct packed {
    logic [QPN_W-1:0]    qpn;
    logic [GEN_W-1:0]    gen;
    logic [PSN_W-1:0]    base;
    logic [WIN-1:0]      sacked;  // bit i is PSN base + i
    logic [OFFSET_W-1:0] low;     // first offset to resend
    logic [OFFSET_W-1:0] high;    // last offset to resend
    resend_kind_e        kind;
  } resend_t;

  // message acknowledgments of one operation: count from msn with status,
  // then optionally one more message with its own status
  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [MSN_W-1:0] msn;
    logic [3:0]       count;
    status_e          status;
    logic             extra;
    logic [MSN_W-1:0] extra_msn;
    status_e          extra_status;
  } ack_batch_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [SLOT_NUM_W-1:0] slot;
  } relink_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic [SLOT_NUM_W-1:0] slot;
  } expiry_t;

  // per-QP send window record
  typedef struct packed {
    qp_state_e             state;
    logic [GEN_W-1:0]      gen;
    logic [PSN_W-1:0]      una;
    logic [PSN_W-1:0]      next;
    logic [PSN_W-1:0]      cursor;        // holes below are queued
    logic [2:0]            retries;
    logic [OFFSET_W:0]     mark;          // PSNs from una sent before the timer started
    logic [TIMEOUT_W-1:0]  timeout;       // current, microseconds
    logic [TIMEOUT_W-1:0]  base_timeout;
    logic [MSN_W-1:0]      credit;        // peer MSN credit
    logic [MSN_W-1:0]      head;          // oldest unacknowledged message
    logic [MSN_W-1:0]      top;           // highest MSN sent plus one
    logic [PATH_W-1:0]     path;          // lowest enabled path
    logic                  board_valid;
    logic [BMP_IDX_W-1:0]  board;
    logic                  pend;          // refused PSN kept without a scoreboard
    logic [PSN_W-1:0]      pend_psn;
    logic [READS_W-1:0]    reads;
    logic                  armed;
    logic [SLOT_NUM_W-1:0] slot;          // deadline
    logic                  linked;        // on the wheel or its expiry on the way
    logic [SLOT_NUM_W-1:0] link_slot;     // at or before the deadline while armed
    logic [WIRE_QPN_W-1:0] rqpn;
    logic [GEN_W-1:0]      rgen;
    logic [PEER_W-1:0]     peer;
  } window_t;

  typedef struct packed {
    logic             known;
    logic             read;
    logic [PSN_W-1:0] last;
  } msg_last_t;

  typedef msg_last_t [MSG_WIN-1:0] msg_row_t;

  // operation kinds of the send window
  typedef enum logic [2:0] {
    OK_CMD,
    OK_ACK,
    OK_SENT,
    OK_EXPIRY,
    OK_RETIRE
  } win_kind_e;

  // operation as it moves through the send window
  typedef struct packed {
    win_kind_e             kind;
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;   // of a Read retirement
    logic [MSN_W-1:0]      msn;   // of a Read retirement
    cmd_fields_t           cmd;
    ack_item_t             ack;
    sent_run_t             sent;
    logic [SLOT_NUM_W-1:0] slot;
  } win_op_t;

  // sequence arithmetic done in stage 1, one stage ahead of its use
  typedef struct packed {
    logic                span_zero;      // next == una
    logic [OFFSET_W-1:0] span_last;      // next - una - 1
    logic [OFFSET_W:0]   span_full;      // next - una
    logic [OFFSET_W:0]   span_ack;       // next - ack_psn
    logic [OFFSET_W:0]   span_run;       // next - una after the sent run
    logic [OFFSET_W:0]   mark_low;       // mark, at least una + 1
    logic                mark_ahead;     // mark beyond the cursor
    logic [PSN_W-1:0]    mark_psn;
    logic [MSN_W-1:0]    open_old;       // top - head
    logic [OFFSET_W:0]   ack_adv;        // ack_psn - una
    logic                ack_in_window;
    logic                ack_all;        // ack_psn == next
    logic                sack_ok;
    logic                credit_newer;
    logic                blocked_old;
    logic                blocked_ack;
    logic [OFFSET_W:0]   cursor_off;
    logic                cursor_behind;
    logic                pend_acked;
    logic                pend_in;
    logic [OFFSET_W-1:0] pend_off;
    logic                nack_refused;
    logic [OFFSET_W-1:0] nack_off;
    logic                late_refused;   // refusal in a NACK overtaken by a later ACK
    logic [OFFSET_W-1:0] late_off;       // its PSN from una
    logic                gap_in;         // gap NACK naming a PSN in [ack_psn, next)
    logic [PSN_W-1:0]    gap_next;       // PSN after the one named
    logic [3:0]          done_count;
    logic [READS_W-1:0]  done_reads;
    logic                hold_found;
    logic [2:0]          hold_index;
    logic [3:0]          read_back;      // head - oldest unretired Read below it
    logic                retire_near;    // retired MSN still has its row slot

    // sent run
    logic                    run_extends;
    logic [PSN_W-1:0]        run_next;
    logic                    run_opens;
    logic [MSN_W-1:0]        run_top;
    logic                    blocked_run;
    logic [MSG_WIN-1:0]      slot_open;
    logic [MSG_WIN-1:0]      slot_read;
    logic [MSG_WIN-1:0]      slot_mark;
    logic [MSG_WIN-1:0]      slot_carry;   // last PSN of the slot in the upper block
    logic [MSG_WIN-1:0][2:0] slot_low;     // its three low bits
    logic [PSN_W-4:0]        psn_up;       // upper PSN bits of the first PSN plus one
  } win_pre_t;

endpackage
