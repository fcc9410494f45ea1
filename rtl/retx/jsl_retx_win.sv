// Send window pipeline for commands, sent packets, ACKs and timer expiries.
module jsl_retx_win
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter  int QPS = QP_NUM,
    localparam int QW  = $clog2(QPS)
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
    // scoreboard pool
    output logic                         board_rd_en,
    output logic        [ BMP_IDX_W-1:0] board_rd_handle,
    input  logic        [       WIN-1:0] board_rd_data,
    output logic                         board_wr_en,
    output logic        [ BMP_IDX_W-1:0] board_wr_handle,
    output logic        [       WIN-1:0] board_wr_data,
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

  typedef enum logic [1:0] {
    OK_CMD,
    OK_ACK,
    OK_SENT,
    OK_EXPIRY
  } op_kind_e;

  typedef struct packed {
    op_kind_e              kind;
    logic [QPN_W-1:0]      qpn;
    cmd_fields_t           cmd;
    ack_item_t             ack;
    sent_t                 sent;
    logic [SLOT_IDX_W-1:0] slot;
  } op_t;

  localparam logic [PSN_W-1:0] HALF = PSN_W'(1) << (PSN_W - 1);

  // earlier before later in sequence space
  function automatic logic precedes(logic [PSN_W-1:0] earlier, logic [PSN_W-1:0] later);
    logic [PSN_W-1:0] distance;
    distance = later - earlier;
    return (distance != '0) && (distance < HALF);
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
  logic s1_valid;
  op_t  s1_op;
  logic s2_valid;
  op_t  s2_op;
  logic fair;  // ACKs and sent packets take turns
  op_t  cand_cmd;
  op_t  cand_ack;
  op_t  cand_sent;
  op_t  cand_exp;
  logic busy_cmd;
  logic busy_ack;
  logic busy_sent;
  logic busy_exp;
  logic take_cmd;
  logic take_ack;
  logic take_sent;
  logic take_exp;
  logic take;
  op_t  s0_op;

  always_comb begin
    cand_cmd       = '0;
    cand_cmd.kind  = OK_CMD;
    cand_cmd.qpn   = cmd_data.qpn;
    cand_cmd.cmd   = cmd_data;
    cand_ack       = '0;
    cand_ack.kind  = OK_ACK;
    cand_ack.qpn   = ack_data.qpn;
    cand_ack.ack   = ack_data;
    cand_sent      = '0;
    cand_sent.kind = OK_SENT;
    cand_sent.qpn  = sent_data.qpn;
    cand_sent.sent = sent_data;
    cand_exp       = '0;
    cand_exp.kind  = OK_EXPIRY;
    cand_exp.qpn   = exp_data.qpn;
    cand_exp.slot  = exp_data.slot;
  end

  assign busy_cmd = (s1_valid && s1_op.qpn == cand_cmd.qpn) || (s2_valid && s2_op.qpn == cand_cmd.qpn);
  assign busy_ack = (s1_valid && s1_op.qpn == cand_ack.qpn) || (s2_valid && s2_op.qpn == cand_ack.qpn);
  assign busy_sent = (s1_valid && s1_op.qpn == cand_sent.qpn) || (s2_valid && s2_op.qpn == cand_sent.qpn);
  assign busy_exp = (s1_valid && s1_op.qpn == cand_exp.qpn) || (s2_valid && s2_op.qpn == cand_exp.qpn);

  always_comb begin
    take_cmd  = 1'b0;
    take_exp  = 1'b0;
    take_ack  = 1'b0;
    take_sent = 1'b0;
    // A sent packet pushes only a timer link, so it needs only that room.
    // Holding it for the resend queue would close a loop through the
    // scheduler, whose resends wait for packets that wait for this intake.
    if (rst_n && !sweep) begin
      if (room && cmd_valid && !busy_cmd) begin
        take_cmd = 1'b1;
      end else if (room && exp_valid && !busy_exp) begin
        take_exp = 1'b1;
      end else if (room && ack_valid && !busy_ack && (fair || !sent_valid || busy_sent)) begin
        take_ack = 1'b1;
      end else if (link_room && sent_valid && !busy_sent) begin
        take_sent = 1'b1;
      end
    end
  end

  assign take = take_cmd || take_exp || take_ack || take_sent;
  assign cmd_ready = take_cmd;
  assign exp_ready = take_exp;
  assign ack_ready = take_ack;
  assign sent_ready = take_sent;

  always_comb begin
    if (take_cmd) begin
      s0_op = cand_cmd;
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
      fair     <= 1'b0;
    end else begin
      s1_valid <= take;
      s2_valid <= s1_valid;
      if (take_ack) begin
        fair <= 1'b0;
      end else if (take_sent) begin
        fair <= 1'b1;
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

  // STAGE 2
  window_t                    w;
  window_t                    nw;
  msg_row_t                   nm;
  // The QPN of an operation travels in its header, so the copies inside
  // the ACK and sent fields stay unread, as does the send counter index.
  /* verilator lint_off UNUSEDSIGNAL */
  ack_item_t                  a;
  sent_t                      snt;
  cmd_fields_t                c;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       live;
  logic        [   PSN_W-1:0] span_old;  // next - una before the operation
  logic        [   PSN_W-1:0] span_new;
  logic        [   MSN_W-1:0] open_old;
  logic        [   PSN_W-1:0] ack_adv;
  logic                       ack_in_window;
  logic        [     WIN-1:0] board_old;
  logic        [     WIN-1:0] shifted;
  logic        [     WIN-1:0] len_mask;
  logic        [     WIN-1:0] merged;
  logic        [OFFSET_W-1:0] top_sacked;
  logic        [OFFSET_W-1:0] cursor_off;
  logic        [OFFSET_W-1:0] lost_high;
  logic        [         7:0] gap;
  logic                       progress;
  logic                       fatal;
  status_e                    fatal_status;
  logic        [ MSG_WIN-1:0] msg_done;
  logic        [ MSG_WIN-1:0] msg_hold;  // open message that holds the NACKed PSN
  logic        [         3:0] done_count;
  logic                       hold_found;
  logic        [         2:0] hold_index;
  logic                       want_timer;
  logic                       restart_timer;
  logic                       to_error;
  logic                       release_board;
  logic        [ TIMEOUT_W:0] doubled;
  logic        [         2:0] slot_index;

  logic        [   MSN_W-1:0] lead_old;
  logic                       blocked_old;

  assign w = s2_win;
  assign lead_old = w.top - w.credit;
  assign blocked_old = (lead_old >= MSN_W'(MSG_WIN)) && (lead_old < HALF);
  assign a = s2_op.ack;
  assign snt = s2_op.sent;
  assign c = s2_op.cmd;
  assign board_old = w.board_valid ? board_rd_data : '0;
  assign span_old = w.next - w.una;
  assign open_old = w.top - w.head;
  assign gap = (w.gap == '0) ? 8'd1 : w.gap;

  // messages acknowledged by the new una, counted from the head
  always_comb begin
    msg_done   = '0;
    msg_hold   = '0;
    done_count = '0;
    hold_found = 1'b0;
    hold_index = '0;
    for (int i = 0; i < MSG_WIN; i++) begin
      logic [2:0] idx;
      idx = 3'(w.head) + 3'(i);
      if (MSN_W'(i) < open_old) begin
        msg_done[i] = s2_msgs[idx].known && precedes(s2_msgs[idx].last, a.ack_psn);
        msg_hold[i] = !s2_msgs[idx].known || !precedes(s2_msgs[idx].last, a.nack_psn);
      end
    end
    for (int i = MSG_WIN - 1; i >= 0; i--) begin
      if (msg_hold[i] && !msg_done[i]) begin
        hold_found = 1'b1;
        hold_index = 3'(i);
      end
    end
    for (int i = 0; i < MSG_WIN; i++) begin
      if (msg_done[i] && (done_count == 4'(i))) begin
        done_count = done_count + 4'd1;
      end
    end
  end

  assign ack_adv = a.ack_psn - w.una;
  assign ack_in_window = (ack_adv <= span_old);
  assign shifted = board_old >> ack_adv[OFFSET_W:0];
  assign span_new = w.next - a.ack_psn;
  assign len_mask = (span_new >= PSN_W'(WIN)) ? '1 : ~({WIN{1'b1}} << span_new[OFFSET_W:0]);
  assign merged = (shifted | (a.sack_present ? a.sack : '0)) & len_mask & ~WIN'(1);
  assign top_sacked = highest(merged);
  assign cursor_off = precedes(w.cursor, a.ack_psn) ? '0 : OFFSET_W'(w.cursor - a.ack_psn);
  assign lost_high = top_sacked - gap;
  assign doubled = {w.timeout, 1'b0};
  assign slot_index = 3'(snt.msn);

  always_comb begin
    nw              = w;
    nm              = s2_msgs;
    win_we          = 1'b0;
    msg_we          = 1'b0;
    board_wr_en     = 1'b0;
    board_wr_data   = merged;
    board_wr_handle = w.board;
    alloc_take      = 1'b0;
    release_board   = 1'b0;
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
    fatal           = 1'b0;
    fatal_status    = ST_REMOTE_ERR;
    to_error        = 1'b0;
    restart_timer   = 1'b0;
    live            = 1'b0;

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
                nw              = '0;
                nw.state        = (c.op == CMD_QP_CREATE) ? QPS_RESET : c.state;
                nw.gen          = c.gen;
                nw.una          = c.send_psn;
                nw.next         = c.send_psn;
                nw.cursor       = c.send_psn;
                nw.timeout      = clamp_timeout(c.timeout);
                nw.base_timeout = clamp_timeout(c.timeout);
                nw.gap          = c.gap;
                nw.path         = first_path(c.path_mask);
                nw.rqpn         = c.rqpn;
                nw.rgen         = c.rgen;
                nw.peer         = c.peer;
                nw.armed        = w.armed;
                nw.slot         = w.slot;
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
                nw.gap          = c.gap;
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

        OK_SENT: begin
          live = (w.state == QPS_RTS) && (w.gen == snt.gen);
          if (live && !snt.resend) begin
            win_we = 1'b1;
            if (snt.psn - w.una >= span_old && snt.psn - w.una < PSN_W'(WIN)) begin
              nw.next = snt.psn + PSN_W'(1);
            end
            if (!snt.read_resp) begin
              msg_we = 1'b1;
              if (snt.msn == w.top && open_old < MSN_W'(MSG_WIN)) begin
                nw.top = snt.msn + MSN_W'(1);
                nm[slot_index].known = 1'b0;
              end
              if ((snt.msn - w.head < nw.top - w.head) &&
                  (snt.last || snt.opcode == OP_READ_REQ)) begin
                nm[slot_index] = '{known: 1'b1, last: snt.psn};
              end
            end
            restart_timer = (span_old == '0);
          end
        end

        OK_ACK: begin
          live = (w.state == QPS_RTS) && (w.gen == a.gen);
          if (live && !ack_in_window) begin
            drop_ack = 1'b1;
          end else if (live) begin
            win_we   = 1'b1;
            msg_we   = 1'b1;
            progress = (ack_adv != '0);
            nw.una   = a.ack_psn;
            if (precedes(w.credit, a.credit)) begin
              nw.credit = a.credit;
            end
            if (precedes(w.cursor, a.ack_psn)) begin
              nw.cursor = a.ack_psn;
            end
            if (progress) begin
              nw.retries = '0;
              nw.timeout = w.base_timeout;
              if (w.pend && precedes(w.pend_psn, a.ack_psn)) begin
                nw.pend = 1'b0;
              end
            end

            // acknowledged messages leave in MSN order
            nw.head = w.head + MSN_W'(done_count);
            if (done_count != '0) begin
              batch_push = 1'b1;
            end
            batch_data = '{
                qpn: s2_op.qpn,
                gen: w.gen,
                msn: w.head,
                count: done_count,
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
              NACK_RESOURCE, NACK_RNR: begin
                if (a.nack_psn - a.ack_psn < span_new) begin
                  nw.pend     = 1'b1;
                  nw.pend_psn = a.nack_psn;
                end
              end
              default: begin
              end
            endcase

            if (fatal) begin
              to_error                = 1'b1;
              batch_push              = (done_count != '0) || hold_found;
              batch_data.extra        = hold_found;
              batch_data.extra_msn    = w.head + MSN_W'(hold_index);
              batch_data.extra_status = fatal_status;
              qp_err_valid            = 1'b1;
              qp_err_data.status      = fatal_status;
            end else begin
              // scoreboard and loss decision
              if (merged != '0) begin
                if (w.board_valid) begin
                  board_wr_en = 1'b1;
                end else if (alloc_avail) begin
                  alloc_take      = 1'b1;
                  board_wr_en     = 1'b1;
                  board_wr_handle = alloc_handle;
                  nw.board_valid  = 1'b1;
                  nw.board        = alloc_handle;
                end
                if (top_sacked >= gap && cursor_off <= lost_high) begin
                  resend_push = 1'b1;
                  resend_data = '{
                      qpn: s2_op.qpn,
                      gen: w.gen,
                      base: a.ack_psn,
                      sacked: merged,
                      low: cursor_off,
                      high: lost_high,
                      kind: RS_LOSS
                  };
                  nw.cursor = a.ack_psn + PSN_W'(lost_high) + PSN_W'(1);
                end
              end else if (w.board_valid) begin
                release_board  = 1'b1;
                nw.board_valid = 1'b0;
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
            restart_timer = progress;
          end
        end

        default: begin
          // timer expiry
          live = (w.state == QPS_RTS) && w.armed && (w.slot == s2_op.slot);
          if (live) begin
            win_we = 1'b1;
            nw.armed = 1'b0;
            restart_timer = 1'b1;
            if (span_old != '0) begin
              if (w.pend) begin
                nw.pend = 1'b0;
                resend_push = 1'b1;
                resend_data = '{
                    qpn: s2_op.qpn,
                    gen: w.gen,
                    base: w.pend_psn,
                    sacked: '0,
                    low: '0,
                    high: '0,
                    kind: RS_NACK
                };
              end else begin
                timeout_seen = 1'b1;
                event_push   = 1'b1;
                event_data   = '{qpn: s2_op.qpn, psn: w.una, path: w.path, kind: RATE_TIMEOUT};
                if (w.retries == 3'(RETRY_LIMIT)) begin
                  to_error = 1'b1;
                  qp_err_valid = 1'b1;
                  qp_err_data.status = ST_RETRY;
                  batch_push = (open_old != '0);
                  batch_data = '{
                      qpn: s2_op.qpn,
                      gen: w.gen,
                      msn: w.head,
                      count: 4'(open_old),
                      status: ST_RETRY,
                      extra: 1'b0,
                      extra_msn: '0,
                      extra_status: ST_OK
                  };
                  nw.head = w.top;
                end else begin
                  resend_push = 1'b1;
                  resend_data = '{
                      qpn: s2_op.qpn,
                      gen: w.gen,
                      base: w.una,
                      sacked: board_old,
                      low: '0,
                      high: OFFSET_W'(span_old - PSN_W'(1)),
                      kind: RS_TIMEOUT
                  };
                  nw.cursor = w.next;
                  nw.retries = w.retries + 3'd1;
                  nw.timeout = (doubled > (TIMEOUT_W + 1)'(TIMEOUT_MAX)) ? TIMEOUT_MAX :
                      TIMEOUT_W'(doubled);
                end
              end
            end else if (blocked_old) begin
              // credit recovery
              ack_req_sent       = 1'b1;
              ctl_push           = 1'b1;
              ctl_data.th.opcode = OP_ACK_REQ;
              ctl_data.th.dqpn   = w.rqpn;
              ctl_data.th.dgen   = w.rgen;
              ctl_data.th.path   = w.path;
              ctl_data.peer      = w.peer;
              ctl_data.udp_sport = sport_of(w.path, s2_op.qpn);
            end
          end
        end
      endcase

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
  logic                  blocked;
  logic [     MSN_W-1:0] credit_lead;
  logic [SLOT_IDX_W-1:0] deadline;

  assign credit_lead = nw.top - nw.credit;
  assign blocked = (credit_lead >= MSN_W'(MSG_WIN)) && (credit_lead < HALF);
  assign want_timer = (nw.state == QPS_RTS) && ((nw.next != nw.una) || blocked);
  assign deadline = now_slot + SLOT_IDX_W'(nw.timeout);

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
