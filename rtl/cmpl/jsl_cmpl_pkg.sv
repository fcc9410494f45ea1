// Internal types of the message completion tracker.
package jsl_cmpl_pkg;
  import jsl_pkg::*;

  localparam logic DIR_RECV = 1'b0;
  localparam logic DIR_SEND = 1'b1;

  // COUNTER PIPELINE
  typedef enum logic [1:0] {
    CEV_RX_OPEN = 2'd0,
    CEV_TX_OPEN = 2'd1,
    CEV_BYTES   = 2'd2,
    CEV_REFUSE  = 2'd3   // READ_RESP refused at the requester
  } cnt_ev_kind_e;

  typedef struct packed {
    cnt_ev_kind_e         kind;
    logic [CNT_IDX_W-1:0] cnt_idx;
    logic [QPN_W-1:0]     qpn;
    logic [GEN_W-1:0]     gen;
    opcode_e              opcode;
    logic [31:0]          mlen;
    logic [12:0]          bytes;
    logic                 err;
    logic                 send_side;
    status_e              status;     // send open: done with this status unless OK
    logic                 mark;       // send open: status for an open message only
  } cnt_ev_t;

  typedef struct packed {
    logic             open;
    logic [QPN_W-1:0] qpn;
    logic [GEN_W-1:0] gen;
    logic [31:0]      mlen;
    logic [31:0]      count;
    logic             done;
  } cnt_dyn_t;

  // written at open, read at retirement
  typedef struct packed {
    opcode_e            opcode;
    logic [MSN_W-1:0]   msn;
    logic [31:0]        mlen;
    logic [31:0]        imm;
    logic [23:0]        recv_idx;
    logic [63:0]        wr_id;
    logic [15:0]        wqe_idx;
    logic [RDJOB_W-1:0] rdjob;
  } cnt_info_t;

  // WINDOW PIPELINE
  typedef enum logic [2:0] {
    WEV_CMD   = 3'd0,
    WEV_OPEN  = 3'd1,
    WEV_DONE  = 3'd2,
    WEV_ACK   = 3'd3,
    WEV_CHECK = 3'd4
  } win_ev_kind_e;

  typedef enum logic [2:0] {
    WCMD_CREATE  = 3'd0,
    WCMD_MODIFY  = 3'd1,
    WCMD_RESET   = 3'd2,
    WCMD_ERROR   = 3'd3,
    WCMD_DESTROY = 3'd4
  } win_cmd_e;

  typedef struct packed {
    win_ev_kind_e       kind;
    logic               dir;
    logic [QPN_W-1:0]   qpn;
    logic [GEN_W-1:0]   gen;
    logic [2:0]         slot;
    logic [CHUNK_W-1:0] chunk;
    logic               data;       // open: bytes already complete, err: done with status
    logic               cqe;        // open: retirement writes a CQE
    logic               err;        // done: write response error or refusal
    status_e            status;     // ack, or done with err
    win_cmd_e           cmd;
    logic [CQ_W-1:0]    cq;
    logic               from_wait;
  } win_ev_t;

  typedef enum logic [1:0] {
    WS_IDLE  = 2'd0,
    WS_LIVE  = 2'd1,
    WS_FLUSH = 2'd2,
    WS_DEAD  = 2'd3
  } win_state_e;

  typedef struct packed {
    win_state_e         state;
    logic [GEN_W-1:0]   gen;
    logic [MSN_W-1:0]   head;
    logic [CHUNK_W-1:0] chunk;
    logic [CQ_W-1:0]    cq;
    logic               waiting;  // queued for a CQ doorbell or an event credit
    logic               quiet;    // destroyed, the flush writes no CQE
    logic [7:0]         open;
    logic [7:0]         ack;
    logic [7:0]         data;
    logic [7:0]         cqe;
    logic [7:0][2:0]    status;
  } win_t;

  // written by send opens on their own lane, read by the main lane
  typedef struct packed {
    logic [7:0]         opened;  // toggled by every open, open while it differs from win_t.open
    logic [7:0]         data;
    logic [7:0]         cqe;
    logic [7:0]         err;
    logic [7:0][2:0]    status;
    logic [CHUNK_W-1:0] chunk;
  } open_row_t;

  // copy of the send window's state for the open lane
  typedef struct packed {
    win_state_e       state;
    logic [GEN_W-1:0] gen;
  } gate_t;

  // RETIREMENT
  // Receive retire events may wait on the context pipeline, so each one takes
  // a credit at retirement and returns it when the pipeline takes the event.
  localparam int RECV_EVENTS = 8;

  typedef struct packed {
    logic                 dir;
    logic [QPN_W-1:0]     qpn;
    logic [GEN_W-1:0]     gen;
    logic [MSN_W-1:0]     msn;
    logic [CNT_IDX_W-1:0] cnt_idx;
    status_e              status;
    logic                 cqe;
    logic [CQ_W-1:0]      cq;
    logic [15:0]          cq_slot;
    logic                 phase;
  } ret_item_t;

  typedef struct packed {
    ret_item_t   ret;
    cnt_info_t   info;
    logic [63:0] addr;
  } ret_full_t;

  typedef struct packed {
    cqe_t       cqe;
    logic [1:0] lane;  // 32-byte lane within the beat
  } cqe_beat_t;

  typedef struct packed {
    logic [QPN_W-1:0] qpn;
    logic             dir;
  } wait_t;

endpackage
