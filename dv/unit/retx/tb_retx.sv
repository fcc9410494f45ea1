// Unit testbench of the retransmission tracker.
module tb_retx;
  import jsl_pkg::*;
  import jsl_retx_pkg::SENTQ_DEPTH;
  import jsl_retx_pkg::sent_run_t;
  import jsl_retx_pkg::window_t;
  import jsl_retx_pkg::msg_row_t;
  import jsl_retx_pkg::ack_item_t;

  localparam int QPS = 16;
  localparam int BOARDS = 4;
  localparam int US = 8;  // cycles per microsecond
  localparam int SLACK = 24;  // pipeline cycles around a deadline
  localparam longint WATCHDOG = 400000;
  localparam logic [23:0] HALF = 24'h800000;
  localparam int BALANCE_LIMIT = 23;  // sent packets that may run ahead of the ACKs

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  cfg_t cfg;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired");
    end
  end

  // INTERFACES
  jsl_cmd_if cmd ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(sent_t)) sent ();
  jsl_stream_if #(.T(retire_t)) tx_retire ();
  jsl_stream_if #(.T(retire_t)) sched_retire ();
  jsl_event_if #(.T(ackinfo_t)) ackinfo ();
  jsl_stream_if #(.T(rtq_t)) rtq ();
  jsl_stream_if #(.T(msgack_t)) msgack ();
  jsl_stream_if #(.T(loss_t)) loss ();
  jsl_stream_if #(.T(tx_pkt_t)) ctl_pkt ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();

  jsl_retx #(
      .QPS   (QPS),
      .BOARDS(BOARDS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .cmd         (cmd),
      .verdict     (verdict),
      .sent        (sent),
      .tx_retire   (tx_retire),
      .sched_retire(sched_retire),
      .ackinfo     (ackinfo),
      .rtq         (rtq),
      .msgack      (msgack),
      .loss        (loss),
      .ctl_pkt     (ctl_pkt),
      .cnt         (cnt),
      .qp_err      (qp_err)
  );

  function automatic void fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endfunction

  function automatic bit precedes(logic [23:0] a, logic [23:0] b);
    logic [23:0] d;
    d = b - a;
    return (d != 0) && (d < HALF);
  endfunction

  // MODEL OF THE SEND WINDOWS
  qp_state_e         m_state      [QPS];
  logic      [  7:0] m_gen        [QPS];
  logic      [ 23:0] m_una        [QPS];
  logic      [ 23:0] m_next       [QPS];
  logic      [ 23:0] m_cursor     [QPS];
  int                m_retries    [QPS];
  int                m_mark       [QPS];  // PSNs from una sent before the timer started
  int                m_timeout    [QPS];
  int                m_base       [QPS];
  logic      [ 23:0] m_credit     [QPS];
  logic      [ 23:0] m_head       [QPS];
  logic      [ 23:0] m_top        [QPS];
  int                m_path       [QPS];
  bit                m_has_board  [QPS];
  logic      [255:0] m_board      [QPS];
  logic      [255:0] m_refused    [QPS];  // refused PSNs kept in the scoreboard
  bit                m_pend       [QPS];  // refused PSN kept without a scoreboard
  logic      [ 23:0] m_pend_psn   [QPS];
  int                m_reads      [QPS];
  logic [23:0]       m_read_msn   [QPS][$];  // acknowledged Reads not yet retired
  bit                m_read       [QPS] [8];
  bit                m_known      [QPS] [8];
  logic      [ 23:0] m_last       [QPS] [8];
  logic      [ 23:0] m_rqpn       [QPS];
  logic      [  7:0] m_rgen       [QPS];
  logic      [  9:0] m_peer       [QPS];
  bit                m_armed      [QPS];
  longint            m_arm_cycle  [QPS];
  int                m_arm_us     [QPS];
  bit                m_sent_armed [QPS];  // timer last started by a sent packet
  logic      [ 23:0] m_armed_psn  [QPS];  // that packet's PSN
  int                m_span_after [QPS] [logic [23:0]];  // next - una after each sent PSN
  bit                arming_sent;
  logic      [ 23:0] arming_psn;
  int                boards_used;
  int                gap_resends = 0;  // PSNs resent on a gap NACK
  bit                timing_check;
  bit                model_off;  // outputs recorded, the model left alone
  bit                ack_early;  // an ACK may meet its packets in the sent queue

  // expected and observed results since the last checkpoint
  typedef struct packed {
    logic [11:0] qpn;
    logic [23:0] psn;
    logic        timeout;
  } rtq_item_t;

  rtq_item_t exp_rtq     [ $];
  rtq_item_t obs_rtq     [ $];
  msgack_t   exp_msgack  [ $];
  msgack_t   obs_msgack  [ $];
  loss_t     exp_loss    [ $];
  loss_t     obs_loss    [ $];
  tx_pkt_t   exp_ctl     [ $];
  tx_pkt_t   obs_ctl     [ $];
  qp_err_t   exp_err     [ $];
  qp_err_t   obs_err     [ $];
  ackinfo_t  exp_info    [ $];
  ackinfo_t  obs_info    [ $];
  int        exp_cnt     [64];
  int        obs_cnt     [64];
  int        rtq_seen    [logic [35:0]];  // resends per QP and PSN in one phase
  longint    last_output;

  function automatic int clamp_timeout(int value);
    if (value == 0) return 1;
    if (value > 1000) return 1000;
    return value;
  endfunction

  function automatic int first_path(logic [31:0] mask);
    for (int i = 0; i < 32; i++) begin
      if (mask[i]) return i;
    end
    return 0;
  endfunction

  function automatic bit blocked(int q);
    logic [23:0] lead;
    lead = m_top[q] - m_credit[q];
    return (lead >= 8) && (lead < HALF);
  endfunction

  function automatic void m_timer(int q, bit restart);
    bit want;
    want = (m_state[q] == QPS_RTS) && ((m_next[q] != m_una[q]) || blocked(q) || m_reads[q] != 0);
    if (!want) begin
      m_armed[q] = 0;
    end else if (restart || !m_armed[q]) begin
      m_armed[q] = 1;
      m_arm_cycle[q] = cycle;
      m_arm_us[q] = m_timeout[q];
      m_mark[q] = int'(24'(m_next[q] - m_una[q]));
      m_sent_armed[q] = arming_sent;
      m_armed_psn[q] = arming_psn;
    end
  endfunction

  function automatic void m_release(int q);
    if (m_has_board[q]) begin
      boards_used--;
    end
    m_has_board[q] = 0;
    m_board[q] = '0;
    m_refused[q] = '0;
  endfunction

  // refused PSNs due at the next expiry, as offsets from una
  function automatic logic [255:0] m_refused_due(int q);
    logic [255:0] v;
    logic [23:0] off;
    v = m_has_board[q] ? m_refused[q] : '0;
    off = 24'(m_pend_psn[q] - m_una[q]);
    if (m_pend[q] && off < 24'(m_next[q] - m_una[q])) v[off[7:0]] = 1'b1;
    return v;
  endfunction

  function automatic void m_init(int q, qp_state_e state, logic [7:0] gen, qp_cfg_t c);
    m_release(q);
    m_state[q] = state;
    m_gen[q] = gen;
    m_una[q] = c.send_psn;
    m_next[q] = c.send_psn;
    m_cursor[q] = c.send_psn;
    m_retries[q] = 0;
    m_mark[q] = 0;
    m_timeout[q] = clamp_timeout(c.timeout_us);
    m_base[q] = clamp_timeout(c.timeout_us);
    m_credit[q] = 0;
    m_head[q] = 0;
    m_top[q] = 0;
    m_path[q] = first_path(c.path_mask);
    m_pend[q] = 0;
    m_reads[q] = 0;
    m_read_msn[q].delete();
    m_rqpn[q] = c.rqpn;
    m_rgen[q] = c.rgen;
    m_peer[q] = c.peer;
    for (int i = 0; i < 8; i++) begin
      m_known[q][i] = 0;
    end
    m_sent_armed[q] = 0;
    m_span_after[q].delete();
    m_timer(q, 0);
  endfunction

  function automatic void m_fail_qp(int q, qp_state_e state);
    m_state[q] = state;
    m_release(q);
    m_timer(q, 0);
  endfunction

  function automatic void m_cmd(cmd_op_e op, int q, logic [7:0] gen, qp_cfg_t c);
    case (op)
      CMD_QP_CREATE: m_init(q, QPS_RESET, gen, c);
      CMD_QP_MODIFY: begin
        if (c.state == QPS_ERROR) begin
          m_gen[q] = gen;
          m_fail_qp(q, QPS_ERROR);
        end else begin
          m_init(q, c.state, gen, c);
        end
      end
      CMD_QP_DESTROY: begin
        m_gen[q] = gen;
        m_fail_qp(q, QPS_NONE);
      end
      CMD_QP_ATTR: begin
        if (m_state[q] == QPS_RTR || m_state[q] == QPS_RTS) begin
          m_base[q] = clamp_timeout(c.timeout_us);
          m_path[q] = first_path(c.path_mask);
        end
      end
      CMD_QP_ERROR: begin
        if (m_state[q] != QPS_NONE && m_gen[q] == gen) begin
          m_fail_qp(q, QPS_ERROR);
        end
      end
      default: begin
      end
    endcase
  endfunction

  function automatic void m_sent(sent_t s);
    int q;
    int slot;
    bit was_empty;
    q = s.qpn;
    if (m_state[q] != QPS_RTS || m_gen[q] != s.gen || s.resend) return;
    was_empty = (m_next[q] == m_una[q]);
    if (24'(s.psn - m_una[q]) >= 24'(m_next[q] - m_una[q]) && 24'(s.psn - m_una[q]) < 24'd256) begin
      m_next[q] = 24'(s.psn + 24'd1);
    end
    if (!s.read_resp) begin
      slot = int'(s.msn[2:0]);
      if (s.msn == m_top[q] && 24'(m_top[q] - m_head[q]) < 24'd8) begin
        m_top[q] = 24'(s.msn + 24'd1);
        m_known[q][slot] = 0;
        m_read[q][slot] = (s.opcode == OP_READ_REQ);
      end
      if (24'(s.msn - m_head[q]) < 24'(m_top[q] - m_head[q]) && (s.last || s.opcode == OP_READ_REQ)) begin
        m_known[q][slot] = 1;
        m_last[q][slot]  = s.psn;
      end
    end
    arming_sent = 1;
    arming_psn = s.psn;
    m_timer(q, was_empty);
    arming_sent = 0;
    m_span_after[q][s.psn] = int'(24'(m_next[q] - m_una[q]));
  endfunction

  // A run is taken as its packets one after another, except that a timer
  // started by one of them marks every PSN of the run as sent before it.
  function automatic void m_run_taken(sent_run_t r);
    int q;
    logic [23:0] end_psn;
    q = int'(r.qpn);
    end_psn = 24'(r.psn + 24'(r.count) - 24'd1);
    if (r.count == 0 || r.count > 8) fail($sformatf("run of %0d packets", r.count));
    if (m_armed[q] && m_sent_armed[q] && 24'(m_armed_psn[q] - r.psn) < 24'(r.count) &&
        m_span_after[q].exists(end_psn)) begin
      m_mark[q] = m_span_after[q][end_psn];
      m_arm_cycle[q] = cycle;
    end
  endfunction

  function automatic int highest(logic [255:0] v);
    int h;
    h = -1;
    for (int i = 0; i < 256; i++) begin
      if (v[i]) h = i;
    end
    return h;
  endfunction

  function automatic void expect_rtq(int q, logic [23:0] psn, bit timeout);
    exp_rtq.push_back('{qpn: 12'(q), psn: psn, timeout: timeout});
    exp_cnt[timeout?CNT_RETX_TIMEOUT : CNT_RETX_NACK]++;
  endfunction

  function automatic void m_ack(
      logic [11:0] qpn, logic [7:0] gen, logic [23:0] ack_psn, logic [23:0] credit, nack_e nack,
      logic [23:0] nack_psn, bit sack_present, logic [255:0] sack, bit ecn, logic [4:0] ecn_path);
    int q;
    logic [23:0] adv;
    logic [23:0] old_una;
    logic [23:0] old_credit;
    logic [23:0] span;
    logic [255:0] merged;
    logic [255:0] refused;
    logic [255:0] pend_bit;
    int done;
    int hold;
    int open;
    int cursor_off;
    int gap_off;
    bit fatal;
    bit answered;
    bit resent;
    bit nack_refused;
    status_e fatal_status;
    q = int'(qpn);
    if (m_state[q] != QPS_RTS || m_gen[q] != gen) return;
    adv = 24'(ack_psn - m_una[q]);
    if (adv > 24'(m_next[q] - m_una[q])) begin
      // the rest of the ACK is dropped, but its congestion echo still counts
      exp_cnt[DROP_ACK_WINDOW]++;
      if (ecn) exp_loss.push_back('{qpn: qpn, psn: ack_psn, path: ecn_path, kind: RATE_ECN});
      return;
    end
    old_una = m_una[q];
    old_credit = m_credit[q];
    open = int'(24'(m_top[q] - m_head[q]));
    answered = (m_next[q] == m_una[q]);
    resent = 0;

    // messages
    done = 0;
    hold = -1;
    for (int i = 0; i < open; i++) begin
      int slot;
      bit is_done;
      slot = (int'(m_head[q][2:0]) + i) % 8;
      is_done = m_known[q][slot] && precedes(m_last[q][slot], ack_psn);
      if (is_done && done == i) begin
        done++;
        if (m_read[q][slot]) begin
          m_reads[q]++;
          m_read_msn[q].push_back(24'(m_head[q] + 24'(i)));
        end
      end
      if (hold < 0 && !is_done && (!m_known[q][slot] || !precedes(m_last[q][slot], nack_psn))) begin
        hold = i;
      end
    end
    for (int i = 0; i < done; i++) begin
      exp_msgack.push_back('{qpn: qpn, gen: gen, msn: 24'(m_head[q] + 24'(i)), status: ST_OK});
    end

    m_una[q] = ack_psn;
    if (precedes(m_credit[q], credit)) m_credit[q] = credit;
    if (precedes(m_cursor[q], ack_psn)) m_cursor[q] = ack_psn;
    if (adv != 0 || answered) begin
      m_retries[q] = 0;
      m_timeout[q] = m_base[q];
    end
    if (adv != 0 && m_pend[q] && precedes(m_pend_psn[q], ack_psn)) m_pend[q] = 0;
    m_head[q] = 24'(m_head[q] + 24'(done));

    fatal = (nack == NACK_PROT) || (nack == NACK_INVALID) || (nack == NACK_REMOTE);
    fatal_status = (nack == NACK_PROT) ? ST_REMOTE_PROT :
        (nack == NACK_INVALID) ? ST_REMOTE_INV : ST_REMOTE_ERR;
    span = 24'(m_next[q] - ack_psn);
    nack_refused = (nack == NACK_RESOURCE || nack == NACK_RNR) && 24'(nack_psn - ack_psn) < span;

    if (fatal) begin
      if (hold >= 0) begin
        exp_msgack.push_back('{qpn: qpn, gen: gen, msn: 24'(m_head[q] + 24'(hold - done)),
                             status: fatal_status});
      end
      exp_err.push_back('{qpn: qpn, gen: gen, status: fatal_status});
      m_fail_qp(q, QPS_ERROR);
    end else begin
      // a SACK naming a PSN not yet sent is ignored as a whole
      if (!sack_present || highest(sack) >= int'(span)) sack = '0;
      merged = (m_board[q] >> adv) | sack;
      merged[0] = 1'b0;
      refused = (m_refused[q] >> adv);
      if (nack_refused) refused[24'(nack_psn-ack_psn)] = 1'b1;
      refused &= ~merged;
      if (merged != '0 || refused != '0) begin
        if (!m_has_board[q] && boards_used < BOARDS) begin
          m_has_board[q] = 1;
          boards_used++;
        end
      end else if (m_has_board[q]) begin
        m_release(q);
      end
      // the last refused PSN kept without a scoreboard, before this NACK
      pend_bit = '0;
      if (m_pend[q] && 24'(m_pend_psn[q] - ack_psn) < span) begin
        pend_bit[24'(m_pend_psn[q]-ack_psn)] = 1'b1;
      end
      if (nack_refused && !m_has_board[q]) begin
        m_pend[q] = 1;
        m_pend_psn[q] = nack_psn;
      end
      // A gap NACK resends the PSN it names once, if it is outstanding, not
      // SACKed, not refused and at or past the resend cursor.
      cursor_off = precedes(m_cursor[q], ack_psn) ? 0 : int'(24'(m_cursor[q] - ack_psn));
      gap_off = int'(24'(nack_psn - ack_psn));
      if (nack == NACK_GAP && 24'(nack_psn - ack_psn) < span && gap_off >= cursor_off &&
          !merged[gap_off] && !refused[gap_off] && !pend_bit[gap_off]) begin
        expect_rtq(q, nack_psn, 0);
        exp_loss.push_back('{qpn: qpn, psn: nack_psn, path: '0, kind: RATE_LOSS});
        resent = 1;
        m_cursor[q] = 24'(nack_psn + 24'd1);
        gap_resends++;
      end
      m_board[q] = m_has_board[q] ? merged : '0;
      m_refused[q] = m_has_board[q] ? refused : '0;
      if (ecn) begin
        exp_loss.push_back('{qpn: qpn, psn: ack_psn, path: ecn_path, kind: RATE_ECN});
      end
    end
    if (m_una[q] != old_una || m_credit[q] != old_credit) begin
      exp_info.push_back('{qpn: qpn, gen: gen, una: m_una[q], credit: m_credit[q]});
    end
    m_timer(q, adv != 0 || answered || resent);
  endfunction

  function automatic void check_deadline(int q, string what);
    longint elapsed;
    elapsed = cycle - m_arm_cycle[q];
    if (timing_check && (elapsed < longint'(m_arm_us[q] - 1) * longint'(US) ||
                         elapsed > longint'(m_arm_us[q]) * longint'(US) + longint'(SLACK))) begin
      fail($sformatf("QP %0d %s after %0d cycles, deadline %0d us", q, what, elapsed, m_arm_us[q]));
    end
  endfunction

  // a retry: the count and the back-off move, TIMEOUTS counts it
  function automatic void m_retry(int q);
    exp_cnt[CNT_TIMEOUTS]++;
    m_retries[q]++;
    m_timeout[q] = (2 * m_timeout[q] > 1000) ? 1000 : 2 * m_timeout[q];
    m_armed[q]   = 0;
    m_timer(q, 1);
  endfunction

  // timeout seen at the loss port: the retry limit or a resend of the window
  function automatic void m_timeout_seen(loss_t l);
    int q;
    int old_enough;
    q = int'(l.qpn);
    if (!m_armed[q] || m_state[q] != QPS_RTS || m_refused_due(q) != '0) begin
      fail($sformatf("unexpected timeout of QP %0d", q));
      return;
    end
    check_deadline(q, "timed out");
    exp_loss.push_back('{qpn: l.qpn, psn: m_una[q], path: 5'(m_path[q]), kind: RATE_TIMEOUT});
    if (m_retries[q] == RETRY_LIMIT) begin
      exp_cnt[CNT_TIMEOUTS]++;
      exp_err.push_back('{qpn: l.qpn, gen: m_gen[q], status: ST_RETRY});
      // an acknowledged Read that has not retired is still open, and so is
      // every message behind it
      for (logic [23:0] m = (m_read_msn[q].size() > 0) ? m_read_msn[q][0] : m_head[q];
           m != m_top[q]; m = 24'(m + 24'd1)) begin
        exp_msgack.push_back('{qpn: l.qpn, gen: m_gen[q], msn: m, status: ST_RETRY});
      end
      m_head[q] = m_top[q];
      m_fail_qp(q, QPS_ERROR);
      return;
    end
    if (m_next[q] == m_una[q]) begin
      fail($sformatf("QP %0d timed out with every PSN acknowledged", q));
      return;
    end
    // PSNs sent before the timer started, una at least
    old_enough = (m_mark[q] == 0) ? 1 : m_mark[q];
    for (int i = 0; i < old_enough; i++) begin
      if (!m_board[q][i]) expect_rtq(q, 24'(m_una[q] + 24'(i)), 1);
    end
    if (24'(m_cursor[q] - m_una[q]) < 24'(old_enough)) m_cursor[q] = 24'(m_una[q] + 24'(old_enough));
    m_retry(q);
  endfunction

  // ACK_REQ seen at the control port: a retry while waiting for credit or a Read
  function automatic void m_ack_req_seen(tx_pkt_t p);
    int q;
    tx_pkt_t e;
    q = -1;
    for (int i = 0; i < QPS; i++) begin
      if (m_rqpn[i] == p.th.dqpn && m_state[i] == QPS_RTS) q = i;
    end
    if (q < 0) begin
      fail("ACK_REQ for an unknown peer QP");
      return;
    end
    if (!m_armed[q] || m_next[q] != m_una[q] || !(blocked(q) || m_reads[q] != 0) ||
        m_retries[q] == RETRY_LIMIT || m_refused_due(q) != '0) begin
      fail($sformatf("unexpected ACK_REQ for QP %0d", q));
      return;
    end
    check_deadline(q, "asked for an ACK");
    e = '0;
    e.th.opcode = OP_ACK_REQ;
    e.th.dqpn = m_rqpn[q];
    e.th.dgen = m_rgen[q];
    e.th.path = 5'(m_path[q]);
    e.peer = m_peer[q];
    e.udp_sport = sport_of(5'(m_path[q]), 12'(q));
    exp_ctl.push_back(e);
    exp_cnt[CNT_ACK_REQ]++;
    m_retry(q);
  endfunction

  // resend of the refused PSNs at the expiry, seen at its first run
  function automatic bit m_refused_seen(rtq_t r);
    int q;
    logic [255:0] due;
    logic [23:0] off;
    q = int'(r.qpn);
    if (r.timeout || m_state[q] != QPS_RTS) return 0;
    due = m_refused_due(q);
    off = 24'(r.psn - m_una[q]);
    if (due == '0 || off >= 24'd256 || !due[off[7:0]]) return 0;
    if (!m_armed[q]) fail($sformatf("refused resend of QP %0d without a timer", q));
    check_deadline(q, "resent refused PSNs");
    for (int i = 0; i < 256; i++) begin
      if (due[i]) expect_rtq(q, 24'(m_una[q] + 24'(i)), 0);
    end
    m_pend[q] = 0;
    m_refused[q] = '0;
    if (m_has_board[q] && m_board[q] == '0) m_release(q);
    m_armed[q] = 0;
    m_timer(q, 1);
    return 1;
  endfunction

  // a Read retired by the completion tracker
  function automatic void m_retire(int q, logic [7:0] gen);
    if (m_state[q] != QPS_RTS || m_gen[q] != gen || m_reads[q] == 0) return;
    m_reads[q]--;
    if (m_read_msn[q].size() > 0) void'(m_read_msn[q].pop_front());
    m_timer(q, 0);
  endfunction

  // MONITORS
  always @(posedge clk) begin
    if (rst_n) begin
      if (rtq.valid && rtq.ready) begin
        last_output = cycle;
        if (!model_off) void'(m_refused_seen(rtq.data));
        for (int i = 0; i < int'(rtq.data.count); i++) begin
          obs_rtq.push_back('{qpn: rtq.data.qpn, psn: rtq.data.psn + 24'(i),
                            timeout: rtq.data.timeout});
          rtq_seen[{rtq.data.qpn, rtq.data.psn+24'(i)}]++;
        end
      end
      if (msgack.valid && msgack.ready) begin
        last_output = cycle;
        obs_msgack.push_back(msgack.data);
      end
      if (loss.valid && loss.ready) begin
        last_output = cycle;
        obs_loss.push_back(loss.data);
        if (loss.data.kind == RATE_TIMEOUT && !model_off) m_timeout_seen(loss.data);
      end
      if (ctl_pkt.valid && ctl_pkt.ready) begin
        last_output = cycle;
        obs_ctl.push_back(ctl_pkt.data);
        if (!model_off) m_ack_req_seen(ctl_pkt.data);
      end
      if (qp_err.valid) begin
        last_output = cycle;
        obs_err.push_back(qp_err.data);
      end
      if (ackinfo.valid) begin
        last_output = cycle;
        obs_info.push_back(ackinfo.data);
      end
      if (cnt.valid) begin
        last_output = cycle;
        obs_cnt[cnt.data]++;
      end
    end
  end

  // runs as the window takes them
  sent_run_t runs_taken[$];

  always @(posedge clk) begin
    if (rst_n && dut.u_win.take_sent) begin
      runs_taken.push_back(dut.u_win.sent_data);
      if (!model_off) m_run_taken(dut.u_win.sent_data);
    end
  end

  // a timer that misses its deadline stops the test at once
  always @(posedge clk) begin
    if (rst_n && timing_check) begin
      for (int q = 0; q < QPS; q++) begin
        if (m_armed[q] && m_state[q] == QPS_RTS &&
            cycle > m_arm_cycle[q] + longint'(m_arm_us[q]) * longint'(US) + 2 * longint'(SLACK)) begin
          $fatal(1, "QP %0d missed its deadline of %0d us", q, m_arm_us[q]);
        end
      end
    end
  end

  // BACKPRESSURE
  bit bp;
  bit sched_hold;  // the scheduler takes no retirement
  bit loss_stop;  // the rate hook takes no loss event

  always @(negedge clk) begin
    sched_retire.ready <= !sched_hold && (!bp || ($urandom_range(0, 3) != 0));
    rtq.ready     <= !bp || ($urandom_range(0, 3) != 0);
    msgack.ready  <= !bp || ($urandom_range(0, 2) != 0);
    loss.ready    <= !loss_stop && (!bp || ($urandom_range(0, 3) != 0));
    ctl_pkt.ready <= !bp || ($urandom_range(0, 1) != 0);
  end

  // DRIVERS
  // A verdict stays on the port for one cycle unless the next one follows.
  int verdict_seq = 0;
  int verdict_seen = 0;
  int hold_cycles = 0;
  int hold_lag = 0;  // verdicts still sent after hold rises

  always @(negedge clk) begin
    #2;
    if (verdict_seq == verdict_seen) verdict.valid = 1'b0;
    verdict_seen = verdict_seq;
  end

  bit hold_seen = 0;

  always @(posedge clk) begin
    hold_cycles <= verdict.hold ? hold_cycles + 1 : 0;
    if (rst_n && verdict.hold && hold_lag != 0) hold_seen <= 1;
  end

  // keep stimuli clear of a deadline, where the order against the expiry
  // would be unknown to the model
  task automatic clear_of_deadline(int q);
    while (m_armed[q] && m_state[q] == QPS_RTS &&
           cycle + 4 >= m_arm_cycle[q] + longint'(m_arm_us[q] - 1) * longint'(US) &&
           cycle <= m_arm_cycle[q] + longint'(m_arm_us[q]) * longint'(US) + longint'(SLACK)) begin
      @(posedge clk);
    end
  endtask

  // sent packets of the QP still waiting in the sent queue
  function automatic bit sent_waiting(int q);
    for (int e = 0; e < SENTQ_DEPTH; e++) begin
      if (dut.u_sent_q.valid[e] && dut.u_sent_q.run[e].qpn == 12'(q)) return 1;
    end
    return 0;
  endfunction

  // An ACK follows its packets by a round trip, so it never meets them in
  // the sent queue, and neither does a command in these tests.
  task automatic after_sent(int q);
    while (sent_waiting(q)) @(posedge clk);
  endtask

  task automatic do_cmd(cmd_op_e op, int q, logic [7:0] gen, qp_cfg_t c);
    cmd_t k;
    k = '0;
    k.op = op;
    k.qpn = 12'(q);
    k.gen = gen;
    k.cfg = c;
    after_sent(q);
    @(negedge clk);
    cmd.valid = 1'b1;
    cmd.cmd   = k;
    #1;
    while (!cmd.ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    m_cmd(op, q, gen, c);
    @(negedge clk);
    cmd.valid = 1'b0;
    while (!cmd.done) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic send(int q, logic [23:0] psn, logic [23:0] msn, opcode_e opcode, bit last,
                      bit resend = 0, bit read_resp = 0);
    sent_t s;
    s = '0;
    s.qpn = 12'(q);
    s.gen = m_gen[q];
    s.psn = psn;
    s.msn = msn;
    s.opcode = opcode;
    s.last = last;
    s.resend = resend;
    s.read_resp = read_resp;
    clear_of_deadline(q);
    @(negedge clk);
    sent.valid = 1'b1;
    sent.data  = s;
    #1;
    while (!sent.ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    m_sent(s);
    @(negedge clk);
    sent.valid = 1'b0;
  endtask

  task automatic ack(int q, logic [23:0] ack_psn, logic [23:0] credit, logic [255:0] sack = '0,
                     nack_e nack = NACK_NONE, logic [23:0] nack_psn = '0, bit ecn = 0,
                     logic [4:0] ecn_path = '0, int gen = -1);
    verdict_t v;
    v = '0;
    v.kind = CTX_PKT;
    v.decision = VD_ACCEPT;
    v.qpn = 12'(q);
    v.gen = (gen < 0) ? m_gen[q] : 8'(gen);
    v.desc.th.opcode = OP_ACK;
    v.desc.th.ack_psn = ack_psn;
    v.desc.th.ack_credit = credit;
    v.desc.th.nack = nack;
    v.desc.th.psn = nack_psn;
    v.desc.th.flags[FLAG_ECN_ECHO] = ecn;
    v.desc.th.ecn_path = ecn_path;
    v.desc.th.sack_present = (sack != '0);
    v.desc.th.sack = sack;
    if (!model_off && !ack_early) after_sent(q);
    if (!model_off) clear_of_deadline(q);
    @(negedge clk);
    #1;
    while (verdict.hold && hold_cycles >= hold_lag) begin
      @(negedge clk);
      #1;
    end
    verdict.valid = 1'b1;
    verdict.data  = v;
    verdict_seq++;
    @(posedge clk);
    if (!model_off) m_ack(v.qpn, v.gen, ack_psn, credit, nack, nack_psn, sack != '0, sack, ecn, ecn_path);
  endtask

  // a Read retirement on the completion tracker's stream, seen as it is taken
  task automatic retire(int q, opcode_e opcode = OP_READ_REQ, int gen = -1);
    retire_t r;
    r = '0;
    r.qpn = 12'(q);
    r.gen = (gen < 0) ? m_gen[q] : 8'(gen);
    r.opcode = opcode;
    if (opcode == OP_READ_REQ && m_read_msn[q].size() > 0) r.msn = m_read_msn[q][0];
    clear_of_deadline(q);
    @(negedge clk);
    tx_retire.valid = 1'b1;
    tx_retire.data  = r;
    #1;
    while (!tx_retire.ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    if (opcode == OP_READ_REQ) m_retire(q, r.gen);
    @(negedge clk);
    tx_retire.valid = 1'b0;
  endtask

  // a verdict the tracker must ignore
  task automatic other_verdict(int q);
    verdict_t v;
    v = '0;
    v.kind = ($urandom_range(0, 1) != 0) ? CTX_PKT : CTX_RETIRE;
    v.decision = ($urandom_range(0, 1) != 0) ? VD_DROP : VD_ACCEPT;
    v.qpn = 12'(q);
    v.gen = m_gen[q];
    v.desc.th.opcode = (v.kind == CTX_PKT && v.decision == VD_ACCEPT) ? OP_WRITE : OP_ACK;
    v.desc.th.ack_psn = m_next[q];
    @(negedge clk);
    #1;
    while (verdict.hold && hold_cycles >= hold_lag) begin
      @(negedge clk);
      #1;
    end
    verdict.valid = 1'b1;
    verdict.data  = v;
    verdict_seq++;
    @(posedge clk);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // CHECKPOINT
  function automatic string rtq_text(rtq_item_t r);
    return $sformatf("qp %0d psn %06h%s", r.qpn, r.psn, r.timeout ? " timeout" : "");
  endfunction

  task automatic quiet(int cycles);
    last_output = cycle;
    while (cycle - last_output < longint'(cycles)) begin
      @(posedge clk);
    end
  endtask

  function automatic void compare(string name);
    // per-QP order of resends, acknowledgments and window updates
    for (int q = 0; q < QPS; q++) begin
      rtq_item_t er [$];
      rtq_item_t orr[$];
      msgack_t   em [$];
      msgack_t   om [$];
      ackinfo_t  ei [$];
      ackinfo_t  oi [$];
      er  = exp_rtq.find(x) with (x.qpn == 12'(q));
      orr = obs_rtq.find(x) with (x.qpn == 12'(q));
      em  = exp_msgack.find(x) with (x.qpn == 12'(q));
      om  = obs_msgack.find(x) with (x.qpn == 12'(q));
      ei  = exp_info.find(x) with (x.qpn == 12'(q));
      oi  = obs_info.find(x) with (x.qpn == 12'(q));
      if (er.size() != orr.size()) begin
        fail($sformatf("%s: QP %0d expected %0d resends, saw %0d", name, q, er.size(), orr.size()));
        foreach (er[i]) $display("  expected %s", rtq_text(er[i]));
        foreach (orr[i]) $display("  saw      %s", rtq_text(orr[i]));
      end else begin
        foreach (er[i]) begin
          if (er[i] != orr[i]) begin
            fail($sformatf(
                 "%s: resend %0d expected %s saw %s", name, i, rtq_text(er[i]), rtq_text(orr[i])));
          end
        end
      end
      if (em.size() != om.size()) begin
        fail($sformatf("%s: QP %0d expected %0d msgacks, saw %0d", name, q, em.size(), om.size()));
      end else begin
        foreach (em[i]) begin
          if (em[i] != om[i]) begin
            fail($sformatf(
                 "%s: msgack %0d expected msn %0d status %0d saw msn %0d status %0d",
                 name,
                 i,
                 em[i].msn,
                 em[i].status,
                 om[i].msn,
                 om[i].status
                 ));
          end
        end
      end
      // ACKs merged in the queue move the window once, so the updates seen
      // are the expected ones in order with some left out, and the last agree.
      begin
        int k;
        k = 0;
        foreach (oi[i]) begin
          while (k < ei.size() && ei[k] != oi[i]) k++;
          if (k == ei.size()) begin
            fail($sformatf(
                 "%s: window update %0d of QP %0d (una %06h credit %0d) not among those expected",
                 name,
                 i,
                 q,
                 oi[i].una,
                 oi[i].credit
                 ));
            break;
          end
          k++;
        end
        if (ei.size() != 0 && (oi.size() == 0 || oi[$] != ei[$])) begin
          fail($sformatf(
               "%s: QP %0d ended at una %06h credit %0d, saw %0d window updates", name, q,
               ei[$].una, ei[$].credit, oi.size()));
        end else if (ei.size() == 0 && oi.size() != 0) begin
          fail($sformatf("%s: QP %0d expected no window update, saw %0d", name, q, oi.size()));
        end
      end
    end

    // loss events in any order
    if (exp_loss.size() != obs_loss.size()) begin
      fail($sformatf("%s: expected %0d loss events, saw %0d", name, exp_loss.size(), obs_loss.size()
           ));
    end else begin
      loss_t el[$];
      loss_t ol[$];
      el = exp_loss;
      ol = obs_loss;
      el.sort(x) with ({x.qpn, x.kind, x.psn, x.path});
      ol.sort(x) with ({x.qpn, x.kind, x.psn, x.path});
      foreach (el[i]) begin
        if (el[i] != ol[i]) begin
          fail($sformatf(
               "%s: loss event expected qp %0d kind %0d psn %06h, saw qp %0d kind %0d psn %06h",
               name,
               el[i].qpn,
               el[i].kind,
               el[i].psn,
               ol[i].qpn,
               ol[i].kind,
               ol[i].psn
               ));
        end
      end
    end

    if (exp_ctl.size() != obs_ctl.size()) begin
      fail($sformatf("%s: expected %0d ACK requests, saw %0d", name, exp_ctl.size(), obs_ctl.size()
           ));
    end else begin
      foreach (exp_ctl[i]) begin
        if (exp_ctl[i] != obs_ctl[i]) fail($sformatf("%s: ACK request %0d differs", name, i));
      end
    end

    if (exp_err.size() != obs_err.size()) begin
      fail($sformatf("%s: expected %0d QP errors, saw %0d", name, exp_err.size(), obs_err.size()));
    end else begin
      foreach (exp_err[i]) begin
        if (exp_err[i] != obs_err[i]) begin
          fail($sformatf(
               "%s: QP error expected qp %0d status %0d, saw qp %0d status %0d",
               name,
               exp_err[i].qpn,
               exp_err[i].status,
               obs_err[i].qpn,
               obs_err[i].status
               ));
        end
      end
    end

    for (int i = 0; i < 64; i++) begin
      if (exp_cnt[i] != obs_cnt[i]) begin
        fail($sformatf("%s: counter %0d expected %0d, saw %0d", name, i, exp_cnt[i], obs_cnt[i]));
      end
    end
  endfunction

  function automatic void clear_results();
    exp_rtq.delete();
    obs_rtq.delete();
    exp_msgack.delete();
    obs_msgack.delete();
    exp_loss.delete();
    obs_loss.delete();
    exp_ctl.delete();
    obs_ctl.delete();
    exp_err.delete();
    obs_err.delete();
    exp_info.delete();
    obs_info.delete();
    rtq_seen.delete();
  endfunction

  task automatic checkpoint(string name);
    quiet(60);
    compare(name);
    clear_results();
    $display("%0t: %s done", $time, name);
  endtask

  // SETUP
  qp_cfg_t base_cfg;
  logic [7:0] gen_of[QPS];

  task automatic open_qp(int q, logic [23:0] psn, int timeout_us, int reorder_us = 3,
                         logic [31:0] mask = 32'h0000_0f00);
    qp_cfg_t c;
    c = base_cfg;
    c.send_psn = psn;
    c.timeout_us = 10'(timeout_us);
    c.reorder_us = 8'(reorder_us);
    c.path_mask = mask;
    c.rqpn = 24'h100 + 24'(q);
    c.rgen = 8'(q + 3);
    c.peer = 10'(q * 5);
    gen_of[q] = gen_of[q] + 1;
    do_cmd(CMD_QP_CREATE, q, gen_of[q], c);
    c.state   = QPS_RTR;
    gen_of[q] = gen_of[q] + 1;
    do_cmd(CMD_QP_MODIFY, q, gen_of[q], c);
    c.state   = QPS_RTS;
    gen_of[q] = gen_of[q] + 1;
    do_cmd(CMD_QP_MODIFY, q, gen_of[q], c);
  endtask

  task automatic close_qp(int q);
    gen_of[q] = gen_of[q] + 1;
    do_cmd(CMD_QP_DESTROY, q, gen_of[q], base_cfg);
  endtask

  // send count single-PSN WRITE packets as one message
  task automatic send_message(int q, int packets);
    logic [23:0] msn;
    msn = m_top[q];
    for (int i = 0; i < packets; i++) begin
      send(q, m_next[q], msn, OP_WRITE, i == packets - 1);
    end
  endtask

  task automatic model_reset();
    for (int q = 0; q < QPS; q++) begin
      m_state[q] = QPS_NONE;
      m_gen[q] = '0;
      m_has_board[q] = 0;
      m_board[q] = '0;
      m_armed[q] = 0;
      m_pend[q] = 0;
      m_refused[q] = '0;
      m_reads[q] = 0;
      m_read_msn[q].delete();
      m_sent_armed[q] = 0;
      m_span_after[q].delete();
      m_una[q] = '0;
      m_next[q] = '0;
      m_top[q] = '0;
      m_head[q] = '0;
      m_credit[q] = '0;
      gen_of[q] = '0;
    end
    boards_used = 0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    cmd.valid = 1'b0;
    sent.valid = 1'b0;
    verdict.valid = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    clear_results();
    for (int i = 0; i < 64; i++) begin
      exp_cnt[i] = 0;
      obs_cnt[i] = 0;
    end
    rst_n = 1'b1;
  endtask

  // SCENARIOS
  task automatic test_messages();
    open_qp(1, 24'd100, 1000);
    send(1, 100, 0, OP_WRITE, 0);
    send(1, 101, 0, OP_WRITE, 0);
    send(1, 102, 0, OP_WRITE, 1);
    send(1, 103, 1, OP_SEND, 1);
    send(1, 104, 2, OP_READ_REQ, 0);
    send(1, 105, 3, OP_WRITE, 0);
    send(1, 106, 3, OP_WRITE, 1);
    send(1, 107, 0, OP_READ_RESP, 0, 0, 1);
    send(1, 108, 4, OP_WRITE_IMM, 1);
    ack(1, 102, 0);
    ack(1, 103, 1);
    other_verdict(1);
    ack(1, 105, 2);
    ack(1, 200, 2);  // beyond next
    ack(1, 99, 2);  // behind una
    ack(1, 98, 2, '0, NACK_NONE, '0, 1, 5'd9);  // behind una with a congestion echo
    ack(1, 105, 3);
    ack(1, 109, 3, '0, NACK_NONE, '0, 1, 5'd7);
    ack(1, 109, 3, '0, NACK_NONE, '0, 0, '0, 9);  // other generation
    checkpoint("messages and cumulative ACKs");
  endtask

  task automatic test_sack();
    logic [255:0] s;
    gap_resends = 0;
    open_qp(2, 24'd5000, 1000, 3);
    for (int m = 0; m < 4; m++) send_message(2, 5);
    // 5000 and 5001 missing, 5002..5004 received: SACKs alone resend nothing
    s = '0;
    s[2] = 1;
    s[3] = 1;
    s[4] = 1;
    ack(2, 5000, 0, s);
    s[5] = 1;
    s[6] = 1;
    s[9] = 1;
    ack(2, 5000, 0, s);
    if (gap_resends != 0) fail("a SACK without a gap NACK declared a PSN lost");
    // the responder names 5000, then names it again: one resend
    ack(2, 5000, 0, s, NACK_GAP, 24'd5000);
    ack(2, 5000, 0, s, NACK_GAP, 24'd5000);
    // 5000 arrived; the next hole 5001 is named, and a NACK of a SACKed PSN is ignored
    s = '0;
    s[1] = 1;
    s[2] = 1;
    s[3] = 1;
    ack(2, 5001, 0, s, NACK_GAP, 24'd5001);
    ack(2, 5001, 0, s, NACK_GAP, 24'd5003);
    // 5001 in; holes 5007 and 5008, named in turn, and one past next is ignored
    s = '0;
    s[3] = 1;
    s[4] = 1;
    s[7] = 1;
    s[12] = 1;
    ack(2, 5002, 0, s, NACK_GAP, 24'd5007);
    ack(2, 5002, 0, s, NACK_GAP, 24'd5008);
    ack(2, 5002, 0, s, NACK_GAP, 24'd5020);
    // a NACK behind the cursor resends nothing, only a timeout would
    ack(2, 5002, 0, s, NACK_GAP, 24'd5007);
    if (gap_resends != 4) fail($sformatf("%0d gap NACK resends, 4 expected", gap_resends));
    ack(2, 5010, 1);
    ack(2, 5020, 4);
    checkpoint("gap NACK loss decision");
    if (m_has_board[2]) fail("scoreboard kept after the window emptied");
  endtask

  task automatic test_pool();
    logic [255:0] s;
    for (int q = 3; q < 3 + BOARDS + 1; q++) begin
      open_qp(q, 24'(q * 1000), 1000, 4);
      for (int i = 0; i < 12; i++) send(q, m_next[q], 0, OP_WRITE, i == 11);
    end
    s = '0;
    s[2] = 1;
    for (int q = 3; q < 3 + BOARDS + 1; q++) ack(q, 24'(q * 1000), 0, s);
    if (boards_used != BOARDS) fail("pool model out of step");
    // second SACK: boards merge, the QP without a board sees this one only
    s = '0;
    s[6] = 1;
    for (int q = 3; q < 3 + BOARDS + 1; q++) ack(q, 24'(q * 1000), 0, s);
    checkpoint("scoreboard pool exhaustion");
    // finish them; boards return to the pool
    for (int q = 3; q < 3 + BOARDS + 1; q++) ack(q, m_next[q], 1);
    checkpoint("scoreboard release");
    if (boards_used != 0) fail("boards not released in the model");
    for (int q = 3; q < 3 + BOARDS + 1; q++) close_qp(q);
    // a new SACK after release must find a board again
    open_qp(3, 24'd77, 1000, 2);
    for (int i = 0; i < 8; i++) send(3, m_next[3], 0, OP_WRITE, i == 7);
    s = '0;
    s[4] = 1;
    ack(3, 77, 0, s);
    ack(3, 85, 1);
    checkpoint("scoreboard reuse");
    close_qp(3);
  endtask

  task automatic test_wrap();
    logic [255:0] s;
    open_qp(8, 24'hFFFFFA, 1000, 2);
    send_message(8, 4);
    send_message(8, 4);
    send_message(8, 4);
    s = '0;
    s[3] = 1;
    s[8] = 1;
    s[9] = 1;
    ack(8, 24'hFFFFFC, 0, s);  // holes at ...FE, ...FF, 0, 1, 2 and 3
    ack(8, 24'hFFFFFC, 0, s, NACK_GAP, 24'hFFFFFC);
    ack(8, 24'hFFFFFD, 0, s, NACK_GAP, 24'h000001);  // ahead of the oldest hole, still resent once
    ack(8, 24'h000002, 1, s, NACK_GAP, 24'h000002);
    ack(8, 24'h000002, 1, s, NACK_GAP, 24'hFFFFFE);  // behind una
    ack(8, 24'h000006, 2);
    checkpoint("PSN wraparound");
    close_qp(8);
  endtask

  task automatic test_timeouts();
    timing_check = 1;
    open_qp(9, 24'd300, 2);
    send_message(9, 2);
    send_message(9, 1);
    // four timeouts back the timer off to 32 us
    while (m_retries[9] < 4) @(posedge clk);
    // progress resets the timeout, and the far deadline must move earlier
    ack(9, 301, 0);
    while (m_retries[9] < 1) @(posedge clk);
    checkpoint("timer re-linked earlier");
    // progress again: the deadline moves later
    idle(US);
    ack(9, 302, 0);
    // the retry limit: eight timeouts without progress
    while (m_state[9] == QPS_RTS) @(posedge clk);
    checkpoint("retry limit");
    timing_check = 0;
  endtask

  // A timeout resends only the PSNs that were outstanding when the timer
  // last started, and leaves later ones to the next expiry.
  task automatic test_timeout_age();
    logic [255:0] s;
    rtq_item_t first[$];
    timing_check = 1;
    open_qp(10, 24'd5000, 20, 8);
    send_message(10, 4);
    // progress to 5002 restarts the timer with 5002 and 5003 outstanding
    ack(10, 24'd5002, 0);
    // The ACK must reach the window ahead of the next packets, as the model
    // takes it, and the ACK queue holds it a cycle longer than a sent packet.
    idle(4);
    send_message(10, 3);
    s = '0;
    s[1] = 1'b1;  // 5003
    s[3] = 1'b1;  // 5005
    ack(10, 24'd5002, 0, s);
    while (m_retries[10] < 1) @(posedge clk);
    quiet(60);
    first = obs_rtq;
    if (first.size() != 1 || first[0].psn != 24'd5002 || !first[0].timeout) begin
      fail($sformatf("first expiry queued %0d resends, only PSN 5002 expected", first.size()));
    end
    // the second expiry counts every PSN sent before the first one
    while (m_retries[10] < 2) @(posedge clk);
    checkpoint("timeout resends only PSNs older than the timer");
    timing_check = 0;
    close_qp(10);
  endtask

  // Idle timer RAM ports point at address 0, so the entry of QP 0 is armed,
  // moved both ways and expired next to another QP.
  task automatic test_qp_zero();
    timing_check = 1;
    open_qp(0, 24'd800, 2);
    open_qp(6, 24'd900, 2);
    send_message(0, 2);
    send_message(6, 1);
    send_message(0, 1);
    while (m_retries[0] < 2) @(posedge clk);
    ack(0, 801, 0);
    while (m_retries[0] < 1) @(posedge clk);
    idle(US);
    ack(0, 802, 1);
    ack(6, 901, 1);
    idle(3 * US);
    ack(0, 803, 2);
    idle(40 * US);
    checkpoint("timer of QP 0");
    close_qp(0);
    close_qp(6);

    // QP 0 armed behind QP 6 in one slot, then moved before it expires.
    // Eight phases against the microsecond put both arms in one slot at least once.
    open_qp(0, 24'd1200, 4);
    open_qp(6, 24'd1300, 4);
    for (int phase = 0; phase < US; phase++) begin
      idle(phase);
      send_message(6, 1);
      send_message(0, 2);
      idle(US);
      ack(0, 24'(m_una[0] + 24'd1), m_top[0]);
      while (m_retries[6] < 1) @(posedge clk);
      ack(6, m_next[6], m_top[6]);
      ack(0, m_next[0], m_top[0]);
    end
    checkpoint("QP 0 moved out of a shared slot");
    timing_check = 0;
    close_qp(0);
    close_qp(6);
  endtask

  task automatic test_credit();
    timing_check = 1;
    open_qp(10, 24'd40, 3);
    for (int m = 0; m < 8; m++) send_message(10, 1);
    ack(10, 48, 0);  // every PSN acknowledged, credit still at zero
    while (exp_ctl.size() < 2) @(posedge clk);
    ack(10, 48, 8);
    idle(10 * US);
    checkpoint("credit recovery");
    timing_check = 0;
    close_qp(10);
  endtask

  task automatic test_race();
    logic [255:0] s;
    timing_check = 1;
    open_qp(11, 24'd900, 6, 3);
    send_message(11, 10);
    // the SACK that names 900 as lost is lost; the timeout resends everything
    while (m_retries[11] < 1) @(posedge clk);
    quiet(20);
    s = '0;
    s[4] = 1;
    s[5] = 1;
    s[9] = 1;
    ack(11, 900, 0, s);  // the late SACK queues nothing again
    ack(11, 900, 0, s, NACK_GAP, 24'd900);
    quiet(20);
    foreach (rtq_seen[k]) begin
      if (rtq_seen[k] > 1) fail($sformatf("PSN %06h queued %0d times", k[23:0], rtq_seen[k]));
    end
    ack(11, 910, 1);
    checkpoint("lost NACK racing the timeout");
    timing_check = 0;
    close_qp(11);
  endtask

  task automatic test_nacks();
    timing_check = 1;
    open_qp(12, 24'd60, 3);
    send_message(12, 3);
    send_message(12, 3);
    ack(12, 61, 0, '0, NACK_RNR, 24'd62);
    while (m_refused_due(12) != '0) @(posedge clk);
    if (m_retries[12] != 0) fail("RNR resend counted as a retry");
    ack(12, 66, 2);
    checkpoint("receiver not ready");
    open_qp(13, 24'd70, 1000);
    send_message(13, 2);
    send_message(13, 2);
    send_message(13, 2);
    ack(13, 72, 0, '0, NACK_PROT, 24'd73);
    ack(13, 76, 1);  // ignored after the error
    checkpoint("fatal NACK");
    open_qp(14, 24'd10, 1000);
    send_message(14, 1);
    send_message(14, 2);
    ack(14, 10, 0, '0, NACK_INVALID, 24'd12, 1, 5'd3);
    checkpoint("fatal NACK on the first message");
    gen_of[14] = m_gen[14];
    do_cmd(CMD_QP_ERROR, 14, m_gen[14], base_cfg);
    close_qp(12);
    close_qp(13);
    close_qp(14);
    timing_check = 0;
  endtask

  task automatic test_burst();
    logic [255:0] s;
    bp = 1;
    hold_lag = 10;
    for (int q = 0; q < 4; q++) begin
      open_qp(q, 24'(q * 3000 + 7), 1000, 2);
      for (int i = 0; i < 40; i++) send(q, m_next[q], 24'(i / 4), OP_WRITE, (i % 4) == 3);
    end
    // ACK verdicts back to back, interleaved over QPs, with the hold honoured
    for (int round = 0; round < 10; round++) begin
      for (int q = 0; q < 4; q++) begin
        s = '0;
        for (int i = 1; i < 40; i++) s[i] = ($urandom_range(0, 2) != 0);
        ack(q, m_una[q] + 24'($urandom_range(0, 2)), 24'(round), s);
        if ($urandom_range(0, 3) == 0) other_verdict(q);
      end
    end
    for (int q = 0; q < 4; q++) ack(q, m_next[q], 10);
    // One QP takes an ACK every third cycle, so a run of them fills the queue.
    // Every other ACK carries a congestion echo, which keeps the plain ones
    // from merging in the queue.
    for (int i = 0; i < 64; i++) send(0, m_next[0], '0, OP_READ_RESP, 0, 0, 1);
    for (int i = 0; i < 64; i++) begin
      ack(0, m_una[0] + 24'd1, 24'(11 + i / 8), '0, NACK_NONE, '0, i % 2, 5'd3);
    end
    checkpoint("ACK burst with backpressure");
    if (!hold_seen) fail("the ACK burst never raised hold");
    bp = 0;
    hold_lag = 0;
    for (int q = 0; q < 4; q++) close_qp(q);
  endtask

  // closed loop: a lossy receiver answers with cumulative ACKs and SACKs
  task automatic test_loop();
    int q;
    int msgs;
    int lost;
    int rounds;
    logic [23:0] first;
    logic [23:0] cum;
    logic [255:0] s;
    bit got[logic [23:0]];
    logic [23:0] msn_of[logic [23:0]];
    bit last_of[logic [23:0]];
    rtq_item_t todo[$];
    logic [23:0] hole;  // oldest hole the receiver holds
    int hole_round;  // round at which it was first overtaken
    bit hole_nacked;
    bit holding;
    q = 15;
    bp = 1;
    gap_resends = 0;
    holding = 0;
    hole_nacked = 0;
    hole = '0;
    hole_round = 0;
    first = 24'hFFFF80;
    open_qp(q, first, 50, 3);
    cum = first;
    msgs = 0;
    lost = 0;
    rounds = 0;
    while (msgs < 60 || m_una[q] != m_next[q]) begin
      rounds++;
      if (rounds > 600) begin
        fail($sformatf(
             "closed loop did not drain: una %06h next %06h cum %06h msgs %0d head %0d top %0d credit %0d retries %0d armed %0d",
             m_una[q],
             m_next[q],
             cum,
             msgs,
             m_head[q],
             m_top[q],
             m_credit[q],
             m_retries[q],
             m_armed[q]
             ));
        break;
      end

      // new message when the window and the credit allow
      if (msgs < 60 && (m_next[q] - m_una[q]) < 200 && (m_top[q] - m_credit[q]) < 8 &&
          (m_top[q] - m_head[q]) < 8) begin
        int packets;
        logic [23:0] msn;
        packets = $urandom_range(1, 4);
        msn = m_top[q];
        for (int i = 0; i < packets; i++) begin
          msn_of[m_next[q]]  = msn;
          last_of[m_next[q]] = (i == packets - 1);
          if ($urandom_range(0, 9) != 0) got[m_next[q]] = 1;
          else lost++;
          send(q, m_next[q], msn, OP_WRITE, i == packets - 1);
        end
        msgs++;
      end else if (msgs >= 60) begin
        // only the timer can find a lost tail
        longint start;
        start = cycle;
        while (obs_rtq.size() == 0 && cycle - start < 4000) @(posedge clk);
      end
      quiet(12);
      compare("closed loop");
      todo = obs_rtq;
      clear_results();

      // resends reach the receiver
      foreach (todo[i]) begin
        send(q, todo[i].psn, msn_of[todo[i].psn], OP_WRITE, last_of[todo[i].psn], 1);
        if (msgs >= 60 || $urandom_range(0, 9) != 0) got[todo[i].psn] = 1;
      end

      // receiver state, and an ACK that may be lost; a hole older than two
      // rounds is named once by a gap NACK, as the responder's loss decision would
      while (got.exists(cum)) cum++;
      s = '0;
      for (int i = 1; i < 256; i++) s[i] = got.exists(cum + 24'(i));
      if (s == '0) begin
        holding = 0;
      end else if (!holding || hole != cum) begin
        holding = 1;
        hole = cum;
        hole_round = rounds;
        hole_nacked = 0;
      end
      if (msgs >= 60 || $urandom_range(0, 4) != 0) begin
        logic [23:0] retired;
        retired = 0;
        for (logic [23:0] p = first; p != cum; p++) begin
          if (last_of[p]) retired++;
        end
        if (holding && !hole_nacked && rounds - hole_round >= 2) begin
          hole_nacked = 1;
          ack(q, cum, retired, s, NACK_GAP, cum);
        end else begin
          ack(q, cum, retired, s);
        end
      end
      quiet(12);
    end
    compare("closed loop");
    clear_results();
    if (m_head[q] != 24'(msgs)) begin
      fail($sformatf("closed loop acknowledged %0d of %0d messages", m_head[q], msgs));
    end
    $display("%0t: closed loop, %0d messages, %0d packets lost, %0d resent on gap NACKs", $time, msgs, lost,
             gap_resends);
    if (gap_resends == 0) fail("closed loop repaired nothing on a gap NACK");
    bp = 0;
    close_qp(q);
  endtask

  task automatic test_reset();
    // traffic, then a reset in the middle of it
    open_qp(5, 24'd1, 2);
    for (int i = 0; i < 6; i++) send(5, m_next[5], 0, OP_WRITE, i == 5);
    idle(3 * US);
    ack(5, 3, 0, 256'h30);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    model_reset();
    clear_results();
    for (int i = 0; i < 64; i++) begin
      exp_cnt[i] = 0;
      obs_cnt[i] = 0;
    end
    rst_n = 1'b1;
    // first cycle after reset: a sent event and a command wait for the sweep
    sent.valid = 1'b1;
    sent.data = '{
        qpn: 12'd5,
        gen: 8'd3,
        psn: 24'd7,
        msn: 24'd0,
        opcode: OP_WRITE,
        last: 1'b1,
        resend: 1'b0,
        read_resp: 1'b0,
        cnt_idx: '0
    };
    cmd.valid = 1'b1;
    cmd.cmd = '0;
    cmd.cmd.op = CMD_NOP;
    #1;
    if (sent.ready || cmd.ready) fail("transfer accepted in the first cycle after reset");
    while (!(sent.ready || cmd.ready)) begin
      if (!verdict.hold) fail("verdict hold low during the sweep");
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    cmd.valid = 1'b0;
    #1;
    while (!sent.ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    sent.valid = 1'b0;
    checkpoint("reset in mid-traffic");
    // the unit works again from a clean state
    open_qp(5, 24'd1, 1000);
    send_message(5, 3);
    ack(5, 2, 0, 256'h2);
    ack(5, 4, 1);
    checkpoint("after reset");
  endtask

  // every refused PSN is kept and resent at the next expiry, without a retry
  task automatic test_refused();
    logic [255:0] s;
    timing_check = 1;
    open_qp(7, 24'd400, 20, 2);
    for (int m = 0; m < 4; m++) send_message(7, 3);
    // 400 to 411 sent; 401 refused, 403 received
    s = '0;
    s[3] = 1;
    ack(7, 400, 0, s, NACK_RNR, 24'd401);
    s[6] = 1;
    ack(7, 400, 0, s, NACK_RESOURCE, 24'd404);
    s[7] = 1;
    s[9] = 1;
    ack(7, 400, 0, s, NACK_RESOURCE, 24'd408);
    // 405 is refused and then received, so it is forgotten
    ack(7, 400, 0, s, NACK_RNR, 24'd405);
    s[5] = 1;
    ack(7, 400, 0, s);
    if (m_refused_due(7) == '0) fail("model kept no refused PSN");
    while (m_refused_due(7) != '0) @(posedge clk);
    if (m_retries[7] != 0) fail("refused resend counted as a retry");
    checkpoint("refused PSNs resent at the expiry");
    // the next expiry is a timeout of the holes left
    while (m_retries[7] < 1) @(posedge clk);
    ack(7, 412, 4);
    checkpoint("timeout after the refused resend");
    close_qp(7);
    timing_check = 0;
  endtask

  // a refused PSN at the cumulative point, refused again on its resend
  task automatic test_refused_again();
    timing_check = 1;
    // with a gap of 1 the SACK of 901 makes 900 a hole, but a refused one,
    // so the loss decision resends nothing and leaves the timer alone
    open_qp(7, 24'd900, 6, 1);
    send_message(7, 2);
    for (int round = 0; round < 3; round++) begin
      idle(2 * US);
      ack(7, 900, 0, 256'h2, NACK_RNR, 24'd900);
      while (m_refused_due(7) != '0) @(posedge clk);
      quiet(12);
    end
    if (m_retries[7] != 0) fail("repeated refusals counted as retries");
    ack(7, 902, 1);
    checkpoint("repeated refusal");
    close_qp(7);
    timing_check = 0;
  endtask

  // an acknowledged Read keeps the timer armed until it retires
  task automatic test_read_wait();
    longint start;
    longint total;
    timing_check = 1;
    open_qp(4, 24'd70, 4);
    send(4, 70, 0, OP_READ_REQ, 0);
    send_message(4, 2);
    ack(4, 73, 2);
    if (m_reads[4] != 1) fail("model does not count the acknowledged Read");
    // two ACK_REQs, then an answer resets the count
    while (m_retries[4] < 2) @(posedge clk);
    ack(4, 73, 2);
    if (m_retries[4] != 0) fail("answer did not reset the model's retry count");
    // the Read retires: the timer stops, and a stale retirement is ignored
    retire(4, OP_READ_REQ, int'(m_gen[4]) + 1);
    retire(4, OP_WRITE);
    retire(4);
    if (m_armed[4]) fail("timer still armed in the model after the Read retired");
    idle(40 * US);
    checkpoint("Read wait ends at retirement");

    // a responder that never answers: seven ACK_REQs, then ERROR
    send(4, 73, 2, OP_READ_REQ, 0);
    ack(4, 74, 2);
    start = cycle;
    while (m_state[4] == QPS_RTS) @(posedge clk);
    total = 0;
    for (int k = 0; k < 8; k++) total += longint'((4 << k) > 1000 ? 1000 : (4 << k));
    if (cycle - start < (total - 8) * US || cycle - start > total * US + 8 * SLACK) begin
      fail($sformatf("Read wait reached ERROR after %0d cycles, %0d us expected", cycle - start,
                     total));
    end
    checkpoint("Read wait to the retry limit");
    close_qp(4);
    timing_check = 0;
  endtask

  // credit wait without an answer reaches the retry limit too
  task automatic test_credit_limit();
    timing_check = 1;
    open_qp(10, 24'd500, 4);
    for (int m = 0; m < 8; m++) send_message(10, 1);
    ack(10, 508, 0);
    while (m_state[10] == QPS_RTS) @(posedge clk);
    begin
      tx_pkt_t mine[$];
      mine = exp_ctl.find(x) with (x.th.dqpn == m_rqpn[10]);
      if (mine.size() != 7) fail($sformatf("%0d ACK_REQs before ERROR, 7 expected", mine.size()));
    end
    checkpoint("credit wait to the retry limit");
    close_qp(10);
    timing_check = 0;
  endtask

  // an ACK that declares the lowest PSN lost, offered around its expiry
  int race_offers;  // expiry and ACK of one QP offered in one cycle
  bit race_offer_now;

  always @(posedge clk) begin
    race_offer_now <= 1'b0;
    if (rst_n && dut.u_win.exp_valid && dut.u_win.ack_valid &&
        dut.u_win.exp_data.qpn == dut.u_win.ack_data.qpn) begin
      race_offers <= race_offers + 1;
      race_offer_now <= 1'b1;
    end
  end

  task automatic test_race_sweep();
    logic [255:0] s;
    logic [23:0] base;
    int by_timeout;
    int by_loss;
    int offers_before;
    int timeouts_before;
    int nacks_before;
    rtq_item_t seen[$];
    race_offers = 0;
    by_timeout = 0;
    by_loss = 0;
    for (int phase = -14; phase <= 14; phase++) begin
      base = 24'(3000 + (phase + 14) * 16);
      open_qp(11, base, 4, 3);
      send_message(11, 6);
      model_off = 1;
      s = '0;
      for (int i = 1; i < 6; i++) s[i] = 1;
      offers_before = race_offers;
      timeouts_before = obs_cnt[CNT_TIMEOUTS];
      nacks_before = obs_cnt[CNT_RETX_NACK];
      while (cycle < m_arm_cycle[11] + longint'(4 * US + phase)) @(posedge clk);
      ack(11, base, 0, s, NACK_GAP, base);
      idle(12);
      // the QP goes before a second expiry can fall due
      model_off = 0;
      close_qp(11);
      quiet(20);
      seen = obs_rtq.find(x) with (x.qpn == 12'd11 && x.psn == base);
      if (seen.size() != 1) begin
        fail($sformatf("phase %0d: PSN %06h resent %0d times", phase, base, seen.size()));
      end else if (seen[0].timeout) begin
        by_timeout++;
        if (obs_cnt[CNT_TIMEOUTS] - timeouts_before != 1 || obs_cnt[CNT_RETX_NACK] != nacks_before) begin
          fail($sformatf("phase %0d: timeout resend with wrong counts", phase));
        end
      end else begin
        by_loss++;
        if (obs_cnt[CNT_TIMEOUTS] != timeouts_before || obs_cnt[CNT_RETX_NACK] - nacks_before != 1) begin
          fail($sformatf("phase %0d: loss resend with wrong counts", phase));
        end
        if (race_offers != offers_before) fail($sformatf("phase %0d: ACK taken before a same-cycle expiry", phase));
      end
      for (int i = 0; i < 64; i++) exp_cnt[i] = obs_cnt[i];
      clear_results();
    end
    $display("%0t: race sweep, %0d by timeout, %0d by loss, %0d same-cycle offers", $time, by_timeout,
             by_loss, race_offers);
    if (by_timeout == 0 || by_loss == 0 || race_offers == 0) begin
      fail("race sweep missed an order");
    end
  endtask

  // one QP at one packet every 8 cycles with an ACK for every packet, each ACK
  // offered ack_delay cycles after its packet was taken
  task automatic test_rate(int ack_delay, int packets);
    int sent_wait_max;
    int ack_depth_max;
    bit done;
    longint first_cycle;
    longint ack_due[$];
    logic [23:0] ack_psn[$];
    open_qp(13, 24'h10, 1000, 3);
    sent_wait_max = 0;
    ack_depth_max = 0;
    done = 0;
    while (cycle % 8 != 7) @(posedge clk);
    first_cycle = cycle;
    fork
      begin
        for (int i = 0; i < packets; i++) begin
          longint start;
          sent_t t;
          while (cycle % 8 != 0) @(posedge clk);
          t = '0;
          t.qpn = 12'd13;
          t.gen = m_gen[13];
          t.psn = m_next[13];
          t.msn = m_top[13];
          t.opcode = OP_WRITE;
          t.last = 1'b1;
          @(negedge clk);
          start = cycle;
          sent.valid = 1'b1;
          sent.data  = t;
          #1;
          while (!sent.ready) begin
            @(negedge clk);
            #1;
          end
          // cycles offered before the one in which it is taken
          if (int'(cycle - start) > sent_wait_max) sent_wait_max = int'(cycle - start);
          @(posedge clk);
          m_sent(t);
          ack_due.push_back(cycle + longint'(ack_delay) - 1);
          ack_psn.push_back(m_next[13]);
          @(negedge clk);
          sent.valid = 1'b0;
        end
        while (ack_due.size() != 0) @(posedge clk);
        done = 1;
      end
      // ACKs credit every message sent so far
      begin
        while (!done) begin
          if (ack_due.size() != 0 && cycle >= ack_due[0]) begin
            void'(ack_due.pop_front());
            ack(13, ack_psn.pop_front(), m_top[13]);
          end else begin
            @(posedge clk);
          end
        end
      end
      begin
        while (!done) begin
          @(posedge clk);
          if (int'(dut.ack_count) > ack_depth_max) ack_depth_max = int'(dut.ack_count);
        end
      end
    join
    $display("%0t: rate test, ACK %0d cycles after its packet, sent wait at most %0d cycles, ACK queue at most %0d",
             $time, ack_delay, sent_wait_max, ack_depth_max);
    if (cycle - first_cycle > longint'(8 * packets + 16)) begin
      fail($sformatf("%0d packets took %0d cycles, slower than one every 8", packets, cycle - first_cycle));
    end
    if (sent_wait_max > 3) fail($sformatf("sent packet waited %0d cycles", sent_wait_max));
    if (ack_depth_max > 2) fail($sformatf("ACK queue grew to %0d", ack_depth_max));
    checkpoint("one QP at the specified rate");
    close_qp(13);
  endtask

  // Read retirements back to back on every QP, faster than the window takes
  // them, with the scheduler side held for a while. Every retirement must
  // reach the scheduler in order and every Read must stop its timer.
  int retire_held;  // cycles a retirement waited for room on this side only
  retire_t sched_seen[$];

  always @(posedge clk) begin
    if (rst_n && tx_retire.valid && !tx_retire.ready && sched_retire.ready) begin
      retire_held <= retire_held + 1;
    end
    if (rst_n && sched_retire.valid && sched_retire.ready) sched_seen.push_back(sched_retire.data);
  end

  task automatic test_retire_burst();
    retire_t list[$];
    retire_t one;
    for (int q = 0; q < QPS; q++) begin
      open_qp(q, 24'(q * 1000 + 5), 200);
      for (int n = 0; n < 4; n++) send(q, m_next[q], 24'(n), OP_READ_REQ, 0);
      ack(q, m_next[q], 4);
      if (m_reads[q] != 4) fail($sformatf("model counts %0d acknowledged Reads on QP %0d", m_reads[q], q));
    end
    checkpoint("Reads acknowledged on every QP");

    // The Reads of one QP follow one another, so the window takes them only
    // every third cycle and the queue fills. Other retirements ride along.
    for (int q = 0; q < QPS; q++) begin
      for (int n = 0; n < 4; n++) begin
        one = '0;
        one.qpn = 12'(q);
        one.gen = m_gen[q];
        one.msn = 24'(n);
        one.opcode = OP_READ_REQ;
        list.push_back(one);
      end
      if (q % 3 == 0) begin
        one.opcode = OP_WRITE;
        one.msn = 24'(9);
        list.push_back(one);
      end
    end

    retire_held = 0;
    sched_seen.delete();
    fork
      begin
        idle(40);
        sched_hold = 1;
        idle(16);
        sched_hold = 0;
    loss_stop = 0;
      end
      begin
        foreach (list[i]) begin
          @(negedge clk);
          tx_retire.valid = 1'b1;
          tx_retire.data  = list[i];
          #1;
          while (!tx_retire.ready) begin
            @(negedge clk);
            #1;
          end
          @(posedge clk);
          if (list[i].opcode == OP_READ_REQ) m_retire(int'(list[i].qpn), list[i].gen);
        end
        @(negedge clk);
        tx_retire.valid = 1'b0;
      end
    join
    idle(20);
    if (sched_seen.size() != list.size()) begin
      fail($sformatf("%0d retirements offered, %0d reached the scheduler", list.size(), sched_seen.size()));
    end else begin
      foreach (list[i]) begin
        if (sched_seen[i] != list[i]) fail($sformatf("retirement %0d reached the scheduler changed", i));
      end
    end
    if (retire_held == 0) fail("no retirement waited for room in the Read queue");
    for (int q = 0; q < QPS; q++) begin
      if (m_armed[q]) fail($sformatf("model keeps the timer of QP %0d armed", q));
    end
    // a lost retirement would leave its timer armed and send an ACK_REQ
    idle(240 * US);
    checkpoint("Read retirements back to back");
    $display("%0t: retirement burst, %0d cycles of waiting for room", $time, retire_held);
    for (int q = 0; q < QPS; q++) close_qp(q);
  endtask

  // expiries of twelve QPs in one wheel slot beside a run of ACKs of another
  // QP. An ACK that could be taken may see at most one expiry taken ahead of
  // it, while its own QP is not in the pipeline.
  int exp_ahead;  // expiries taken since the last ACK, while one waited
  int exp_ahead_max;
  int both_cycles;

  always @(posedge clk) begin
    if (rst_n && dut.ack_valid && dut.ack_ready) begin
      exp_ahead <= 0;
    end else if (rst_n && dut.ack_valid && !dut.u_win.busy_ack && dut.exp_valid && dut.exp_ready) begin
      exp_ahead <= exp_ahead + 1;
      if (exp_ahead + 1 > exp_ahead_max) exp_ahead_max <= exp_ahead + 1;
    end
    if (rst_n && dut.ack_valid && dut.exp_valid) both_cycles <= both_cycles + 1;
  end

  task automatic test_mass_expiry();
    int timeouts_before;
    // a long microsecond puts every deadline of the run into one or two slots
    cfg.us_cycles = 10'(64);
    open_qp(13, 24'h2000, 1000, 3);
    for (int i = 0; i < 32; i++) send(13, m_next[13], 24'(i / 8), OP_WRITE, (i % 8) == 7);
    for (int q = 0; q < 12; q++) open_qp(q, 24'(q * 100 + 40), 4);
    for (int q = 0; q < 12; q++) send_message(q, 1);
    exp_ahead = 0;
    exp_ahead_max = 0;
    both_cycles = 0;
    timeouts_before = obs_cnt[CNT_TIMEOUTS];
    while (!dut.exp_valid) @(posedge clk);
    for (int i = 0; i < 32; i++) ack(13, m_una[13] + 24'd1, 24'(i / 8));
    checkpoint("expiries beside an ACK run");
    if (obs_cnt[CNT_TIMEOUTS] - timeouts_before != 12) begin
      fail($sformatf("%0d timeouts counted, 12 expected", obs_cnt[CNT_TIMEOUTS] - timeouts_before));
    end
    for (int q = 0; q < 12; q++) close_qp(q);
    close_qp(13);
    cfg.us_cycles = 10'(US);
    $display("%0t: mass expiry, at most %0d expiries taken ahead of a waiting ACK, %0d cycles with both offered",
             $time, exp_ahead_max, both_cycles);
    if (both_cycles < 4) fail("the ACK run did not meet the expiries");
    if (exp_ahead_max > 1) fail($sformatf("%0d expiries were taken ahead of a waiting ACK", exp_ahead_max));
  endtask

  // SENT RUNS
  // Harmless commands on QPs 13 to 15, which do not exist, take the window in
  // every cycle, so sent packets wait and merge. A reference queue built from
  // the merge rule predicts the runs, and the model takes each run packet by
  // packet as the window takes it.
  bit hold_window = 0;
  int hold_turn = 0;
  sent_run_t ref_runs[$];
  int links_seen[QPS];
  int runs_seen[QPS];

  always @(negedge clk) begin
    if (hold_window) begin
      cmd_t k;
      k = '0;
      k.op = CMD_QP_ATTR;
      k.qpn = 12'(13 + hold_turn % 3);
      k.cfg = base_cfg;
      cmd.valid = 1'b1;
      cmd.cmd = k;
      hold_turn++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.u_win.link_push) links_seen[dut.u_win.link_data.qpn]++;
    if (rst_n && dut.u_win.take_sent) runs_seen[dut.u_win.sent_data.qpn]++;
  end

  task automatic hold_on();
    while (dut.u_sent_q.count != 0) @(posedge clk);
    idle(4);
    runs_taken.delete();
    ref_runs.delete();
    for (int q = 0; q < QPS; q++) begin
      links_seen[q] = 0;
      runs_seen[q]  = 0;
    end
    hold_window = 1;
    idle(2);
  endtask

  // The head of the queue is the oldest run not yet taken, and it is never
  // merged into.
  function automatic void ref_sent(sent_t t);
    int e;
    if (t.resend) return;
    e = -1;
    foreach (ref_runs[i]) begin
      if (ref_runs[i].qpn == t.qpn) e = i;
    end
    if (e >= 0 && e != runs_taken.size() && ref_runs[e].gen == t.gen && ref_runs[e].count < 8 &&
        t.psn == 24'(ref_runs[e].psn + 24'(ref_runs[e].count)) &&
        ((ref_runs[e].read_resp && t.read_resp) ||
         (ref_runs[e].last && !ref_runs[e].read_resp && t.last && !t.read_resp &&
          t.opcode != OP_READ_REQ && t.msn == 24'(ref_runs[e].msn + 24'(ref_runs[e].count))))) begin
      ref_runs[e].count++;
    end else begin
      sent_run_t r;
      r = '0;
      r.qpn = t.qpn;
      r.gen = t.gen;
      r.psn = t.psn;
      r.msn = t.msn;
      r.opcode = t.opcode;
      r.last = t.last;
      r.read_resp = t.read_resp;
      r.count = 1;
      ref_runs.push_back(r);
    end
  endfunction

  // a packet sent while the window is held
  task automatic send_held(int q, logic [23:0] psn, logic [23:0] msn, opcode_e opcode, bit last,
                           bit resend = 0, bit read_resp = 0);
    sent_t t;
    t = '0;
    t.qpn = 12'(q);
    t.gen = m_gen[q];
    t.psn = psn;
    t.msn = msn;
    t.opcode = opcode;
    t.last = last;
    t.resend = resend;
    t.read_resp = read_resp;
    ref_sent(t);
    send(q, psn, msn, opcode, last, resend, read_resp);
  endtask

  // one-packet message at the QP's next PSN and MSN
  task automatic send_one(int q, opcode_e opcode = OP_WRITE);
    send_held(q, m_next[q], m_top[q], opcode, 1);
  endtask

  function automatic string run_text(sent_run_t r);
    return $sformatf("qp %0d gen %0d psn %06h msn %0d count %0d%s", r.qpn, r.gen, r.psn, r.msn,
                     r.count, r.read_resp ? " read responses" : "");
  endfunction

  // window record and open message slots against the model
  function automatic void check_window(string name, int q);
    window_t  w;
    msg_row_t row;
    w   = dut.u_win.u_window.g_flops.mem[q];
    row = dut.u_win.u_msgs.g_flops.mem[q];
    if (w.next != m_next[q] || w.una != m_una[q] || w.top != m_top[q] || w.head != m_head[q]) begin
      fail($sformatf("%s: QP %0d una %06h next %06h head %0d top %0d, model %06h %06h %0d %0d",
                     name, q, w.una, w.next, w.head, w.top, m_una[q], m_next[q], m_head[q],
                     m_top[q]));
    end
    if (w.armed != m_armed[q] || (w.armed && int'(w.mark) != m_mark[q])) begin
      fail($sformatf("%s: QP %0d timer armed %0d mark %0d, model %0d %0d", name, q, w.armed,
                     w.mark, m_armed[q], m_mark[q]));
    end
    for (logic [23:0] m = m_head[q]; m != m_top[q]; m = 24'(m + 24'd1)) begin
      int i;
      i = int'(m[2:0]);
      if (row[i].known != m_known[q][i] || row[i].read != m_read[q][i] ||
          (row[i].known && row[i].last != m_last[q][i])) begin
        fail($sformatf("%s: QP %0d message %0d known %0d read %0d last %06h, model %0d %0d %06h",
                       name, q, m, row[i].known, row[i].read, row[i].last, m_known[q][i],
                       m_read[q][i], m_last[q][i]));
      end
    end
  endfunction

  // release the window, then the runs taken must be those predicted
  task automatic release_runs(string name, int first_qp, int last_qp);
    hold_window = 0;
    @(negedge clk);
    #1;
    cmd.valid = 1'b0;
    while (dut.u_sent_q.count != 0) @(posedge clk);
    idle(6);
    if (runs_taken.size() != ref_runs.size()) begin
      fail($sformatf("%s: %0d runs predicted, %0d taken", name, ref_runs.size(),
                     runs_taken.size()));
      foreach (ref_runs[i]) $display("  predicted %s", run_text(ref_runs[i]));
      foreach (runs_taken[i]) $display("  taken     %s", run_text(runs_taken[i]));
    end else begin
      foreach (ref_runs[i]) begin
        if (ref_runs[i] != runs_taken[i]) begin
          fail($sformatf("%s: run %0d predicted %s, taken %s", name, i, run_text(ref_runs[i]),
                         run_text(runs_taken[i])));
        end
      end
    end
    begin
      int merged;
      merged = 0;
      foreach (runs_taken[i]) merged += (runs_taken[i].count > 1);
      $display("%0t: %s, %0d runs taken, %0d of them merged", $time, name, runs_taken.size(),
               merged);
      if (merged == 0) fail($sformatf("%s: no packets merged", name));
    end
    for (int q = first_qp; q <= last_qp; q++) begin
      if (m_state[q] != QPS_RTS) continue;
      check_window(name, q);
      if (links_seen[q] > runs_seen[q]) begin
        fail($sformatf("%s: QP %0d pushed %0d timer links for %0d runs", name, q, links_seen[q],
                       runs_seen[q]));
      end
    end
  endtask

  // one-packet messages of six QPs, merged while the window is held, some
  // runs cut at 8 packets and one QP past its 8 open messages
  task automatic test_run_merge();
    opcode_e kinds[3] = '{OP_WRITE, OP_SEND, OP_WRITE_IMM};
    for (int q = 1; q <= 6; q++) open_qp(q, 24'(q * 24'h1000 + 24'hFFD), 1000);
    hold_on();
    for (int m = 0; m < 5; m++) begin
      for (int q = 1; q <= 6; q++) send_one(q, kinds[(m + q) % 3]);
    end
    send_one(1);
    send_one(1);
    for (int i = 0; i < 5; i++) send_one(2);
    release_runs("runs of one-packet messages", 1, 6);
    for (int q = 1; q <= 6; q++) ack(q, 24'(m_una[q] + 24'd3), 24'd2);
    for (int q = 1; q <= 6; q++) ack(q, m_next[q], m_top[q]);
    checkpoint("runs of one-packet messages");
    for (int q = 1; q <= 6; q++) check_window("runs of one-packet messages acknowledged", q);
    for (int q = 1; q <= 6; q++) close_qp(q);
  endtask

  // read response runs, broken by a message and not by resends
  task automatic test_run_reads();
    logic [23:0] base;
    open_qp(4, 24'h7FFFFA, 1000);
    open_qp(5, 24'h20, 1000);
    base = m_next[4];
    hold_on();
    for (int i = 0; i < 10; i++) begin
      send_held(4, m_next[4], 24'd0, OP_READ_RESP, i == 9, 0, 1);
      if (i == 4) send_held(4, base, 24'd0, OP_READ_RESP, 0, 1, 1);
      if (i % 3 == 0) send_held(5, m_next[5], 24'd0, OP_READ_RESP, 0, 0, 1);
    end
    send_one(4);
    send_held(4, m_next[4], 24'd0, OP_READ_RESP, 0, 0, 1);
    send_held(4, m_next[4], 24'd0, OP_READ_RESP, 1, 0, 1);
    release_runs("read response runs", 4, 5);
    ack(4, m_next[4], 24'd1);
    ack(5, m_next[5], 24'd0);
    checkpoint("read response runs");
    close_qp(4);
    close_qp(5);
  endtask

  // runs broken by multi-packet messages and READ_REQs, and runs that a
  // READ_REQ or the last packet of a longer message starts
  task automatic test_run_mixed();
    logic [23:0] first;
    open_qp(6, 24'hABC0, 1000);
    open_qp(7, 24'hFFFFFE, 1000);
    first = m_next[6];
    hold_on();
    send_one(6);
    send_one(7, OP_SEND);
    send_held(6, m_next[6], m_top[6], OP_WRITE, 0);
    send_held(6, m_next[6], m_top[6], OP_WRITE, 0);
    send_held(6, first, 24'd0, OP_WRITE, 1, 1);
    send_held(6, m_next[6], 24'(m_top[6] - 24'd1), OP_WRITE, 1);
    send_one(6, OP_SEND);
    send_one(7);
    send_held(6, m_next[6], m_top[6], OP_READ_REQ, 1);
    send_one(6);
    send_one(6, OP_WRITE_IMM);
    send_held(6, m_next[6], m_top[6], OP_READ_REQ, 0);
    send_one(6);
    send_one(7, OP_WRITE_IMM);
    release_runs("runs broken by longer messages and Reads", 6, 7);
    ack(6, 24'(first + 24'd4), 24'd3);
    ack(7, m_next[7], 24'd3);
    ack(6, m_next[6], 24'd8);
    retire(6);
    retire(6);
    checkpoint("runs broken by longer messages and Reads");
    close_qp(6);
    close_qp(7);
  endtask

  // runs at the 256-PSN window edge and the 8-message limit, and runs that
  // begin behind una or behind the message head
  task automatic test_run_edge();
    logic [23:0] old_psn;
    logic [23:0] old_msn;
    open_qp(8, 24'h3F0, 1000);
    open_qp(9, 24'h55, 1000);
    open_qp(12, 24'hFFFF80, 1000);
    for (int i = 0; i < 249; i++) send(8, m_next[8], 24'd0, OP_WRITE, 0);
    for (int i = 0; i < 255; i++) send(12, m_next[12], 24'd0, OP_WRITE, 0);
    for (int i = 0; i < 4; i++) send_message(9, 1);
    ack(9, m_next[9], 24'd4);
    old_psn = 24'(m_next[9] - 24'd3);
    old_msn = 24'(m_top[9] - 24'd2);
    hold_on();
    // the first ends the long message, the eighth lies past the window and
    // the ninth past the open messages
    for (int i = 0; i < 9; i++) send_held(8, 24'(24'h3F0 + 24'(249 + i)), 24'(i), OP_WRITE, 1);
    // a run from the last PSN of the window
    for (int i = 0; i < 3; i++) send_held(12, 24'(24'hFFFF80 + 24'(255 + i)), 24'(i), OP_WRITE, 1);
    for (int i = 0; i < 6; i++) send_held(9, 24'(old_psn + 24'(i)), 24'd0, OP_READ_RESP, 0, 0, 1);
    for (int i = 0; i < 6; i++) begin
      send_held(9, 24'(old_psn + 24'(i + 6)), 24'(old_msn + 24'(i)), OP_WRITE, 1);
    end
    release_runs("runs at the window edges", 8, 12);
    ack(8, 24'(m_una[8] + 24'd100), 24'd0);
    ack(8, 24'(m_una[8] + 24'd156), 24'd8);
    ack(9, m_next[9], 24'd8);
    ack(12, m_next[12], 24'd8);
    checkpoint("runs at the window edges");
    check_window("runs at the window edges acknowledged", 8);
    check_window("runs at the window edges acknowledged", 9);
    check_window("runs at the window edges acknowledged", 12);
    close_qp(8);
    close_qp(9);
    close_qp(12);
  endtask

  // A timer started by a run marks the whole run, so the first timeout
  // resends every PSN of it. A run behind an armed timer leaves the mark.
  task automatic test_run_timeout();
    int mark_before;
    timing_check = 1;
    open_qp(10, 24'hFFFFFC, 3);
    open_qp(11, 24'h900, 1000);
    send_message(11, 2);
    hold_on();
    mark_before = m_mark[11];
    // QP 11 takes the head, which is never merged into, so QP 10 runs whole
    send_one(11);
    for (int i = 0; i < 6; i++) send_one(10);
    for (int i = 0; i < 2; i++) send_one(11);
    release_runs("a run starts the timer", 10, 11);
    if (m_mark[10] != 6) fail($sformatf("model marks %0d PSNs of the run, 6 expected", m_mark[10]));
    if (m_mark[11] != mark_before) begin
      fail($sformatf("a run behind an armed timer moved the mark from %0d to %0d", mark_before,
                     m_mark[11]));
    end
    while (m_retries[10] < 1) @(posedge clk);
    ack(10, m_next[10], 24'd6);
    ack(11, m_next[11], 24'd4);
    checkpoint("resends after a run started the timer");
    timing_check = 0;
    close_qp(10);
    close_qp(11);
  endtask

  // ACK MERGING
  // The model takes every ACK one at a time as it is offered, so it is the
  // serial reference for the merging ACK queue.
  localparam int MERGE_QPS = 4;
  localparam int MERGE_FIRST = 4;  // QPs 4 to 7
  localparam int MERGE_HOLDER = 8;  // its congestion echoes fill the loss event queue

  int merge_seen;  // plain ACKs merged into a queued one
  int stale_seen;  // plain ACKs dropped behind a queued one
  int two_drops;  // an ACK dropped in the window with late ACKs queued into it
  int stale_taken;  // late ACKs counted as their entry was taken
  int left_seen;  // plain ACKs that met their QP's entry as it left
  bit ack_taken;  // the window took an ACK

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_ack_q.fold) merge_seen <= merge_seen + 1;
      if (dut.u_ack_q.discard) stale_seen <= stale_seen + 1;
      if (dut.drop_stale != 0 && dut.drop_ack) two_drops <= two_drops + 1;
      stale_taken <= stale_taken + int'(dut.drop_stale);
      if (dut.u_ack_q.in_valid && dut.u_ack_q.in_plain &&
          ((dut.u_ack_q.same & dut.u_ack_q.leaving) != '0)) begin
        left_seen <= left_seen + 1;
      end
      if (dut.ack_valid && dut.ack_ready) ack_taken <= 1'b1;
    end
  end

  function automatic logic [23:0] merge_credit(int q);
    if ($urandom_range(0, 4) == 0) return 24'(m_credit[q] - 24'd1);
    return 24'(m_credit[q] + 24'($urandom_range(0, 2)));
  endfunction

  // PSN from una to at most ahead PSNs further, never past next
  function automatic logic [23:0] merge_psn(int q, int ahead);
    int span;
    span = int'(24'(m_next[q] - m_una[q]));
    return 24'(m_una[q] + 24'($urandom_range(0, (span < ahead) ? span : ahead)));
  endfunction

  // An ACK that is not plain: a SACK, a gap NACK, a congestion echo, or a
  // congestion echo overtaken by a later ACK, which the window drops.
  task automatic ack_other(int q);
    logic [23:0] psn;
    logic [255:0] s;
    int span;
    int kind;
    psn  = merge_psn(q, 2);
    span = int'(24'(m_next[q] - psn));
    kind = $urandom_range(0, 3);
    if (kind == 0 && span >= 2) begin
      s = '0;
      for (int i = 1; i < span && i < 40; i++) s[i] = ($urandom_range(0, 2) == 0);
      s[$urandom_range(1, (span - 1 < 39) ? span - 1 : 39)] = 1'b1;
      ack(q, psn, merge_credit(q), s);
    end else if (kind == 1 && span >= 1) begin
      ack(q, psn, merge_credit(q), '0, NACK_GAP, 24'(psn + 24'($urandom_range(0, span - 1))));
    end else if (kind == 2) begin
      ack(q, 24'(m_una[q] - 24'($urandom_range(1, 3))), merge_credit(q), '0, NACK_NONE, '0, 1,
          5'($urandom_range(0, 31)));
    end else begin
      ack(q, psn, merge_credit(q), '0, NACK_NONE, '0, 1, 5'($urandom_range(0, 31)));
    end
  endtask

  // more packets when a QP has few left to acknowledge
  task automatic merge_refill();
    for (int q = MERGE_FIRST; q < MERGE_FIRST + MERGE_QPS; q++) begin
      while (24'(m_next[q] - m_una[q]) < 24'd12 && 24'(m_top[q] - m_head[q]) < 24'd6) begin
        send_message(q, $urandom_range(1, 3));
      end
    end
  endtask

  // Two congestion echoes wait at the stopped rate hook, so the window has no
  // room and takes nothing.
  task automatic stall_window();
    loss_stop = 1;
    ack(MERGE_HOLDER, m_una[MERGE_HOLDER], m_credit[MERGE_HOLDER], '0, NACK_NONE, '0, 1, 5'd1);
    ack(MERGE_HOLDER, m_una[MERGE_HOLDER], m_credit[MERGE_HOLDER], '0, NACK_NONE, '0, 1, 5'd2);
    while (dut.event_count < 2) @(posedge clk);
    idle(8);
    ack_taken = 0;
  endtask

  // One burst behind the stalled window. The testbench follows the queue's
  // rule only to keep the entries below hold and to offer late plain ACKs
  // while their QP's merged ACK is queued. An entry counts at most three late
  // ACKs, and the fourth takes an entry of its own. An ACK with a credit
  // older than its entry's takes a new entry. Later late ACKs have falling
  // PSNs, so none is folded away uncounted.
  task automatic ack_burst();
    bit open[MERGE_QPS];
    int late[MERGE_QPS];
    int opened_at[MERGE_QPS];
    logic [23:0] open_credit[MERGE_QPS];
    int entries;
    int last;
    stall_window();
    entries = 0;
    last = -1;
    for (int i = 0; i < MERGE_QPS; i++) begin
      open[i] = 0;
      late[i] = 0;
      opened_at[i] = 0;
    end
    // overtaken congestion echoes at the head, dropped as the window starts again
    for (int i = 0; i < MERGE_QPS; i++) begin
      int q;
      q = MERGE_FIRST + i;
      ack(q, 24'(m_una[q] - 24'($urandom_range(1, 3))), m_credit[q], '0, NACK_NONE, '0, 1, 5'(i));
      entries++;
    end
    while (entries < 12) begin
      int i;
      int q;
      int kind;
      i = $urandom_range(0, MERGE_QPS - 1);
      q = MERGE_FIRST + i;
      kind = $urandom_range(0, 9);
      if (kind < 5) begin
        logic [23:0] credit;
        credit = merge_credit(q);
        ack(q, merge_psn(q, 3), credit);
        if (!open[i] || 24'(credit - open_credit[i]) >= HALF) begin
          open[i] = 1;
          late[i] = 0;
          entries++;
          opened_at[i] = entries;
        end
        open_credit[i] = credit;
      end else if (kind < 7 && open[i] && late[i] < 3) begin
        ack(q, 24'(m_una[q] - 24'($urandom_range(1, 4))), merge_credit(q));
        late[i]++;
      end else begin
        ack_other(q);
        open[i] = 0;
        entries++;
      end
    end
    if (ack_taken) fail("the window took an ACK while it was stalled");

    // late plain ACKs of the QP opened last, while the window drops the head
    for (int i = 0; i < MERGE_QPS; i++) begin
      if (open[i] && opened_at[i] >= 8 && (last < 0 || opened_at[i] > opened_at[last])) last = i;
    end
    loss_stop = 0;
    if (last >= 0) begin
      for (int k = 0; k < 4; k++) begin
        ack(MERGE_FIRST + last, 24'(m_una[MERGE_FIRST+last] - 24'(5 + k)),
            merge_credit(MERGE_FIRST + last));
      end
    end
    checkpoint("ACK burst behind a stalled window");
  endtask

  // ACKs offered every cycle while the window takes them, with outputs held
  // at random. No plain ACK is late here, because one could meet an entry
  // that has already left.
  task automatic ack_flow(int count);
    int q;
    bp = 1;
    q  = MERGE_FIRST;
    for (int n = 0; n < count; n++) begin
      // A packet sent while ACKs wait in the queue would reach the window
      // ahead of them, where the model has already taken them.
      if (n % 24 == 0) begin
        while (dut.ack_count != 0) @(posedge clk);
        idle(4);
        merge_refill();
      end
      if ($urandom_range(0, 3) == 0) q = MERGE_FIRST + $urandom_range(0, MERGE_QPS - 1);
      if ($urandom_range(0, 5) == 0) ack_other(q);
      else ack(q, merge_psn(q, 2), merge_credit(q));
    end
    checkpoint("ACK flow into a busy window");
    bp = 0;
  endtask

  task automatic test_ack_merge();
    merge_seen = 0;
    stale_seen = 0;
    stale_taken = 0;
    two_drops  = 0;
    for (int q = MERGE_FIRST; q < MERGE_FIRST + MERGE_QPS; q++) open_qp(q, 24'(q * 4000 + 3), 1000);
    open_qp(MERGE_HOLDER, 24'd700, 1000);
    for (int round = 0; round < 8; round++) begin
      merge_refill();
      ack_burst();
    end
    $display("%0t: ACK bursts, %0d merged, %0d late in the queue, %0d counted at the window, %0d with their entry dropped",
             $time, merge_seen, stale_seen, stale_taken, two_drops);
    if (merge_seen == 0) fail("no ACK merged behind the stalled window");
    if (stale_seen == 0) fail("no late ACK dropped in the queue");
    if (stale_seen != 0 && stale_taken == 0) fail("no late ACK count reached the window");
    merge_seen = 0;
    left_seen  = 0;
    ack_flow(400);
    $display("%0t: ACK flow, %0d merged, %0d met their entry as it left", $time, merge_seen,
             left_seen);
    if (merge_seen == 0) fail("no ACK merged in the flow");
    if (left_seen == 0) fail("no plain ACK met its entry as it left");
    for (int q = MERGE_FIRST; q < MERGE_FIRST + MERGE_QPS; q++) ack(q, m_next[q], m_top[q]);
    checkpoint("ACK merging drained");
    for (int q = MERGE_FIRST; q < MERGE_FIRST + MERGE_QPS; q++) close_qp(q);
    close_qp(MERGE_HOLDER);
  endtask

  // ACK ORDER AGAINST THE SENT QUEUE
  // The model takes the packets as they are offered and then the ACKs, which
  // is the order the tracker must keep while the packets still wait.
  longint run_taken_at[QPS];
  longint ack_taken_at[QPS];

  always @(posedge clk) begin
    if (rst_n && dut.u_win.take_sent) run_taken_at[dut.u_win.sent_data.qpn] <= cycle;
    if (rst_n && dut.ack_valid && dut.ack_ready) ack_taken_at[dut.ack_data.qpn] <= cycle;
  end

  task automatic drain_intake();
    while (dut.u_sent_q.count != 0 || dut.ack_count != 0) @(posedge clk);
    idle(8);
  endtask

  // An ACK for PSNs of a run still queued waits for the run, and an ACK folded
  // into it later also waits for the runs queued before the later ACK.
  task automatic test_ack_wait();
    logic [23:0] first;
    open_qp(1, 24'h5F0, 1000);
    open_qp(2, 24'h40, 1000);
    first = m_next[1];
    hold_on();
    ack_early = 1;
    send_one(2);
    for (int i = 0; i < 3; i++) send_one(1);
    ack(1, 24'(first + 24'd2), 24'd1);
    idle(2);
    if (dut.u_ack_q.stored != 1 || dut.ack_valid) fail("the ACK behind the run does not wait");
    send_message(1, 2);
    send_one(1);
    ack(1, m_next[1], 24'd3);
    idle(2);
    if (dut.u_ack_q.stored != 1) fail("the later ACK was not folded into the waiting one");
    hold_window = 0;
    @(negedge clk);
    #1;
    cmd.valid = 1'b0;
    drain_intake();
    ack_early = 0;
    $display("%0t: ACK taken at %0d, last run of its QP at %0d", $time, ack_taken_at[1],
             run_taken_at[1]);
    if (ack_taken_at[1] <= run_taken_at[1]) fail("the ACK was taken ahead of a run queued before it");
    check_window("ACK behind queued runs", 1);
    checkpoint("ACK behind queued runs");
    close_qp(1);
    close_qp(2);
  endtask

  // Late plain ACKs behind a queued one count only when the window takes it.
  // The fourth takes an entry of its own, which a newer ACK does not join.
  task automatic test_stale_count();
    int dropped_at_start;
    open_qp(1, 24'h123, 1000);
    open_qp(MERGE_HOLDER, 24'd700, 1000);
    for (int i = 0; i < 8; i++) send_message(1, 1);
    stall_window();
    dropped_at_start = obs_cnt[DROP_ACK_WINDOW];
    stale_taken = 0;
    ack(1, 24'(m_una[1] + 24'd5), 24'd2);
    ack(1, 24'(m_una[1] - 24'd1), 24'd2);
    ack(1, 24'(m_una[1] - 24'd2), 24'd1);
    idle(20);
    if (obs_cnt[DROP_ACK_WINDOW] != dropped_at_start) fail("a late ACK was counted before its entry was taken");
    if (dut.u_ack_q.stored != 1) fail($sformatf("%0d entries for one ACK and two late ones",
                                                dut.u_ack_q.stored));
    loss_stop = 0;
    drain_intake();
    if (stale_taken != 2) fail($sformatf("%0d late ACKs counted at the window, 2 expected",
                                         stale_taken));
    checkpoint("late ACKs counted with their entry");

    stall_window();
    ack(1, 24'(m_una[1] + 24'd1), 24'd3);
    for (int k = 1; k <= 4; k++) ack(1, 24'(m_una[1] - 24'(k)), 24'd3);
    ack(1, 24'(m_una[1] + 24'd1), 24'd4);
    idle(4);
    if (dut.u_ack_q.stored != 3) begin
      fail($sformatf("%0d entries after a full late count, 3 expected", dut.u_ack_q.stored));
    end
    loss_stop = 0;
    drain_intake();
    checkpoint("late ACK past a full count");
    ack(1, m_next[1], 24'd8);
    checkpoint("late ACKs drained");
    close_qp(1);
    close_qp(MERGE_HOLDER);
  endtask

  // Late ACKs queued for a QP that a command moves to ERROR or destroys
  // before the window takes them count nothing, as its ACKs taken one at a
  // time would.
  task automatic test_stale_dead();
    logic [23:0] psn;
    logic [ 7:0] gen;
    open_qp(1, 24'h800, 1000);
    open_qp(2, 24'hFFFFF0, 1000);
    open_qp(MERGE_HOLDER, 24'd700, 1000);
    for (int i = 0; i < 4; i++) begin
      send_message(1, 1);
      send_message(2, 1);
    end
    for (int q = 1; q <= 2; q++) begin
      stall_window();
      model_off = 1;
      psn = 24'(m_una[q] + 24'd3);
      gen = m_gen[q];
      ack(q, psn, 24'd2);
      ack(q, 24'(psn - 24'd1), 24'd2);
      ack(q, 24'(psn - 24'd2), 24'd2);
      model_off = 0;
      fork
        if (q == 1) begin
          do_cmd(CMD_QP_ERROR, 1, m_gen[1], base_cfg);
        end else begin
          gen_of[2] = gen_of[2] + 1;
          do_cmd(CMD_QP_DESTROY, 2, gen_of[2], base_cfg);
        end
      join_none
      idle(4);
      if (!cmd.valid) fail("the command is not waiting at the stalled window");
      loss_stop = 0;
      wait fork;
      drain_intake();
      // the window takes the ACKs after the command
      m_ack(12'(q), gen, psn, 24'd2, NACK_NONE, '0, 0, '0, 0, '0);
    end
    checkpoint("late ACKs of a QP moved to ERROR or destroyed");
    close_qp(1);
    close_qp(MERGE_HOLDER);
  endtask

  // A plain ACK that meets its QP's entry as the window takes it gets a new
  // entry, and so does a late one, which the window then drops.
  task automatic test_ack_leaving();
    int left_at_start;
    open_qp(3, 24'h2000, 1000);
    for (int i = 0; i < 6; i++) send_message(3, 1);
    idle(10);
    left_at_start = left_seen;
    ack(3, 24'(m_una[3] + 24'd1), 24'd1);
    ack(3, 24'(m_una[3] + 24'd1), 24'd2);
    idle(10);
    ack(3, 24'(m_una[3] + 24'd1), 24'd2);
    ack(3, 24'(m_una[3] - 24'd1), 24'd2);
    idle(10);
    if (left_seen - left_at_start != 2) begin
      fail($sformatf("%0d ACKs met their entry as it left, 2 expected", left_seen - left_at_start));
    end
    ack(3, m_next[3], 24'd6);
    checkpoint("plain ACKs meeting their leaving entry");
    close_qp(3);
  endtask

  // An ACK with an older credit is never folded, so a fold never moves the
  // credit back and the window sees each older credit on its own.
  task automatic test_merge_credit();
    ack_item_t head;
    window_t   record;
    logic [23:0] base;
    open_qp(4, 24'h3000, 1000);
    open_qp(MERGE_HOLDER, 24'd700, 1000);
    for (int i = 0; i < 6; i++) send_message(4, 1);
    stall_window();
    base = m_una[4];
    ack(4, 24'(base + 24'd2), 24'd5);
    ack(4, 24'(base + 24'd2), 24'd4);
    ack(4, 24'(base + 24'd3), 24'd3);
    ack(4, 24'(base + 24'd3), 24'h800006);
    idle(4);
    head = dut.u_ack_q.entry[dut.u_ack_q.rd_ptr];
    if (dut.u_ack_q.stored != 4 || head.credit != 24'd5 || head.ack_psn != 24'(base + 24'd2)) begin
      fail($sformatf("head ACK holds PSN %06h credit %0d in %0d entries, expected %06h 5 in 4",
                     head.ack_psn, head.credit, dut.u_ack_q.stored, 24'(base + 24'd2)));
    end
    loss_stop = 0;
    drain_intake();
    record = dut.u_win.u_window.g_flops.mem[4];
    if (record.credit != m_credit[4]) fail("credit of QP 4 differs");
    ack(4, m_next[4], 24'd6);
    checkpoint("credits out of order across a fold");
    close_qp(4);
    close_qp(MERGE_HOLDER);
  endtask

  // A packet of the head's QP takes a new entry while the head waits.
  // TIMER LINKS
  // One-packet messages acknowledged one by one arm and stop the timer each
  // time, and the wheel keeps the QP where it was first placed. An expiry of
  // that slot before the deadline places it again, and the timeout still
  // comes at its deadline.
  int expiry_relinks = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_win.s2_valid && dut.u_win.s2_op.kind == jsl_retx_pkg::OK_EXPIRY &&
        dut.u_win.u_stage2.exp_linked && dut.u_win.u_stage2.w.armed &&
        !dut.u_win.u_stage2.live) begin
      expiry_relinks <= expiry_relinks + 1;
    end
  end

  // links that found their slot taken by the walk, placed at its front
  int front_links = 0;

  always @(posedge clk) begin
    // state 3 is the timer's second wave
    if (rst_n && dut.u_timer.state == 3'd3 && dut.u_timer.front) begin
      front_links <= front_links + 1;
    end
  end

  final $display("TIMER %m links placed at the front of the walk: %0d", front_links);

  task automatic test_lazy_link();
    int relinks_before;
    timing_check = 1;
    open_qp(6, 24'h3F0, 40);
    idle(4);
    links_seen[6] = 0;
    relinks_before = expiry_relinks;
    for (int i = 0; i < 12; i++) begin
      send_message(6, 1);
      idle(4);
      ack(6, m_next[6], m_top[6]);
      idle(4);
    end
    $display("%0t: lazy links, %0d links for 12 acknowledged messages", $time, links_seen[6]);
    if (links_seen[6] != 1) begin
      fail($sformatf("%0d timer links for 12 messages inside one timeout, 1 expected",
                     links_seen[6]));
    end
    send_message(6, 1);
    while (m_retries[6] < 1) @(posedge clk);
    ack(6, m_next[6], m_top[6]);
    checkpoint("lazy timer links");
    if (expiry_relinks == relinks_before) fail("no expiry placed the QP again at its deadline");
    close_qp(6);
    timing_check = 0;
  endtask

  // An ACK moves the deadline a slot or two past the linked slot, and the
  // expiry of that slot links the QP again. The link queue is then held for
  // a few slots, so the walk takes the deadline's slot before the link
  // arrives. The QP must still time out at its deadline, not a lap of the
  // wheel later.
  task automatic test_link_race();
    localparam int SHORT_US = 4;
    localparam int TIMEOUT = 4;
    localparam int HOLD = 4 * SHORT_US;
    logic [23:0] base;
    int timeouts_before;
    int front_before;
    longint acked_at;
    front_before = front_links;
    cfg.us_cycles = 10'(SHORT_US);
    for (int phase = 0; phase < 16; phase++) begin
      base = 24'(5000 + phase * 16);
      open_qp(7, base, TIMEOUT);
      send_message(7, 2);
      model_off = 1;
      while (cycle < m_arm_cycle[7] + longint'(phase)) @(posedge clk);
      timeouts_before = obs_cnt[CNT_TIMEOUTS];
      ack(7, base + 24'd1, 0);
      acked_at = cycle;
      while (!(dut.u_win.link_push && dut.u_win.link_data.qpn == 12'd7) &&
             obs_cnt[CNT_TIMEOUTS] == timeouts_before &&
             cycle < acked_at + longint'((TIMEOUT + 2) * SHORT_US)) begin
        @(posedge clk);
      end
      if (obs_cnt[CNT_TIMEOUTS] == timeouts_before) begin
        force dut.u_timer.link_valid = 1'b0;
        idle(HOLD);
        release dut.u_timer.link_valid;
      end
      while (obs_cnt[CNT_TIMEOUTS] == timeouts_before &&
             cycle < acked_at + longint'((TIMEOUT + 1) * SHORT_US + HOLD + 64)) begin
        @(posedge clk);
      end
      if (obs_cnt[CNT_TIMEOUTS] == timeouts_before) begin
        fail($sformatf("phase %0d: no timeout %0d cycles after the ACK", phase, cycle - acked_at));
      end else if (cycle - acked_at < longint'((TIMEOUT - 1) * SHORT_US)) begin
        fail($sformatf("phase %0d: timeout %0d cycles after the ACK", phase, cycle - acked_at));
      end
      model_off = 0;
      close_qp(7);
      quiet(20);
      for (int i = 0; i < 64; i++) exp_cnt[i] = obs_cnt[i];
      clear_results();
    end
    cfg.us_cycles = 10'(US);
    $display("%0t: link race, %0d links placed at the front of the walk", $time,
             front_links - front_before);
    if (front_links == front_before) fail("no link met the walk on its slot");
  endtask

  // ACKS AGAINST SENT RUNS
  // While an ACK can be taken in every cycle, the window takes at most 23
  // more sent packets than ACK operations, the top of the balance and a run
  // of 8 taken at a balance of 1.
  int ack_stretch_ops = 0;
  int ack_stretch_sent = 0;
  int both_offered = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_win.ok_ack) begin
      int ops;
      int packets;
      ops = ack_stretch_ops + int'(dut.u_win.take_ack);
      packets = ack_stretch_sent + (dut.u_win.take_sent ? int'(dut.u_win.sent_data.count) : 0);
      ack_stretch_ops  <= ops;
      ack_stretch_sent <= packets;
      if (dut.u_win.ok_sent) both_offered <= both_offered + 1;
      if (packets > ops + BALANCE_LIMIT) begin
        fail($sformatf("%0d sent packets against %0d ACK operations while ACKs waited", packets,
                       ops));
      end
    end else begin
      ack_stretch_ops  <= 0;
      ack_stretch_sent <= 0;
    end
  end

  task automatic test_ack_balance();
    int both_before;
    for (int q = 1; q <= 11; q++) open_qp(q, 24'(q * 64), 1000);
    for (int q = 1; q <= 5; q++) send_message(q, 1);
    drain_intake();
    both_before = both_offered;
    hold_on();
    for (int i = 0; i < 6; i++) begin
      for (int q = 6; q <= 11; q++) send_one(q);
    end
    for (int q = 1; q <= 5; q++) ack(q, m_next[q], m_top[q]);
    release_runs("ACKs against sent runs", 6, 11);
    for (int q = 6; q <= 11; q++) ack(q, m_next[q], m_top[q]);
    drain_intake();
    $display("%0t: ACKs against sent runs, %0d cycles with both offered", $time,
             both_offered - both_before);
    if (both_offered == both_before) fail("no ACK met a sent run");
    checkpoint("ACKs against sent runs");
    for (int q = 1; q <= 11; q++) close_qp(q);
  endtask

  // EXPIRIES ALONE
  // An expiry that can be taken while no ACK or sent run can be is taken at
  // once, so expiries that wait alone go back to back, and an expiry and an
  // ACK of its own QP never wait for each other.
  int exp_streak = 0;
  int exp_streak_max = 0;
  int exp_taken_of[QPS];
  int ack_taken_of[QPS];

  always @(posedge clk) begin
    if (rst_n && dut.u_win.ok_exp && !dut.u_win.ok_ack && !dut.u_win.ok_sent &&
        !dut.u_win.take_cmd && !dut.u_win.take_retire && !dut.u_win.take_exp) begin
      fail("an expiry waited while no ACK or sent run could be taken");
    end
    exp_streak <= dut.u_win.take_exp ? exp_streak + 1 : 0;
    if (dut.u_win.take_exp && exp_streak + 1 > exp_streak_max) exp_streak_max <= exp_streak + 1;
    if (rst_n && dut.u_win.take_exp) exp_taken_of[dut.u_win.exp_data.qpn]++;
    if (rst_n && dut.u_win.take_ack) ack_taken_of[dut.u_win.ack_data.qpn]++;
  end

  task automatic resync_model();
    quiet(20);
    for (int i = 0; i < 64; i++) exp_cnt[i] = obs_cnt[i];
    clear_results();
  endtask

  task automatic test_expiry_alone();
    int timeouts_before;
    int exp_before;
    int ack_before;
    longint started;
    cfg.us_cycles = 10'(64);
    for (int q = 0; q < 12; q++) open_qp(q, 24'(q * 100 + 40), 4);
    for (int q = 0; q < 12; q++) send_message(q, 1);
    exp_streak_max = 0;
    timeouts_before = obs_cnt[CNT_TIMEOUTS];
    started = cycle;
    while (obs_cnt[CNT_TIMEOUTS] - timeouts_before < 12 && cycle < started + 64 * 16) begin
      @(posedge clk);
    end
    checkpoint("expiries alone");
    $display("%0t: expiries alone, %0d timeouts, at most %0d expiries taken back to back", $time,
             obs_cnt[CNT_TIMEOUTS] - timeouts_before, exp_streak_max);
    if (obs_cnt[CNT_TIMEOUTS] - timeouts_before < 12) begin
      fail($sformatf("%0d timeouts counted, 12 expected", obs_cnt[CNT_TIMEOUTS] - timeouts_before));
    end
    if (exp_streak_max < 2) fail("no two expiries were taken in successive cycles");
    for (int q = 0; q < 12; q++) close_qp(q);
    cfg.us_cycles = 10'(US);

    // an expiry and an ACK of its own QP wait together, nothing else
    open_qp(12, 24'h3000, 4);
    send_message(12, 2);
    while (dut.u_sent_q.count != 0 || dut.u_win.s2_valid) @(posedge clk);
    model_off = 1;
    timeouts_before = obs_cnt[CNT_TIMEOUTS];
    exp_before = exp_taken_of[12];
    ack_before = ack_taken_of[12];
    hold_window = 1;
    while (!(dut.exp_valid && dut.exp_data.qpn == 12'd12)) @(posedge clk);
    ack(12, 24'h3001, m_top[12]);
    while (!(dut.u_win.ack_valid && dut.u_win.ack_data.qpn == 12'd12)) @(posedge clk);
    hold_window = 0;
    @(negedge clk);
    #1;
    cmd.valid = 1'b0;
    started = cycle;
    while ((exp_taken_of[12] == exp_before || ack_taken_of[12] == ack_before) &&
           cycle < started + 64) begin
      @(posedge clk);
    end
    $display("%0t: expiry beside its own ACK, both taken within %0d cycles", $time,
             cycle - started);
    if (exp_taken_of[12] == exp_before) fail("the expiry waiting beside its own ACK was not taken");
    if (ack_taken_of[12] == ack_before) fail("the ACK waiting behind its own expiry was not taken");
    idle(8);
    if (obs_cnt[CNT_TIMEOUTS] - timeouts_before != 1) begin
      fail($sformatf("%0d timeouts counted at the expiry beside its ACK, 1 expected",
                     obs_cnt[CNT_TIMEOUTS] - timeouts_before));
    end
    close_qp(12);
    resync_model();
    model_off = 0;
  endtask

  // A LAGGING WALK AND THE LONGEST TIMEOUT
  // A 1,000 us deadline lies 24 slots short of a lap of the wheel. The walk
  // is held 16 slots behind the clock while a timer starts, and later an
  // expiry is held 30 slots past its slot while an ACK moves the deadline
  // 1,000 us out. Neither timer may end early, nor a lap late.
  longint timeout_at[QPS];

  always @(posedge clk) begin
    if (rst_n && loss.valid && loss.ready && loss.data.kind == RATE_TIMEOUT) begin
      timeout_at[loss.data.qpn] <= cycle;
    end
  end

  task automatic wait_timeout(int q, longint from, int slots, int us, string what);
    longint earliest;
    longint latest;
    earliest = from + longint'(slots - 1) * longint'(us);
    latest = from + longint'(slots + 2) * longint'(us) + 256;
    while (timeout_at[q] == 0 && cycle < latest) @(posedge clk);
    if (timeout_at[q] == 0) begin
      fail($sformatf("%s: no timeout %0d cycles after the start, deadline %0d slots of %0d cycles",
                     what, cycle - from, slots, us));
    end else if (timeout_at[q] < earliest) begin
      fail($sformatf("%s: timeout %0d cycles after the start, deadline %0d slots of %0d cycles",
                     what, timeout_at[q] - from, slots, us));
    end else begin
      $display("%0t: %s, timeout %0d cycles after the start, %0d slots of %0d cycles", $time, what,
               timeout_at[q] - from, slots, us);
    end
  endtask

  task automatic test_lagging_walk();
    localparam int SHORT_US = 4;
    localparam int LONG = 1000;
    longint started;
    int lag_max;
    cfg.us_cycles = 10'(SHORT_US);
    model_off = 1;

    // the walk held 16 slots behind while a timer starts
    for (int q = 0; q < 6; q++) open_qp(q, 24'(q * 100 + 40), 4);
    open_qp(8, 24'h6000, LONG);
    timeout_at[8] = 0;
    force dut.u_win.ok_exp = 1'b0;
    for (int q = 0; q < 6; q++) send_message(q, 1);
    while (dut.u_timer.lag < 16) @(posedge clk);
    lag_max = int'(dut.u_timer.lag);
    send_message(8, 2);
    started = cycle;
    idle(4 * SHORT_US);
    release dut.u_win.ok_exp;
    for (int q = 0; q < 6; q++) close_qp(q);
    wait_timeout(8, started, LONG, SHORT_US, $sformatf("timer started %0d slots ahead of the walk",
                                                       lag_max));
    close_qp(8);
    idle(20 * SHORT_US);
    resync_model();

    // an expiry held past its slot while an ACK moves the deadline out
    open_qp(9, 24'h7000, LONG);
    send_message(9, 3);
    idle(100 * SHORT_US);
    ack(9, 24'h7001, m_top[9]);
    timeout_at[9] = 0;
    force dut.u_win.ok_exp = 1'b0;
    while (!(dut.u_timer.exp_push && dut.u_timer.exp_push_data.qpn == 12'd9)) @(posedge clk);
    idle(30 * SHORT_US);
    ack(9, 24'h7002, m_top[9]);
    started = cycle;
    idle(2 * SHORT_US);
    release dut.u_win.ok_exp;
    wait_timeout(9, started, LONG, SHORT_US, "expiry held 30 slots past its slot");
    close_qp(9);
    resync_model();
    model_off = 0;
    cfg.us_cycles = 10'(US);
  endtask

  // SENT STREAM HOLD
  // Sent packets taken with no ACK waiting bring the balance to -16. Five
  // ACKs then queue behind a held window, and the sent stream must stay held
  // until the window takes them.
  task automatic test_sent_hold();
    int held;
    for (int q = 1; q <= 5; q++) open_qp(q, 24'(q * 64 + 4000), 1000);
    for (int i = 0; i < 8; i++) begin
      for (int q = 1; q <= 5; q++) send_message(q, 1);
    end
    hold_on();
    for (int q = 1; q <= 5; q++) ack(q, m_una[q] + 24'd1, m_top[q]);
    while (dut.ack_count < 4) @(posedge clk);
    idle(2);
    held = 0;
    repeat (8) begin
      @(negedge clk);
      if (!sent.ready) held++;
    end
    hold_window = 0;
    @(negedge clk);
    #1;
    cmd.valid = 1'b0;
    while (dut.ack_count != 0) @(posedge clk);
    idle(4);
    $display("%0t: sent stream hold, held in %0d of 8 cycles with 40 packets and 5 ACKs queued",
             $time, held);
    if (held != 8) fail($sformatf("sent stream held in %0d of 8 cycles behind 5 ACKs", held));
    if (!sent.ready) fail("sent stream still held once the ACKs were taken");
    checkpoint("sent stream hold");
    for (int q = 1; q <= 5; q++) close_qp(q);
  endtask

  task automatic test_head_alone();
    open_qp(5, 24'h4400, 1000);
    open_qp(6, 24'h10, 1000);
    hold_on();
    send_one(5);
    send_one(5);
    send_one(6);
    send_one(5);
    send_one(5);
    if (dut.u_sent_q.run[dut.u_sent_q.head].count != 1) fail("a packet merged into the waiting head");
    release_runs("the head alone", 5, 6);
    ack(5, m_next[5], 24'd5);
    ack(6, m_next[6], 24'd1);
    checkpoint("the head alone");
    close_qp(5);
    close_qp(6);
  endtask

  // ACKS IN REACH
  localparam int REACH_QP = 10;
  localparam logic [23:0] FORGED = 24'h100000;  // lead of a forged cumulative PSN

  // new entries and merges of the QP's ACKs offered behind a stalled window
  task automatic expect_entries(string name, int stored_at, int merged_at, int entries,
                                int merges);
    idle(4);
    if (dut.u_ack_q.stored - stored_at != entries || merge_seen - merged_at != merges) begin
      fail($sformatf("%s: %0d entries and %0d merges, %0d and %0d expected", name,
                     dut.u_ack_q.stored - stored_at, merge_seen - merged_at, entries, merges));
    end
  endtask

  task automatic test_ack_reach();
    int stored_at;
    int merged_at;
    int stale_at;
    logic [23:0] base;
    logic [23:0] credit;
    qp_cfg_t c;
    int q;
    q = REACH_QP;
    merge_seen = 0;
    open_qp(q, 24'hFFFFA0, 1000);
    open_qp(MERGE_HOLDER, 24'd700, 1000);
    for (int i = 0; i < 8; i++) send_message(q, 1);

    // a forged ACK after each real one takes an entry of its own and closes the real one's
    stall_window();
    stored_at = dut.u_ack_q.stored;
    merged_at = merge_seen;
    base = m_una[q];
    credit = m_credit[q];
    for (int k = 1; k <= 3; k++) begin
      ack(q, 24'(base + 24'(k)), 24'(credit + 24'(k)));
      if (k < 3) ack(q, 24'(base + 24'(k) + FORGED), 24'(credit + 24'(k)));
    end
    ack(q, 24'(base + 24'd4), 24'(credit + 24'd4));
    expect_entries("forged ACK after the real one", stored_at, merged_at, 5, 1);
    loss_stop = 0;
    drain_intake();
    checkpoint("forged ACKs after real ones");

    // the forged ACK ahead of the real one
    stall_window();
    stored_at = dut.u_ack_q.stored;
    merged_at = merge_seen;
    base = m_una[q];
    credit = m_credit[q];
    for (int k = 1; k <= 2; k++) begin
      ack(q, 24'(base + 24'(k) + FORGED), 24'(credit + 24'(k)));
      ack(q, 24'(base + 24'(k)), 24'(credit + 24'(k)));
    end
    ack(q, 24'(base + 24'd3), 24'(credit + 24'd3));
    expect_entries("forged ACK before the real one", stored_at, merged_at, 4, 1);
    loss_stop = 0;
    drain_intake();
    checkpoint("forged ACKs before real ones");

    // A command of the QP removes its table entry, and its ACKs merge again
    // only after its next first send.
    c = base_cfg;
    c.timeout_us = 10'd1000;
    c.reorder_us = 8'd3;
    c.path_mask = 32'h0000_0f00;
    do_cmd(CMD_QP_ATTR, q, m_gen[q], c);
    stall_window();
    stored_at = dut.u_ack_q.stored;
    merged_at = merge_seen;
    ack(q, 24'(m_una[q] + 24'd1), m_credit[q]);
    ack(q, 24'(m_una[q] + 24'd1), m_credit[q]);
    expect_entries("ACKs of a QP out of the table", stored_at, merged_at, 2, 0);
    loss_stop = 0;
    drain_intake();
    send_message(q, 1);
    send_message(q, 1);
    stall_window();
    stored_at = dut.u_ack_q.stored;
    merged_at = merge_seen;
    base = m_una[q];
    ack(q, 24'(base + 24'd1), m_credit[q]);
    ack(q, 24'(base + 24'd2), m_credit[q]);
    expect_entries("ACKs after a new first send", stored_at, merged_at, 1, 1);
    loss_stop = 0;
    drain_intake();
    ack(q, m_next[q], m_top[q]);
    checkpoint("ACKs around a command");

    // With 256 PSNs outstanding, una is the last PSN in reach, and the PSN
    // before it is out of reach, so it closes the open entry.
    for (int i = 0; i < 8; i++) send_message(q, 32);
    stall_window();
    stored_at = dut.u_ack_q.stored;
    merged_at = merge_seen;
    stale_at = stale_seen;
    base = m_una[q];
    ack(q, 24'(base + 24'd10), m_credit[q]);
    ack(q, base, m_credit[q]);
    ack(q, 24'(base - 24'd1), m_credit[q]);
    ack(q, 24'(base + 24'd12), m_credit[q]);
    expect_entries("late ACKs at the edge of reach", stored_at, merged_at, 3, 0);
    if (stale_seen - stale_at != 1) fail("the late ACK in reach was not counted in its entry");
    loss_stop = 0;
    drain_intake();
    checkpoint("late ACKs at the edge of reach");

    // An ACK ahead with an older credit opens a new entry.
    stall_window();
    stored_at = dut.u_ack_q.stored;
    merged_at = merge_seen;
    base = m_una[q];
    credit = m_credit[q];
    ack(q, 24'(base + 24'd1), 24'(credit + 24'd2));
    ack(q, 24'(base + 24'd2), 24'(credit + 24'd1));
    ack(q, 24'(base + 24'd3), 24'(credit + 24'd2));
    expect_entries("ACK ahead with an older credit", stored_at, merged_at, 2, 1);
    loss_stop = 0;
    drain_intake();
    ack(q, m_next[q], m_top[q]);
    checkpoint("ACK ahead with an older credit");
    close_qp(q);
    close_qp(MERGE_HOLDER);
  endtask

  // ECHOES BESIDE PLAIN ACKS AT FULL SENT LOAD
  // One-packet Writes are offered in every cycle over twelve QPs, and a peer
  // answers each packet a fixed delay after it was taken, one verdict a
  // cycle. A marked packet draws an ECN echo ahead of its plain ACK, so the
  // tracker gets more ACK operations than sent packets. The ACK queue must
  // never reach its verdict hold while the sent stream is open.
  localparam int LOAD_FIRST = 0;
  localparam int LOAD_QPS = 12;
  localparam int VERDICT_LEVEL = 32 - VERDICT_SLACK - 2;  // ACK queue fill that holds verdicts

  typedef struct {
    longint      due;
    int          q;
    logic [23:0] psn;
    logic [23:0] credit;
    bit          echo;
  } answer_t;

  bit load_watch = 0;
  int load_retired[QPS];  // messages acknowledged at the tracker's output
  int load_open_full;  // cycles at the verdict hold with the sent stream open
  int load_held;  // cycles with a packet offered and not taken
  int load_fill_max;

  always @(posedge clk) begin
    if (rst_n && load_watch) begin
      if (int'(dut.ack_count) >= VERDICT_LEVEL && sent.ready) load_open_full <= load_open_full + 1;
      if (sent.valid && !sent.ready) load_held <= load_held + 1;
      if (int'(dut.ack_count) > load_fill_max) load_fill_max <= int'(dut.ack_count);
      if (msgack.valid && msgack.ready) load_retired[msgack.data.qpn]++;
    end
  end

  task automatic test_echo_load(int echo_pct, int delay, int packets);
    answer_t answers[$];
    int echoes;
    int offered;
    int turn;
    bit done;
    longint started;
    for (int q = LOAD_FIRST; q < LOAD_FIRST + LOAD_QPS; q++) begin
      open_qp(q, 24'(q * 4096 + 77), 1000);
      load_retired[q] = 0;
    end
    ack_early = 1;
    load_open_full = 0;
    load_held = 0;
    load_fill_max = 0;
    echoes = 0;
    offered = 0;
    turn = 0;
    done = 0;
    started = cycle;
    load_watch = 1;
    fork
      // sender, round robin over the QPs with a send record free, which the
      // scheduler gets back as the tracker acknowledges the message
      begin
        while (offered < packets) begin
          sent_t t;
          int q;
          q = -1;
          for (int k = 0; k < LOAD_QPS && q < 0; k++) begin
            int c;
            c = LOAD_FIRST + (turn + k) % LOAD_QPS;
            if (int'(m_top[c]) - load_retired[c] < 8) q = c;
          end
          @(negedge clk);
          if (q < 0) begin
            sent.valid = 1'b0;
            @(posedge clk);
            continue;
          end
          turn = q - LOAD_FIRST + 1;
          t = '0;
          t.qpn = 12'(q);
          t.gen = m_gen[q];
          t.psn = m_next[q];
          t.msn = m_top[q];
          t.opcode = OP_WRITE;
          t.last = 1'b1;
          sent.valid = 1'b1;
          sent.data = t;
          #1;
          while (!sent.ready) begin
            @(negedge clk);
            #1;
          end
          @(posedge clk);
          m_sent(t);
          offered++;
          if ($urandom_range(0, 99) < echo_pct) begin
            answers.push_back('{due: cycle + longint'(delay), q: q, psn: 24'(t.psn + 24'd1),
                                credit: t.msn, echo: 1});
            echoes++;
          end
          answers.push_back('{due: cycle + longint'(delay), q: q, psn: 24'(t.psn + 24'd1),
                              credit: 24'(t.msn + 24'd1), echo: 0});
        end
        @(negedge clk);
        sent.valid = 1'b0;
        while (answers.size() != 0) @(posedge clk);
        done = 1;
      end
      // peer, one answer a cycle in the order the packets were taken
      begin
        while (!done) begin
          if (answers.size() != 0 && cycle >= answers[0].due) begin
            answer_t a;
            a = answers.pop_front();
            ack(a.q, a.psn, a.credit, '0, NACK_NONE, '0, a.echo, 5'(a.q % 4));
          end else begin
            @(posedge clk);
          end
        end
      end
    join
    load_watch = 0;
    ack_early = 0;
    $display("%0t: echo load, %0d %% marked, answers after %0d cycles, %0d packets and %0d echoes in %0d cycles, sent stream held %0d cycles, ACK queue at most %0d, %0d cycles at the verdict hold with the stream open",
             $time, echo_pct, delay, offered, echoes, cycle - started, load_held, load_fill_max,
             load_open_full);
    if (load_open_full != 0) begin
      fail($sformatf("ACK queue at its verdict hold for %0d cycles while the sent stream was open",
                     load_open_full));
    end
    checkpoint($sformatf("echo load, %0d %% marked", echo_pct));
    for (int q = LOAD_FIRST; q < LOAD_FIRST + LOAD_QPS; q++) close_qp(q);
  endtask

  // MAIN
  initial begin
    cfg = '0;
    cfg.us_cycles = 10'(US);
    base_cfg = '0;
    base_cfg.path_mask = 32'h1;
    base_cfg.timeout_us = 10'd1000;
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    sent.valid = 1'b0;
    sent.data = '0;
    tx_retire.valid = 1'b0;
    tx_retire.data = '0;
    sched_hold = 0;
    loss_stop = 0;
    verdict.valid = 1'b0;
    verdict.data = '0;
    bp = 0;
    timing_check = 0;
    model_off = 0;
    ack_early = 0;
    for (int i = 0; i < 64; i++) begin
      exp_cnt[i] = 0;
      obs_cnt[i] = 0;
    end
    model_reset();
    do_reset();

    test_messages();
    test_sack();
    test_pool();
    test_wrap();
    test_timeouts();
    test_timeout_age();
    test_qp_zero();
    test_credit();
    test_race();
    test_nacks();
    test_refused();
    test_refused_again();
    test_read_wait();
    test_credit_limit();
    test_race_sweep();
    test_rate(4, 800);
    for (int delay = 1; delay < 8; delay++) begin
      if (delay != 4) test_rate(delay, 100);
    end
    test_retire_burst();
    test_mass_expiry();
    test_run_merge();
    test_run_reads();
    test_run_mixed();
    test_run_edge();
    test_run_timeout();
    test_burst();
    test_loop();
    test_ack_merge();
    test_ack_wait();
    test_stale_count();
    test_stale_dead();
    test_ack_leaving();
    test_merge_credit();
    test_head_alone();
    test_ack_reach();
    test_lazy_link();
    test_link_race();
    test_ack_balance();
    test_expiry_alone();
    test_lagging_walk();
    test_sent_hold();
    test_echo_load(20, 8, 600);
    test_echo_load(50, 8, 600);
    test_reset();

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
