// Send window pipeline for commands, sent packets, ACKs and timer expiries.
module jsl_retx_win
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter  int QPS   = QP_NUM,
    parameter  int SLOTS = TIMER_SLOTS,
    localparam int QW    = $clog2(QPS),
    localparam int SW    = $clog2(SLOTS)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sweep,
    input  logic        [          15:0] sweep_index,
    input  logic                         room,             // every output queue has room
    input  logic                         link_room,        // the timer link queue has room
    input  logic        [SLOT_IDX_W-1:0] now_slot,
    // sources
    input  logic                         cmd_valid,
    output logic                         cmd_ready,
    input  cmd_fields_t                  cmd_data,
    output logic                         cmd_done,
    input  logic                         ack_valid,
    output logic                         ack_ready,
    input  ack_item_t                    ack_data,
    input  logic                         sent_valid,
    output logic                         sent_ready,
    input  sent_t                        sent_data,
    input  logic                         exp_valid,
    output logic                         exp_ready,
    input  expiry_t                      exp_data,
    input  logic                         retire_valid,
    output logic                         retire_ready,
    input  read_done_t                   retire_data,
    // scoreboard pool
    output logic                         board_rd_en,
    output logic        [ BMP_IDX_W-1:0] board_rd_handle,
    input  board_t                       board_rd_data,
    output logic                         board_wr_en,
    output logic        [ BMP_IDX_W-1:0] board_wr_handle,
    output board_t                       board_wr_data,
    input  logic                         alloc_avail,
    input  logic        [ BMP_IDX_W-1:0] alloc_handle,
    output logic                         alloc_take,
    output logic                         free_en,
    output logic        [ BMP_IDX_W-1:0] free_handle,
    // results
    output logic                         resend_push,
    output resend_t                      resend_data,
    output logic                         batch_push,
    output ack_batch_t                   batch_data,
    output logic                         ctl_push,
    output tx_pkt_t                      ctl_data,
    output logic                         event_push,
    output loss_t                        event_data,
    output logic                         link_push,
    output relink_t                      link_data,
    output logic                         ackinfo_valid,
    output ackinfo_t                     ackinfo_data,
    output logic                         qp_err_valid,
    output qp_err_t                      qp_err_data,
    output logic                         drop_ack,
    output logic                         timeout_seen,
    output logic                         ack_req_sent
);

  typedef enum logic [2:0] {
    OK_CMD,
    OK_ACK,
    OK_SENT,
    OK_EXPIRY,
    OK_RETIRE
  } op_kind_e;

  typedef enum logic [1:0] {
    TURN_EXP,
    TURN_ACK,
    TURN_SENT
  } turn_e;

  typedef struct packed {
    op_kind_e              kind;
    logic [QPN_W-1:0]      qpn;
    logic [GEN_W-1:0]      gen;   // of a Read retirement
    logic [MSN_W-1:0]      msn;   // of a Read retirement
    cmd_fields_t           cmd;
    ack_item_t             ack;
    sent_t                 sent;
    logic [SLOT_IDX_W-1:0] slot;
  } op_t;

  // sequence arithmetic done in stage 1, one stage ahead of its use
  typedef struct packed {
    logic                span_zero;      // next == una
    logic [OFFSET_W-1:0] span_last;      // next - una - 1
    logic [OFFSET_W:0]   span_full;      // next - una
    logic [OFFSET_W:0]   span_ack;       // next - ack_psn
    logic [OFFSET_W:0]   span_sent;      // next - una after the sent packet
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
    logic                sent_extends;
    logic                sent_opens;
    logic                sent_marks;
    logic                blocked_sent;
  } pre_t;

  localparam logic [PSN_W-1:0] HALF = PSN_W'(1) << (PSN_W - 1);

  // earlier before later in sequence space
  function automatic logic precedes(logic [PSN_W-1:0] earlier, logic [PSN_W-1:0] later);
    logic [PSN_W-1:0] distance;
    distance = later - earlier;
    return (distance != '0) && (distance < HALF);
  endfunction

  function automatic logic over_credit(logic [MSN_W-1:0] lead);
    return (lead >= MSN_W'(MSG_WIN)) && (lead < HALF);
  endfunction

  function automatic logic [OFFSET_W-1:0] highest(logic [WIN-1:0] vec);
    logic [OFFSET_W-1:0] idx;
    idx = '0;
    for (int i = 0; i < WIN; i++) begin
      if (vec[i]) begin
        idx = OFFSET_W'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [PATH_W-1:0] first_path(logic [PATH_NUM-1:0] mask);
    logic [PATH_W-1:0] idx;
    idx = '0;
    for (int i = PATH_NUM - 1; i >= 0; i--) begin
      if (mask[i]) begin
        idx = PATH_W'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [TIMEOUT_W-1:0] clamp_timeout(logic [TIMEOUT_W-1:0] value);
    if (value == '0) begin
      return TIMEOUT_W'(1);
    end else if (value > TIMEOUT_MAX) begin
      return TIMEOUT_MAX;
    end
    return value;
  endfunction

  // ADMISSION
  logic  s1_valid;
  op_t   s1_op;
  logic  s2_valid;
  op_t   s2_op;
  turn_e turn;  // kind served first among expiries, ACKs and sent packets
  op_t   cand_cmd;
  op_t   cand_ack;
  op_t   cand_sent;
  op_t   cand_exp;
  op_t   cand_retire;
  logic  busy_cmd;
  logic  busy_ack;
  logic  busy_sent;
  logic  busy_exp;
  logic  busy_retire;
  logic  take_cmd;
  logic  take_ack;
  logic  take_sent;
  logic  take_exp;
  logic  take_retire;
  logic  take;
  op_t   s0_op;

  always_comb begin
    cand_cmd         = '0;
    cand_cmd.kind    = OK_CMD;
    cand_cmd.qpn     = cmd_data.qpn;
    cand_cmd.cmd     = cmd_data;
    cand_ack         = '0;
    cand_ack.kind    = OK_ACK;
    cand_ack.qpn     = ack_data.qpn;
    cand_ack.ack     = ack_data;
    cand_sent        = '0;
    cand_sent.kind   = OK_SENT;
    cand_sent.qpn    = sent_data.qpn;
    cand_sent.sent   = sent_data;
    cand_exp         = '0;
    cand_exp.kind    = OK_EXPIRY;
    cand_exp.qpn     = exp_data.qpn;
    cand_exp.slot    = exp_data.slot;
    cand_retire      = '0;
    cand_retire.kind = OK_RETIRE;
    cand_retire.qpn  = retire_data.qpn;
    cand_retire.gen  = retire_data.gen;
    cand_retire.msn  = retire_data.msn;
  end

  function automatic logic in_flight(logic [QPN_W-1:0] qpn, logic valid1, logic [QPN_W-1:0] qpn1,
                                     logic valid2, logic [QPN_W-1:0] qpn2);
    return (valid1 && qpn1 == qpn) || (valid2 && qpn2 == qpn);
  endfunction

  assign busy_cmd = in_flight(cand_cmd.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);
  assign busy_ack = in_flight(cand_ack.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);
  assign busy_sent = in_flight(cand_sent.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);
  assign busy_exp = in_flight(cand_exp.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);
  assign busy_retire = in_flight(cand_retire.qpn, s1_valid, s1_op.qpn, s2_valid, s2_op.qpn);

  // Expiries, ACKs and sent packets are served in turn, and the kind taken
  // moves to the back, so a mass timeout cannot stall the ACK queue and the
  // sent stream. An expiry still goes ahead of an ACK of its own QP, which
  // the specification states as the order of a NACK racing the timeout.
  logic ok_exp;
  logic ok_ack;
  logic ok_sent;
  logic ack_yields;

  // A sent packet or a Read retirement pushes only a timer link, so it
  // needs only that room. Holding a sent packet for the resend queue would
  // close a loop through the scheduler, whose resends wait for packets
  // that wait for this intake.
  assign ok_exp = rst_n && !sweep && room && exp_valid && !busy_exp;
  assign ack_yields = ok_exp && (cand_exp.qpn == cand_ack.qpn);
  assign ok_ack = rst_n && !sweep && room && ack_valid && !busy_ack && !ack_yields;
  assign ok_sent = rst_n && !sweep && link_room && sent_valid && !busy_sent;

  always_comb begin
    take_cmd    = 1'b0;
    take_retire = 1'b0;
    take_exp    = 1'b0;
    take_ack    = 1'b0;
    take_sent   = 1'b0;
    if (rst_n && !sweep) begin
      if (room && cmd_valid && !busy_cmd) begin
        take_cmd = 1'b1;
      end else if (link_room && retire_valid && !busy_retire) begin
        take_retire = 1'b1;
      end else begin
        case (turn)
          TURN_ACK: begin
            take_ack  = ok_ack;
            take_sent = !ok_ack && ok_sent;
            take_exp  = !ok_ack && !ok_sent && ok_exp;
          end
          TURN_SENT: begin
            take_sent = ok_sent;
            take_exp  = !ok_sent && ok_exp;
            take_ack  = !ok_sent && !ok_exp && ok_ack;
          end
          default: begin
            take_exp  = ok_exp;
            take_ack  = !ok_exp && ok_ack;
            take_sent = !ok_exp && !ok_ack && ok_sent;
          end
        endcase
      end
    end
  end

  assign take = take_cmd || take_retire || take_exp || take_ack || take_sent;
  assign cmd_ready = take_cmd;
  assign retire_ready = take_retire;
  assign exp_ready = take_exp;
  assign ack_ready = take_ack;
  assign sent_ready = take_sent;

  always_comb begin
    if (take_cmd) begin
      s0_op = cand_cmd;
    end else if (take_retire) begin
      s0_op = cand_retire;
    end else if (take_exp) begin
      s0_op = cand_exp;
    end else if (take_ack) begin
      s0_op = cand_ack;
    end else begin
      s0_op = cand_sent;
    end
  end

  // PIPELINE REGISTERS
  window_t           s2_win;
  msg_row_t          s2_msgs;
  pre_t              s2_pre;
  pre_t              pre;
  window_t           win_rdata;
  msg_row_t          msg_rdata;
  logic              win_we;
  logic              win_we_any;
  logic     [QW-1:0] win_waddr;
  window_t           win_wdata;
  logic              msg_we;
  msg_row_t          msg_wdata;

  always_ff @(posedge clk) begin
    if (!rst_n || sweep) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      turn     <= TURN_EXP;
    end else begin
      s1_valid <= take;
      s2_valid <= s1_valid;
      if (take_exp) begin
        turn <= TURN_ACK;
      end else if (take_ack) begin
        turn <= TURN_SENT;
      end else if (take_sent) begin
        turn <= TURN_EXP;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_op <= s0_op;
    end
    s2_op   <= s1_op;
    s2_win  <= win_rdata;
    s2_msgs <= msg_rdata;
    s2_pre  <= pre;
  end

  // WINDOW AND MESSAGE RAMS
  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(window_t))
  ) u_window (
      .clk  (clk),
      .re   (take),
      .raddr(s0_op.qpn[QW-1:0]),
      .rdata(win_rdata),
      .we   (win_we_any),
      .waddr(win_waddr),
      .wdata(win_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(msg_row_t))
  ) u_msgs (
      .clk  (clk),
      .re   (take),
      .raddr(s0_op.qpn[QW-1:0]),
      .rdata(msg_rdata),
      .we   (msg_we && !sweep),
      .waddr(s2_op.qpn[QW-1:0]),
      .wdata(msg_wdata)
  );

  // board read in stage 1, data in stage 2
  assign board_rd_en = s1_valid && win_rdata.board_valid;
  assign board_rd_handle = win_rdata.board;

  // STAGE 1
  // Every PSN and MSN subtraction is done here from the RAM outputs, so
  // stage 2 is left with the shift, the merge and short compares.
  // Stage 1 reads only the sequence fields of the window, ACK and packet.
  /* verilator lint_off UNUSEDSIGNAL */
  window_t   w1;
  ack_item_t a1;
  sent_t     t1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign w1 = win_rdata;
  assign a1 = s1_op.ack;
  assign t1 = s1_op.sent;

  always_comb begin
    logic [PSN_W-1:0] span_old;
    logic [PSN_W-1:0] span_new;
    logic [PSN_W-1:0] ack_adv;
    logic [PSN_W-1:0] nack_dist;
    logic [PSN_W-1:0] late_dist;
    logic [PSN_W-1:0] pend_dist;
    logic [PSN_W-1:0] sent_dist;
    logic [OFFSET_W-1:0] sack_top;
    logic [MSN_W-1:0] top_new;
    logic [MSG_WIN-1:0] msg_done;
    logic [MSG_WIN-1:0] msg_hold;

    span_old = w1.next - w1.una;
    span_new = w1.next - a1.ack_psn;
    ack_adv = a1.ack_psn - w1.una;
    nack_dist = a1.nack_psn - a1.ack_psn;
    late_dist = a1.nack_psn - w1.una;
    pend_dist = w1.pend_psn - ((s1_op.kind == OK_ACK) ? a1.ack_psn : w1.una);
    sent_dist = t1.psn - w1.una;

    pre = '0;
    pre.span_zero = (span_old == '0);
    pre.span_last = OFFSET_W'(span_old - PSN_W'(1));
    pre.span_full = (OFFSET_W + 1)'(span_old);
    pre.span_ack = (OFFSET_W + 1)'(span_new);
    pre.mark_low = (w1.mark == '0) ? (OFFSET_W + 1)'(1) : w1.mark;
    pre.mark_ahead = PSN_W'(pre.mark_low) > (w1.cursor - w1.una);
    pre.mark_psn = w1.una + PSN_W'(pre.mark_low);
    pre.open_old = w1.top - w1.head;
    pre.ack_adv = (OFFSET_W + 1)'(ack_adv);
    pre.ack_in_window = (ack_adv <= span_old);
    pre.ack_all = (span_new == '0);
    sack_top = highest(a1.sack);
    pre.sack_ok = a1.sack_present && (a1.sack != '0) && (PSN_W'(sack_top) < span_new);
    pre.credit_newer = precedes(w1.credit, a1.credit);
    pre.blocked_old = over_credit(w1.top - w1.credit);
    pre.blocked_ack = over_credit(w1.top - a1.credit);
    pre.cursor_behind = precedes(w1.cursor, a1.ack_psn);
    pre.cursor_off = pre.cursor_behind ? '0 : (OFFSET_W + 1)'(w1.cursor - a1.ack_psn);
    pre.pend_acked = precedes(w1.pend_psn, a1.ack_psn);
    pre.pend_in = w1.pend && (pend_dist < ((s1_op.kind == OK_ACK) ? span_new : span_old));
    pre.pend_off = OFFSET_W'(pend_dist);
    pre.nack_refused = (a1.nack == NACK_RESOURCE || a1.nack == NACK_RNR) && (nack_dist < span_new);
    pre.nack_off = OFFSET_W'(nack_dist);
    pre.late_refused = (a1.nack == NACK_RESOURCE || a1.nack == NACK_RNR) && (late_dist < span_old);
    pre.late_off = OFFSET_W'(late_dist);
    pre.gap_in = (a1.nack == NACK_GAP) && (nack_dist < span_new);
    pre.gap_next = a1.nack_psn + PSN_W'(1);

    // messages acknowledged by the new una, counted from the head
    msg_done = '0;
    msg_hold = '0;
    for (int i = 0; i < MSG_WIN; i++) begin
      logic [2:0] idx;
      idx = 3'(w1.head) + 3'(i);
      if (MSN_W'(i) < pre.open_old) begin
        msg_done[i] = msg_rdata[idx].known && precedes(msg_rdata[idx].last, a1.ack_psn);
        msg_hold[i] = !msg_rdata[idx].known || !precedes(msg_rdata[idx].last, a1.nack_psn);
      end
    end
    for (int i = MSG_WIN - 1; i >= 0; i--) begin
      if (msg_hold[i] && !msg_done[i]) begin
        pre.hold_found = 1'b1;
        pre.hold_index = 3'(i);
      end
    end
    for (int i = 0; i < MSG_WIN; i++) begin
      logic [2:0] idx;
      idx = 3'(w1.head) + 3'(i);
      if (msg_done[i] && (pre.done_count == 4'(i))) begin
        pre.done_count = pre.done_count + 4'd1;
        pre.done_reads = pre.done_reads + READS_W'(msg_rdata[idx].read);
      end
    end

    // acknowledged Reads not yet retired, from the oldest slot that still holds its message
    for (int k = MSG_WIN; k >= 1; k--) begin
      logic [2:0] idx;
      idx = 3'(w1.head) - 3'(k);
      if ((w1.reads != '0) && (pre.read_back == '0) && msg_rdata[idx].read &&
          (MSN_W'(k) <= MSN_W'(MSG_WIN) - pre.open_old)) begin
        pre.read_back = 4'(k);
      end
    end
    pre.retire_near = (w1.top - s1_op.msn - MSN_W'(1)) < MSN_W'(MSG_WIN);

    // sent packet
    pre.sent_extends = (sent_dist >= span_old) && (sent_dist < PSN_W'(WIN));
    pre.span_sent = pre.sent_extends ? (OFFSET_W + 1)'(sent_dist + PSN_W'(1)) : pre.span_full;
    pre.sent_opens = (t1.msn == w1.top) && (pre.open_old < MSN_W'(MSG_WIN));
    top_new = pre.sent_opens ? t1.msn + MSN_W'(1) : w1.top;
    pre.sent_marks = (t1.msn - w1.head < top_new - w1.head) &&
        (t1.last || t1.opcode == OP_READ_REQ);
    pre.blocked_sent = over_credit(top_new - w1.credit);
  end

  // STAGE 2
  window_t                     w;
  window_t                     nw;
  msg_row_t                    nm;
  pre_t                        p;
  // The QPN of an operation travels in its header, so the copies inside
  // the ACK and sent fields stay unread, as does the send counter index.
  /* verilator lint_off UNUSEDSIGNAL */
  ack_item_t                   a;
  sent_t                       snt;
  cmd_fields_t                 c;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        live;
  board_t                      board_old;
  logic        [      WIN-1:0] shifted;
  logic        [      WIN-1:0] refused_shifted;
  logic        [      WIN-1:0] sack_in;
  logic        [      WIN-1:0] nack_bit;
  logic        [      WIN-1:0] pend_bit;
  logic        [      WIN-1:0] merged;
  logic        [      WIN-1:0] refused;
  logic        [      WIN-1:0] refused_due;  // resent at this expiry
  logic        [      WIN-1:0] gap_bit;
  logic                        gap_resend;  // the PSN named by a gap NACK is resent
  logic                        keep_board;
  logic                        board_want;  // the operation keeps a scoreboard
  logic                        board_pend;  // a refused PSN waits if none is had
  logic                        progress;
  logic                        answered;
  logic                        fatal;
  status_e                     fatal_status;
  logic                        want_timer;
  logic                        restart_timer;
  logic                        outstanding;  // nw.next != nw.una
  logic        [   OFFSET_W:0] span_now;  // nw.next - nw.una
  logic                        blocked;
  logic                        to_error;
  logic                        release_board;
  logic        [  TIMEOUT_W:0] doubled;
  logic        [TIMEOUT_W-1:0] backed_off;
  logic        [          2:0] slot_index;

  assign w = s2_win;
  assign p = s2_pre;
  assign a = s2_op.ack;
  assign snt = s2_op.sent;
  assign c = s2_op.cmd;
  assign board_old = w.board_valid ? board_rd_data : '0;
  assign doubled = {w.timeout, 1'b0};
  assign backed_off = (doubled > (TIMEOUT_W + 1)'(TIMEOUT_MAX)) ? TIMEOUT_MAX : TIMEOUT_W'(doubled);
  assign slot_index = 3'(snt.msn);

  // scoreboard after the ACK
  assign shifted = board_old.sacked >> p.ack_adv;
  assign refused_shifted = board_old.refused >> p.ack_adv;
  assign sack_in = p.sack_ok ? a.sack : '0;
  assign nack_bit = p.nack_refused ? (WIN'(1) << p.nack_off) : '0;
  assign pend_bit = p.pend_in ? (WIN'(1) << p.pend_off) : '0;
  assign merged = (shifted | sack_in) & ~WIN'(1);
  assign refused = (refused_shifted | nack_bit) & ~merged;
  assign refused_due = board_old.refused | pend_bit;

  // A gap NACK resends its PSN once. The cursor never moves back, so a second
  // NACK of the same PSN finds it behind the cursor and only a timeout resends it.
  assign gap_bit = WIN'(1) << p.nack_off;
  assign gap_resend = p.gap_in && ({1'b0, p.nack_off} >= p.cursor_off) &&
      ((gap_bit & (merged | refused | pend_bit)) == '0);

  always_comb begin
    nw              = w;
    nm              = s2_msgs;
    win_we          = 1'b0;
    msg_we          = 1'b0;
    board_wr_en     = 1'b0;
    board_wr_data   = '{refused: refused, sacked: merged};
    board_wr_handle = w.board;
    board_want      = 1'b0;
    board_pend      = 1'b0;
    alloc_take      = 1'b0;
    release_board   = 1'b0;
    keep_board      = 1'b0;
    resend_push     = 1'b0;
    resend_data     = '0;
    batch_push      = 1'b0;
    batch_data      = '0;
    ctl_push        = 1'b0;
    ctl_data        = '0;
    event_push      = 1'b0;
    event_data      = '0;
    ackinfo_valid   = 1'b0;
    ackinfo_data    = '{qpn: s2_op.qpn, gen: w.gen, una: w.una, credit: w.credit};
    qp_err_valid    = 1'b0;
    qp_err_data     = '{qpn: s2_op.qpn, gen: w.gen, status: ST_RETRY};
    drop_ack        = 1'b0;
    timeout_seen    = 1'b0;
    ack_req_sent    = 1'b0;
    cmd_done        = 1'b0;
    progress        = 1'b0;
    answered        = 1'b0;
    fatal           = 1'b0;
    fatal_status    = ST_REMOTE_ERR;
    to_error        = 1'b0;
    restart_timer   = 1'b0;
    live            = 1'b0;
    outstanding     = !p.span_zero;
    span_now        = p.span_full;
    blocked         = p.blocked_old;

    if (s2_valid) begin
      case (s2_op.kind)
        OK_CMD: begin
          cmd_done = 1'b1;
          case (c.op)
            CMD_QP_CREATE, CMD_QP_MODIFY: begin
              win_we = 1'b1;
              if (c.op == CMD_QP_MODIFY && c.state == QPS_ERROR) begin
                nw.gen   = c.gen;
                to_error = 1'b1;
              end else begin
                release_board   = w.board_valid;
                msg_we          = 1'b1;
                nm              = '0;
                nw              = '0;
                nw.state        = (c.op == CMD_QP_CREATE) ? QPS_RESET : c.state;
                nw.gen          = c.gen;
                nw.una          = c.send_psn;
                nw.next         = c.send_psn;
                nw.cursor       = c.send_psn;
                nw.timeout      = clamp_timeout(c.timeout);
                nw.base_timeout = clamp_timeout(c.timeout);
                nw.path         = first_path(c.path_mask);
                nw.rqpn         = c.rqpn;
                nw.rgen         = c.rgen;
                nw.peer         = c.peer;
                nw.armed        = w.armed;
                nw.slot         = w.slot;
                outstanding     = 1'b0;
                span_now        = '0;
                blocked         = 1'b0;
              end
            end
            CMD_QP_DESTROY: begin
              win_we   = 1'b1;
              nw.gen   = c.gen;
              to_error = 1'b1;
            end
            CMD_QP_ATTR: begin
              if (w.state == QPS_RTR || w.state == QPS_RTS) begin
                win_we          = 1'b1;
                nw.base_timeout = clamp_timeout(c.timeout);
                nw.path         = first_path(c.path_mask);
              end
            end
            CMD_QP_ERROR: begin
              if (w.state != QPS_NONE && w.gen == c.gen) begin
                win_we   = 1'b1;
                to_error = 1'b1;
              end
            end
            default: begin
            end
          endcase
        end

        OK_RETIRE: begin
          live = (w.state == QPS_RTS) && (w.gen == s2_op.gen);
          if (live && w.reads != '0) begin
            win_we   = 1'b1;
            nw.reads = w.reads - READS_W'(1);
            if (p.retire_near) begin
              msg_we = 1'b1;
              nm[3'(s2_op.msn)].read = 1'b0;
            end
          end
        end

        OK_SENT: begin
          live = (w.state == QPS_RTS) && (w.gen == snt.gen);
          if (live && !snt.resend) begin
            win_we = 1'b1;
            if (p.sent_extends) begin
              nw.next     = snt.psn + PSN_W'(1);
              outstanding = 1'b1;
              span_now    = p.span_sent;
            end
            if (!snt.read_resp) begin
              msg_we = 1'b1;
              if (p.sent_opens) begin
                nw.top = snt.msn + MSN_W'(1);
                nm[slot_index].known = 1'b0;
                nm[slot_index].read = (snt.opcode == OP_READ_REQ);
                blocked = p.blocked_sent;
              end
              if (p.sent_marks) begin
                nm[slot_index].known = 1'b1;
                nm[slot_index].last  = snt.psn;
              end
            end
            restart_timer = p.span_zero;
          end
        end

        OK_ACK: begin
          live = (w.state == QPS_RTS) && (w.gen == a.gen);
          if (live && !p.ack_in_window) begin
            // An ACK overtaken by a later one is dropped, but a refused PSN of
            // its NACK is still remembered while it is outstanding, and its
            // congestion echo still reaches the rate hook and the path.
            drop_ack = 1'b1;
            if (p.late_refused) begin
              win_we = 1'b1;
              board_wr_data = '{
                  refused: (board_old.refused | (WIN'(1) << p.late_off)) & ~board_old.sacked,
                  sacked: board_old.sacked
              };
              board_want = 1'b1;
              board_pend = 1'b1;
            end
            if (a.ecn_echo) begin
              event_push = 1'b1;
              event_data = '{qpn: s2_op.qpn, psn: a.ack_psn, path: a.ecn_path, kind: RATE_ECN};
            end
          end else if (live) begin
            win_we      = 1'b1;
            msg_we      = 1'b1;
            progress    = (p.ack_adv != '0);
            answered    = p.span_zero;
            outstanding = !p.ack_all;
            span_now    = p.span_ack;
            nw.una      = a.ack_psn;
            if (p.credit_newer) begin
              nw.credit = a.credit;
              blocked   = p.blocked_ack;
            end
            if (p.cursor_behind) begin
              nw.cursor = a.ack_psn;
            end
            if (progress || answered) begin
              nw.retries = '0;
              nw.timeout = w.base_timeout;
            end
            if (progress && w.pend && p.pend_acked) begin
              nw.pend = 1'b0;
            end

            // acknowledged messages leave in MSN order
            nw.head  = w.head + MSN_W'(p.done_count);
            nw.reads = w.reads + p.done_reads;
            if (p.done_count != '0) begin
              batch_push = 1'b1;
            end
            batch_data = '{
                qpn: s2_op.qpn,
                gen: w.gen,
                msn: w.head,
                count: p.done_count,
                status: ST_OK,
                extra: 1'b0,
                extra_msn: '0,
                extra_status: ST_OK
            };

            case (a.nack)
              NACK_PROT, NACK_INVALID, NACK_REMOTE: begin
                fatal = 1'b1;
                fatal_status = (a.nack == NACK_PROT) ? ST_REMOTE_PROT :
                    (a.nack == NACK_INVALID) ? ST_REMOTE_INV : ST_REMOTE_ERR;
              end
              default: begin
              end
            endcase

            if (fatal) begin
              to_error                = 1'b1;
              batch_push              = (p.done_count != '0) || p.hold_found;
              batch_data.extra        = p.hold_found;
              batch_data.extra_msn    = w.head + MSN_W'(p.hold_index);
              batch_data.extra_status = fatal_status;
              qp_err_valid            = 1'b1;
              qp_err_data.status      = fatal_status;
            end else begin
              // scoreboard and refused PSNs
              keep_board = (merged != '0) || (refused != '0);
              board_want = keep_board;
              board_pend = p.nack_refused;
              if (!keep_board && w.board_valid) begin
                release_board  = 1'b1;
                nw.board_valid = 1'b0;
              end

              // loss named by the responder
              if (gap_resend) begin
                resend_push = 1'b1;
                resend_data = '{
                    qpn: s2_op.qpn,
                    gen: w.gen,
                    base: a.ack_psn,
                    sacked: '0,
                    low: p.nack_off,
                    high: p.nack_off,
                    kind: RS_LOSS
                };
                nw.cursor = p.gap_next;
              end
              if (a.ecn_echo) begin
                event_push = 1'b1;
                event_data = '{qpn: s2_op.qpn, psn: a.ack_psn, path: a.ecn_path, kind: RATE_ECN};
              end
            end

            if (nw.una != w.una || nw.credit != w.credit) begin
              ackinfo_valid = 1'b1;
              ackinfo_data  = '{qpn: s2_op.qpn, gen: w.gen, una: nw.una, credit: nw.credit};
            end
            restart_timer = progress || answered || resend_push;
          end
        end

        default: begin
          // timer expiry
          live = (w.state == QPS_RTS) && w.armed && (w.slot == s2_op.slot);
          if (live) begin
            win_we = 1'b1;
            nw.armed = 1'b0;
            restart_timer = 1'b1;
            if (refused_due != '0) begin
              // refused PSNs only, not a retry
              nw.pend = 1'b0;
              resend_push = 1'b1;
              resend_data = '{
                  qpn: s2_op.qpn,
                  gen: w.gen,
                  base: w.una,
                  sacked: ~refused_due,
                  low: '0,
                  high: p.span_last,
                  kind: RS_NACK
              };
              if (w.board_valid && board_old.sacked == '0) begin
                release_board  = 1'b1;
                nw.board_valid = 1'b0;
              end else if (w.board_valid) begin
                board_wr_en   = 1'b1;
                board_wr_data = '{refused: '0, sacked: board_old.sacked};
              end
            end else if (w.retries == 3'(RETRY_LIMIT)) begin
              timeout_seen = 1'b1;
              event_push = 1'b1;
              event_data = '{qpn: s2_op.qpn, psn: w.una, path: w.path, kind: RATE_TIMEOUT};
              to_error = 1'b1;
              qp_err_valid = 1'b1;
              qp_err_data.status = ST_RETRY;
              // Acknowledged Reads that have not retired are started WQEs too,
              // so the RETRY run begins at the oldest of them.
              batch_push = (p.open_old != '0) || (p.read_back != '0);
              batch_data = '{
                  qpn: s2_op.qpn,
                  gen: w.gen,
                  msn: w.head - MSN_W'(p.read_back),
                  count: 4'(p.open_old) + p.read_back,
                  status: ST_RETRY,
                  extra: 1'b0,
                  extra_msn: '0,
                  extra_status: ST_OK
              };
              nw.head = w.top;
            end else if (!p.span_zero) begin
              // Only PSNs sent before the timer started have had a whole
              // timeout to be acknowledged. Later ones are left to a gap NACK
              // and to the next expiry, because they may be late.
              timeout_seen = 1'b1;
              event_push = 1'b1;
              event_data = '{qpn: s2_op.qpn, psn: w.una, path: w.path, kind: RATE_TIMEOUT};
              resend_push = 1'b1;
              resend_data = '{
                  qpn: s2_op.qpn,
                  gen: w.gen,
                  base: w.una,
                  sacked: board_old.sacked,
                  low: '0,
                  high: OFFSET_W'(p.mark_low - (OFFSET_W + 1)'(1)),
                  kind: RS_TIMEOUT
              };
              if (p.mark_ahead) begin
                nw.cursor = p.mark_psn;
              end
              nw.retries = w.retries + 3'd1;
              nw.timeout = backed_off;
            end else if (p.blocked_old || w.reads != '0) begin
              // credit or Read wait
              timeout_seen       = 1'b1;
              ack_req_sent       = 1'b1;
              ctl_push           = 1'b1;
              ctl_data.th.opcode = OP_ACK_REQ;
              ctl_data.th.dqpn   = w.rqpn;
              ctl_data.th.dgen   = w.rgen;
              ctl_data.th.path   = w.path;
              ctl_data.peer      = w.peer;
              ctl_data.udp_sport = sport_of(w.path, s2_op.qpn);
              nw.retries         = w.retries + 3'd1;
              nw.timeout         = backed_off;
            end
          end
        end
      endcase

      // scoreboard allocation, or the refused PSN alone when the pool is empty
      if (board_want) begin
        if (w.board_valid) begin
          board_wr_en = 1'b1;
        end else if (alloc_avail) begin
          alloc_take      = 1'b1;
          board_wr_en     = 1'b1;
          board_wr_handle = alloc_handle;
          nw.board_valid  = 1'b1;
          nw.board        = alloc_handle;
        end
      end
      if (board_pend && !nw.board_valid) begin
        nw.pend     = 1'b1;
        nw.pend_psn = a.nack_psn;
      end

      // error state stops the window and returns its resources
      if (to_error) begin
        nw.state       = (s2_op.kind == OK_CMD && c.op == CMD_QP_DESTROY) ? QPS_NONE : QPS_ERROR;
        release_board  = w.board_valid;
        nw.board_valid = 1'b0;
        board_wr_en    = 1'b0;
        alloc_take     = 1'b0;
        resend_push    = 1'b0;
      end
    end
  end

  // TIMER DECISION
  logic [SLOT_IDX_W-1:0] deadline;

  assign want_timer = (nw.state == QPS_RTS) && (outstanding || blocked || nw.reads != '0);
  // A deadline wraps at the wheel's own size, which is below the slot field on a small wheel.
  assign deadline   = SLOT_IDX_W'(SW'(now_slot + SLOT_IDX_W'(nw.timeout)));

  window_t final_win;

  always_comb begin
    final_win = nw;
    link_push = 1'b0;
    link_data = '{qpn: s2_op.qpn, arm: 1'b0, slot: w.slot};
    if (win_we) begin
      if (!want_timer) begin
        final_win.armed = 1'b0;
      end else if (restart_timer || !nw.armed) begin
        final_win.armed = 1'b1;
        final_win.slot  = deadline;
        final_win.mark  = span_now;
      end
      if (final_win.armed != w.armed || (final_win.armed && final_win.slot != w.slot)) begin
        link_push = 1'b1;
        link_data = '{qpn: s2_op.qpn, arm: final_win.armed, slot: final_win.slot};
      end
    end
  end

  // WRITE BACK
  assign win_waddr = sweep ? QW'(sweep_index) : s2_op.qpn[QW-1:0];
  assign win_wdata = sweep ? '0 : final_win;
  assign msg_wdata = nm;
  assign free_en = release_board;
  assign free_handle = w.board;
  assign win_we_any = sweep ? (sweep_index < 16'(QPS)) : win_we;

endmodule
