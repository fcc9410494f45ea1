// Stage 2 of the send window: the update of one operation and its timer.
module jsl_retx_win_stage2
  import jsl_pkg::*;
  import jsl_retx_pkg::*;
#(
    parameter  int SLOTS = TIMER_SLOTS,
    localparam int SN    = $clog2(SLOTS) + 1
) (
    input  logic                        s2_valid,
    input  win_op_t                     s2_op,
    input  window_t                     s2_win,
    input  msg_row_t                    s2_msgs,
    input  win_pre_t                    s2_pre,
    input  logic       [SLOT_NUM_W-1:0] now_slot,
    input  board_t                      board_rd_data,
    input  logic                        alloc_avail,
    input  logic       [ BMP_IDX_W-1:0] alloc_handle,
    output logic                        alloc_take,
    output logic                        board_wr_en,
    output logic       [ BMP_IDX_W-1:0] board_wr_handle,
    output board_t                      board_wr_data,
    output logic                        release_board,
    output logic                        win_we,
    output window_t                     final_win,
    output logic                        msg_we,
    output msg_row_t                    nm,
    output logic                        cmd_done,
    output logic                        resend_push,
    output resend_t                     resend_data,
    output logic                        batch_push,
    output ack_batch_t                  batch_data,
    output logic                        ctl_push,
    output tx_pkt_t                     ctl_data,
    output logic                        event_push,
    output loss_t                       event_data,
    output logic                        link_push,
    output relink_t                     link_data,
    output logic                        ackinfo_valid,
    output ackinfo_t                    ackinfo_data,
    output logic                        qp_err_valid,
    output qp_err_t                     qp_err_data,
    output logic                        drop_ack,
    output logic       [   STALE_W-1:0] drop_stale,
    output logic                        timeout_seen,
    output logic                        ack_req_sent
);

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

  // OPERATION
  window_t                     w;
  window_t                     nw;
  win_pre_t                    p;
  // The QPN of an operation travels in its header, so the copies inside
  // the ACK and sent fields stay unread.
  /* verilator lint_off UNUSEDSIGNAL */
  ack_item_t                   a;
  sent_run_t                   snt;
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
  logic        [  TIMEOUT_W:0] doubled;
  logic        [TIMEOUT_W-1:0] backed_off;

  assign w = s2_win;
  assign p = s2_pre;
  assign a = s2_op.ack;
  assign snt = s2_op.sent;
  assign c = s2_op.cmd;
  assign board_old = w.board_valid ? board_rd_data : '0;

  // A deadline lies at most TIMEOUT_MAX slots ahead of the clock, so it has
  // been reached when it is not ahead, up to a wheel's length behind. One
  // taken later than that waits a lap, which is late but never early.
  logic exp_linked;
  logic exp_reached;
  logic [SN-1:0] exp_behind;

  assign exp_linked = w.linked && (w.link_slot == s2_op.slot);
  assign exp_behind = SN'(now_slot - w.slot);
  assign exp_reached = !exp_behind[SN-1];
  assign doubled = {w.timeout, 1'b0};
  assign backed_off = (doubled > (TIMEOUT_W + 1)'(TIMEOUT_MAX)) ? TIMEOUT_MAX : TIMEOUT_W'(doubled);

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
    drop_stale      = '0;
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
                nw.linked       = w.linked;
                nw.link_slot    = w.link_slot;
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
          if (live) begin
            win_we = 1'b1;
            if (p.run_extends) begin
              nw.next     = p.run_next;
              outstanding = 1'b1;
              span_now    = p.span_run;
            end
            if (!snt.read_resp) begin
              msg_we = 1'b1;
              if (p.run_opens) begin
                nw.top  = p.run_top;
                blocked = p.blocked_run;
              end
              for (int i = 0; i < MSG_WIN; i++) begin
                if (p.slot_open[i]) begin
                  nm[i].known = 1'b0;
                  nm[i].read  = p.slot_read[i];
                end
                if (p.slot_mark[i]) begin
                  nm[i].known = 1'b1;
                  nm[i].last  = {p.slot_carry[i] ? p.psn_up : snt.psn[PSN_W-1:3], p.slot_low[i]};
                end
              end
            end
            restart_timer = p.span_zero;
          end
        end

        OK_ACK: begin
          live = (w.state == QPS_RTS) && (w.gen == a.gen);
          // Plain ACKs discarded behind this one in the queue are counted
          // only now, so those of a dead generation count nothing.
          if (live) begin
            drop_stale = a.stale;
          end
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
          // timer expiry of the linked slot, which the deadline may have left behind
          if (exp_linked) begin
            win_we    = 1'b1;
            nw.linked = 1'b0;
          end
          live = exp_linked && (w.state == QPS_RTS) && w.armed && exp_reached;
          if (live) begin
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
  // The wheel holds the QP at a slot no later than its deadline. Slots are
  // ordered from the one after the current slot, so a linked slot that the
  // clock has reached before the walk counts as late and every link pushed
  // lies ahead of the clock.
  logic [SLOT_NUM_W-1:0] deadline;
  logic                  new_deadline;
  logic [        SN-1:0] ahead_link;
  logic [        SN-1:0] ahead_old;
  logic [        SN-1:0] ahead_new;
  logic                  link_late;

  assign want_timer = (nw.state == QPS_RTS) && (outstanding || blocked || nw.reads != '0);
  // A deadline wraps at the wheel's slot numbers, narrower than the field on a small wheel.
  assign deadline = SLOT_NUM_W'(SN'(now_slot + SLOT_NUM_W'(nw.timeout)));
  assign new_deadline = restart_timer || !nw.armed;
  assign ahead_link = SN'(w.link_slot - now_slot - SLOT_NUM_W'(1));
  assign ahead_old = SN'(w.slot - now_slot - SLOT_NUM_W'(1));
  assign ahead_new = SN'(nw.timeout - TIMEOUT_W'(1));
  assign link_late = new_deadline ? (ahead_new < ahead_link) : (ahead_old < ahead_link);

  always_comb begin
    final_win = nw;
    link_push = 1'b0;
    link_data = '{qpn: s2_op.qpn, slot: w.slot};
    if (win_we) begin
      if (!want_timer) begin
        final_win.armed = 1'b0;
      end else if (new_deadline) begin
        final_win.armed = 1'b1;
        final_win.slot  = deadline;
        final_win.mark  = span_now;
      end
      if (final_win.armed && (!nw.linked || link_late)) begin
        link_push           = 1'b1;
        link_data           = '{qpn: s2_op.qpn, slot: final_win.slot};
        final_win.linked    = 1'b1;
        final_win.link_slot = final_win.slot;
      end
    end
  end

endmodule
