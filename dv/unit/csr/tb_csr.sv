module tb_csr;
  import jsl_pkg::*;

  localparam int QPS = 64;
  // Table sizes below the full ones and not powers of two, so that an index
  // check against the full sizes passes indexes the build has no entry for.
  localparam int MRS = 1000;
  localparam int PEERS = 600;
  localparam int CQS = 200;
  localparam int HALF = QPS / 2;
  localparam int WATCHDOG = 400000;

  // ADDRESSES
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_VERSION = 16'h0004;
  localparam logic [15:0] A_CTRL = 16'h0008;
  localparam logic [15:0] A_STATUS = 16'h000C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h0050;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h0054;
  localparam logic [15:0] A_QP_ERR = 16'h0058;
  localparam logic [15:0] A_CQE_ERR = 16'h005C;
  localparam logic [15:0] A_ARG0 = 16'h0100;
  localparam logic [15:0] A_CMD = 16'h0180;
  localparam logic [15:0] A_CMD_STATUS = 16'h0184;
  localparam logic [15:0] A_SQ_DB = 16'h0200;
  localparam logic [15:0] A_RQ_DB = 16'h0204;
  localparam logic [15:0] A_CQ_DB = 16'h0208;
  localparam logic [15:0] A_QP_QUERY = 16'h0210;
  localparam logic [15:0] A_QP_INFO = 16'h0214;
  localparam logic [15:0] A_CNT_CLEAR = 16'h03FC;
  localparam logic [15:0] A_CNT0 = 16'h0400;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic init_done;
  cfg_t cfg;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  jsl_cmd_if cmd[CMD_UNITS] ();
  jsl_stream_if #(.T(sq_db_t)) sq_db ();
  jsl_stream_if #(.T(ctx_op_t)) op_rq ();
  jsl_stream_if #(.T(cq_db_t)) cq_db ();
  jsl_event_if #(.T(qp_err_t)) qp_err[ERR_SOURCES] ();
  jsl_event_if #(.T(cnt_id_t)) cnt[CNT_SOURCES] ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_event_if #(.T(logic [CQ_W-1:0])) cq_irq ();
  jsl_event_if #(.T(cqe_err_t)) cqe_err[HOST_PORTS] ();

  jsl_csr #(
      .QPS  (QPS),
      .MRS  (MRS),
      .PEERS(PEERS),
      .CQS  (CQS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .init_done(init_done),
      .cfg      (cfg),
      .cmd      (cmd),
      .sq_db    (sq_db),
      .op_rq    (op_rq),
      .cq_db    (cq_db),
      .qp_err   (qp_err),
      .cnt      (cnt),
      .verdict  (verdict),
      .cq_irq   (cq_irq),
      .cqe_err  (cqe_err)
  );

  // FLAT VIEWS OF THE INTERFACE ARRAYS
  logic    [  CMD_UNITS-1:0] u_valid;
  logic    [  CMD_UNITS-1:0] u_ready;
  logic    [  CMD_UNITS-1:0] u_done;
  cmd_t                      u_cmd   [  CMD_UNITS];
  logic    [ERR_SOURCES-1:0] e_valid;
  qp_err_t                   e_data  [ERR_SOURCES];
  logic    [CNT_SOURCES-1:0] c_valid;
  cnt_id_t                   c_data  [CNT_SOURCES];

  for (genvar u = 0; u < CMD_UNITS; u++) begin : g_unit
    assign u_valid[u] = cmd[u].valid;
    assign u_cmd[u] = cmd[u].cmd;
    assign cmd[u].ready = u_ready[u];
    assign cmd[u].done = u_done[u];
  end
  for (genvar s = 0; s < ERR_SOURCES; s++) begin : g_err
    assign qp_err[s].valid = e_valid[s];
    assign qp_err[s].data  = e_data[s];
  end
  for (genvar s = 0; s < CNT_SOURCES; s++) begin : g_cnt
    assign cnt[s].valid = c_valid[s];
    assign cnt[s].data  = c_data[s];
  end
  logic     [HOST_PORTS-1:0] b_err_valid;
  cqe_err_t                  b_err_data  [HOST_PORTS];
  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_cqe_err
    assign cqe_err[p].valid = b_err_valid[p];
    assign cqe_err[p].data  = b_err_data[p];
  end

  // Inputs change 1 ns after a rising edge and outputs are sampled on the
  // falling edge, so every sample sees what the next rising edge captures.
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  int errors = 0;
  int cycles = 0;

  task automatic fail(string msg);
    $display("ERROR at %0t: %s", $time, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog: test did not finish");
  end

  // MODEL OF THE QP TABLE AND OF SOFTWARE COMMANDS
  qp_state_e m_state[QPS];
  logic [7:0] m_gen[QPS];

  typedef struct {
    cmd_op_e     op;
    logic [13:0] index;
    logic [31:0] args[32];
  } sw_cmd_t;

  sw_cmd_t sw_last;
  logic sw_open;  // software command written, not yet seen finished
  logic sw_seen;  // presented on the command ports
  logic [7:0] sw_seen_gen;

  // pending hardware errors and those run
  qp_err_t hw_pending[$];
  int hw_run;
  logic [QPN_W-1:0] hw_last_qpn;
  status_e hw_last_status;
  // A later event of one source replaces the waiting one, so the recorded
  // status may be that of any event injected for the QP and generation run.
  logic [7:0] hw_last_statuses[$];
  logic [11:0] hw_run_qpns[$];
  // QP_INFO shows a hardware error only once its run is done, so a query near the run may see
  // the state from before it
  logic hw_open;
  int hw_open_qpn;
  qp_state_e hw_open_from;
  int hw_closed_at;
  int hw_early_queries;
  // An event of an old generation is discarded as it arrives, so any event
  // that names the QP's generation must lead to a run.
  logic hw_named[QPS];

  function automatic logic legal(cmd_op_e op, qp_state_e from, logic [2:0] target);
    case (op)
      CMD_QP_CREATE: return from == QPS_NONE;
      CMD_QP_DESTROY: return from != QPS_NONE;
      CMD_QP_ATTR: return from == QPS_RTR || from == QPS_RTS;
      CMD_QP_MODIFY:
      case (target)
        3'd2: return from == QPS_RESET;
        3'd3: return from == QPS_RTR;
        3'd4: return from != QPS_NONE;
        3'd1: return from == QPS_ERROR;
        default: return 1'b0;
      endcase
      default: return 1'b0;
    endcase
  endfunction

  function automatic qp_state_e after(cmd_op_e op, qp_state_e from, logic [2:0] target);
    case (op)
      CMD_QP_CREATE: return QPS_RESET;
      CMD_QP_DESTROY: return QPS_NONE;
      CMD_QP_MODIFY: return qp_state_e'(target);
      default: return from;
    endcase
  endfunction

  function automatic logic is_qp_op(cmd_op_e op);
    return op == CMD_QP_CREATE || op == CMD_QP_MODIFY || op == CMD_QP_DESTROY || op == CMD_QP_ATTR;
  endfunction

  // expected command word, written out field by field from the argument layout
  function automatic cmd_t expect_cmd(sw_cmd_t c, logic [7:0] gen, qp_state_e state);
    cmd_t e;
    e = '0;
    e.op = c.op;
    e.cfg.state = state;
    e.cfg.max_rd = c.args[0][6:4];
    e.cfg.mtu_log2 = c.args[0][11:8];
    e.cfg.sq_log2 = c.args[0][15:12];
    e.cfg.rq_log2 = c.args[0][19:16];
    e.cfg.rq_slot_log2 = c.args[0][24:20];
    e.cfg.peer = c.args[1][9:0];
    e.cfg.send_cq = c.args[1][23:16];
    e.cfg.rqpn = c.args[2][23:0];
    e.cfg.rgen = c.args[2][31:24];
    e.cfg.pd = c.args[3][15:0];
    e.cfg.reorder_us = c.args[3][23:16];
    e.cfg.recv_cq = c.args[3][31:24];
    e.cfg.timeout_us = c.args[4][9:0];
    e.cfg.path_mask = c.args[5];
    e.cfg.send_psn = c.args[6][23:0];
    e.cfg.recv_psn = c.args[7][23:0];
    e.cfg.sq_base = {c.args[9], c.args[8]};
    e.cfg.rq_base = {c.args[11], c.args[10]};
    e.cfg.rq_lkey = c.args[12];
    if (is_qp_op(c.op)) begin
      e.qpn = c.index[11:0];
      e.gen = gen;
    end else begin
      e.cfg.state = qp_state_e'(c.args[0][2:0]);
      e.index = c.index;
    end
    if (c.op == CMD_MR_WRITE) begin
      e.mr.valid = c.args[0][0];
      e.mr.rights = c.args[0][6:4];
      e.mr.tag = c.args[1][17:0];
      e.mr.pd = c.args[2][15:0];
      e.mr.base = {c.args[4], c.args[3]};
      e.mr.len = {c.args[6][15:0], c.args[5]};
    end
    if (c.op == CMD_PEER_WRITE) begin
      e.peer.valid = c.args[0][0];
      e.peer.vlan_en = c.args[0][1];
      e.peer.ipv6 = c.args[0][2];
      e.peer.mac = {c.args[2][15:0], c.args[1]};
      e.peer.vlan_tci = c.args[3][15:0];
      e.peer.ip = {c.args[7], c.args[6], c.args[5], c.args[4]};
    end
    if (c.op == CMD_CQ_WRITE) begin
      e.cq.valid  = c.args[0][0];
      e.cq.irq_en = c.args[0][1];
      e.cq.log2   = c.args[0][12:8];
      e.cq.base   = {c.args[2], c.args[1]};
    end
    return e;
  endfunction

  // UNIT MODELS
  logic [CMD_UNITS-1:0] accepted;  // handshake seen on the falling edge
  logic [CMD_UNITS-1:0] done_armed;
  logic [CMD_UNITS-1:0] done_given;
  int done_wait[CMD_UNITS];
  logic unit_hold;  // withholds every done while set
  logic inflight;
  logic [CMD_UNITS-1:0] inflight_done;
  logic [CMD_UNITS-1:0] inflight_acc;
  cmd_t inflight_cmd;
  int presented;

  initial begin
    u_ready = '0;
    u_done = '0;
    accepted = '0;
    done_armed = '0;
    done_given = '0;
    unit_hold = 1'b0;
  end

  always @(posedge clk) begin
    #1;
    if (!rst_n) begin
      u_ready = '0;
      u_done = '0;
      done_armed = '0;
      done_given = '0;
      accepted = '0;
    end else begin
      for (int u = 0; u < CMD_UNITS; u++) begin
        u_done[u] = 1'b0;
        if (accepted[u]) begin
          accepted[u] = 1'b0;
          if (!done_given[u]) begin
            done_armed[u] = 1'b1;
            done_wait[u]  = $urandom_range(0, 12);
          end
          done_given[u] = 1'b0;
        end
        if (done_armed[u] && !unit_hold) begin
          if (done_wait[u] == 0) begin
            u_done[u] = 1'b1;
            done_armed[u] = 1'b0;
          end else begin
            done_wait[u]--;
          end
        end
        // sometimes take the command and finish it in the same cycle
        if (u_valid[u] && !u_ready[u] && !unit_hold && $urandom_range(0, 5) == 0) begin
          u_ready[u] = 1'b1;
          u_done[u] = 1'b1;
          done_given[u] = 1'b1;
        end else begin
          u_ready[u] = ($urandom_range(0, 2) == 0);
        end
      end
    end
  end

  // COMMAND PORT MONITOR
  always @(negedge clk) begin
    if (!rst_n) begin
      inflight = 1'b0;
    end else begin
      for (int u = 0; u < CMD_UNITS; u++) begin
        if (u_valid[u] && u_ready[u]) begin
          accepted[u] = 1'b1;
        end
      end
      if (|u_valid && !inflight) begin
        if (u_valid != '1) fail("command not presented on every port at once");
        inflight = 1'b1;
        inflight_done = '0;
        inflight_acc = '0;
        inflight_cmd = u_cmd[0];
        presented++;
        check_presented(u_cmd[0]);
      end
      if (inflight) begin
        for (int u = 0; u < CMD_UNITS; u++) begin
          if (u_valid[u] && u_cmd[u] !== inflight_cmd) fail("command changed while valid");
          if (u_valid[u] && u_ready[u]) inflight_acc[u] = 1'b1;
          if (u_done[u]) begin
            if (inflight_done[u]) fail($sformatf("unit %0d done twice", u));
            inflight_done[u] = 1'b1;
          end
        end
        if (inflight_done == '1) begin
          inflight = 1'b0;
          if (inflight_cmd.op == CMD_QP_ERROR) begin
            hw_open = 1'b0;
            hw_closed_at = cycles;
          end
        end
      end else if (|u_done) begin
        fail("done without a command");
      end
    end
  end

  task automatic check_presented(cmd_t c);
    if (c.op == CMD_QP_ERROR) begin
      int hit;
      hit = -1;
      if (int'(c.qpn) >= QPS) begin
        fail("hardware error run on a QP out of range");
        return;
      end
      foreach (hw_pending[i]) begin
        if (hit < 0 && hw_pending[i].qpn == c.qpn && hw_pending[i].gen == c.gen) hit = i;
      end
      if (hit < 0) fail($sformatf("QP_ERROR on QP %0d gen %0d not injected", c.qpn, c.gen));
      else begin
        hw_last_qpn = c.qpn;
        hw_last_status = hw_pending[hit].status;
        hw_last_statuses.delete();
        foreach (hw_pending[i])
        if (hw_pending[i].qpn == c.qpn && hw_pending[i].gen == c.gen)
          hw_last_statuses.push_back(8'(hw_pending[i].status));
        hw_pending.delete(hit);
      end
      if (m_gen[int'(c.qpn)] != c.gen) fail("QP_ERROR with a stale generation");
      if (m_state[int'(c.qpn)] == QPS_ERROR || m_state[int'(c.qpn)] == QPS_NONE)
        fail($sformatf("QP_ERROR run on QP %0d in state %0d", c.qpn, m_state[int'(c.qpn)]));
      if (c.cfg.state != QPS_ERROR) fail("QP_ERROR does not carry state ERROR");
      hw_open = 1'b1;
      hw_open_qpn = int'(c.qpn);
      hw_open_from = m_state[int'(c.qpn)];
      m_state[int'(c.qpn)] = QPS_ERROR;
      hw_run++;
      hw_run_qpns.push_back(12'(c.qpn));
      return;
    end
    if (!sw_open) begin
      fail($sformatf("command op %0d presented without a software write", c.op));
      return;
    end
    if (sw_seen) fail("software command presented twice");
    sw_seen = 1'b1;
    if (is_qp_op(sw_last.op)) begin
      int q;
      logic [7:0] g;
      qp_state_e s;
      q = int'(sw_last.index);
      if (!legal(sw_last.op, m_state[q], sw_last.args[0][2:0]))
        fail($sformatf("illegal op %0d from state %0d presented", sw_last.op, m_state[q]));
      g = (sw_last.op == CMD_QP_ATTR) ? m_gen[q] : m_gen[q] + 8'd1;
      s = after(sw_last.op, m_state[q], sw_last.args[0][2:0]);
      if (c !== expect_cmd(sw_last, g, s)) fail($sformatf("command word differs, op %0d", c.op));
      m_gen[q] = g;
      m_state[q] = s;
      sw_seen_gen = g;
    end else begin
      if (c !== expect_cmd(sw_last, 8'd0, QPS_NONE))
        fail($sformatf("table command differs, op %0d", c.op));
      sw_seen_gen = 8'd0;
    end
  endtask

  task automatic check_qp_err(logic [31:0] value, string what);
    logic [7:0] status;
    status = value[23:16];
    if (value[31] !== 1'b1 || value[11:0] !== hw_last_qpn || value[30:24] !== '0 ||
        value[15:12] !== '0 || !(status inside {hw_last_statuses}))
      fail($sformatf(
           "%s: QP_ERR is %h, expected QP %0d with an injected status", what, value, hw_last_qpn));
  endtask

  // APB MANAGER
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    step();
    penable = 1'b1;
    @(negedge clk);
    while (!pready) @(negedge clk);
    rdata = prdata;
    err   = pslverr;
    step();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'($urandom);
    pwdata = $urandom;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    if (err) fail($sformatf("pslverr on write to %h", addr));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("pslverr on read of %h", addr));
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== expected)
      fail($sformatf("%s: read %h from %h, expected %h", what, data, addr, expected));
  endtask

  // SOFTWARE COMMANDS
  function automatic sw_cmd_t random_cmd(cmd_op_e op, logic [13:0] index);
    sw_cmd_t c;
    c.op = op;
    c.index = index;
    for (int i = 0; i < 32; i++) c.args[i] = $urandom;
    if (op == CMD_QP_MODIFY) begin
      automatic logic [2:0] pick[8] = '{3'd2, 3'd3, 3'd4, 3'd1, 3'd2, 3'd3, 3'd0, 3'd7};
      c.args[0][2:0] = pick[$urandom_range(0, 7)];
    end
    if (is_qp_op(op)) begin
      c.args[1][9:0]   = 10'($urandom_range(0, PEERS - 1));
      c.args[1][23:16] = 8'($urandom_range(0, CQS - 1));
      c.args[3][31:24] = 8'($urandom_range(0, CQS - 1));
    end
    return c;
  endfunction

  // field 0 is the peer, 1 send_cq and 2 recv_cq
  function automatic sw_cmd_t with_table_index(sw_cmd_t c, int field, int value);
    case (field)
      0: c.args[1][9:0] = 10'(value);
      1: c.args[1][23:16] = 8'(value);
      default: c.args[3][31:24] = 8'(value);
    endcase
    return c;
  endfunction

  function automatic logic args_fit(sw_cmd_t c);
    if (c.op != CMD_QP_CREATE && c.op != CMD_QP_MODIFY) return 1'b1;
    return int'(c.args[1][9:0]) < PEERS && int'(c.args[1][23:16]) < CQS &&
        int'(c.args[3][31:24]) < CQS;
  endfunction

  task automatic wait_idle(output logic [31:0] status);
    int polls;
    polls = 0;
    do begin
      rd(A_CMD_STATUS, status);
      polls++;
      if (polls > 2000) begin
        fail("command never finished");
        return;
      end
    end while (status[0]);
  endtask

  // expected outcome, taken from the model when the command is written
  logic [3:0] exp_result;
  logic [7:0] exp_gen;
  logic expect_issue;

  task automatic issue_cmd(sw_cmd_t c);
    for (int i = 0; i < 13; i++) wr(A_ARG0 + 16'(4 * i), c.args[i]);
    expect_issue = 1'b0;
    exp_gen = 8'd0;
    if (is_qp_op(c.op)) begin
      if (int'(c.index) >= QPS || !args_fit(c)) exp_result = 4'd3;
      else if (legal(c.op, m_state[int'(c.index)], c.args[0][2:0])) begin
        exp_result = 4'd0;
        expect_issue = 1'b1;
        exp_gen = (c.op == CMD_QP_ATTR) ? m_gen[int'(c.index)] : m_gen[int'(c.index)] + 8'd1;
      end else begin
        exp_result = 4'd1;
        exp_gen = m_gen[int'(c.index)];
      end
    end else if (c.op == CMD_MR_WRITE || c.op == CMD_PEER_WRITE || c.op == CMD_CQ_WRITE) begin
      logic in_range;
      in_range = (c.op == CMD_MR_WRITE && int'(c.index) < MRS) ||
          (c.op == CMD_PEER_WRITE && int'(c.index) < PEERS) ||
          (c.op == CMD_CQ_WRITE && int'(c.index) < CQS);
      exp_result = in_range ? 4'd0 : 4'd3;
      expect_issue = in_range;
    end else if (c.op == CMD_NOP) begin
      exp_result = 4'd0;
    end else begin
      exp_result = 4'd1;
    end
    sw_last = c;
    sw_seen = 1'b0;
    sw_open = 1'b1;
    wr(A_CMD, {2'b00, c.index, 12'h0, 4'(c.op)});
  endtask

  // The arguments belong to the command from its CMD write on, so new values
  // written while it is busy must not reach it.
  task automatic rewrite_args();
    for (int i = 0; i < 13; i++) wr(A_ARG0 + 16'(4 * i), $urandom);
  endtask

  task automatic finish_cmd(sw_cmd_t c);
    logic [31:0] status;
    wait_idle(status);
    sw_open = 1'b0;
    if (status[7:4] !== exp_result)
      fail($sformatf(
           "op %0d index %0d: result %0d, expected %0d", c.op, c.index, status[7:4], exp_result));
    if (sw_seen !== expect_issue)
      fail($sformatf("op %0d: presented %0d, expected %0d", c.op, sw_seen, expect_issue));
    if (status[15:8] !== exp_gen)
      fail($sformatf("op %0d: generation %0d, expected %0d", c.op, status[15:8], exp_gen));
    if (sw_seen && status[15:8] !== sw_seen_gen)
      fail("reported generation differs from the presented one");
  endtask

  task automatic run_cmd(sw_cmd_t c);
    issue_cmd(c);
    if ($urandom_range(0, 1) == 0) rewrite_args();
    finish_cmd(c);
  endtask

  task automatic query_check(int q);
    logic [31:0] info;
    logic early;
    wr(A_QP_QUERY, 32'(q));
    rd(A_QP_INFO, info);
    if (q < QPS) begin
      early = (q == hw_open_qpn) &&
          (hw_open || (cycles - hw_closed_at < 4 && info[2:0] == 3'(hw_open_from)));
      if (hw_open && early) hw_early_queries++;
      if (early && info !== {16'h0, m_gen[q], 5'h0, 3'(hw_open_from)})
        fail($sformatf("QP_INFO of %0d is %h while its hardware error runs", q, info));
      if (!early && info !== {16'h0, m_gen[q], 5'h0, 3'(m_state[q])})
        fail($sformatf(
             "QP_INFO of %0d is %h, model state %0d gen %0d", q, info, m_state[q], m_gen[q]));
    end else if (info !== 32'h0) begin
      fail($sformatf("QP_INFO of out-of-range QP %0d is %h", q, info));
    end
  endtask

  // DOORBELL STREAMS
  sq_db_t exp_sq[$];
  cq_db_t exp_cq[$];
  ctx_op_t exp_rq[$];
  int ready_pct;  // chance in percent that a stream is ready
  int got_sq;
  int got_rq;
  int got_cq;
  logic rq_block;  // holds op_rq ready low while set

  always @(posedge clk) begin
    #1;
    sq_db.ready = rst_n && ($urandom_range(0, 99) < ready_pct);
    cq_db.ready = rst_n && ($urandom_range(0, 99) < ready_pct);
    op_rq.ready = rst_n && !rq_block && ($urandom_range(0, 99) < ready_pct);
  end

  logic sq_was_stalled;
  logic rq_was_stalled;
  logic cq_was_stalled;
  sq_db_t sq_prev;
  cq_db_t cq_prev;
  ctx_op_t rq_prev;

  always @(negedge clk) begin
    if (!rst_n) begin
      sq_was_stalled = 1'b0;
      rq_was_stalled = 1'b0;
      cq_was_stalled = 1'b0;
    end else begin
      if (sq_was_stalled && (!sq_db.valid || sq_db.data !== sq_prev))
        fail("sq_db dropped before ready");
      if (rq_was_stalled && (!op_rq.valid || op_rq.data !== rq_prev))
        fail("op_rq dropped before ready");
      if (cq_was_stalled && (!cq_db.valid || cq_db.data !== cq_prev))
        fail("cq_db dropped before ready");
      sq_was_stalled = sq_db.valid && !sq_db.ready;
      rq_was_stalled = op_rq.valid && !op_rq.ready;
      cq_was_stalled = cq_db.valid && !cq_db.ready;
      sq_prev = sq_db.data;
      rq_prev = op_rq.data;
      cq_prev = cq_db.data;
      if (sq_db.valid && sq_db.ready) begin
        got_sq++;
        if (exp_sq.size() == 0) fail("unexpected sq_db");
        else if (sq_db.data !== exp_sq.pop_front()) fail("sq_db data differs");
      end
      if (cq_db.valid && cq_db.ready) begin
        got_cq++;
        if (exp_cq.size() == 0) fail("unexpected cq_db");
        else if (cq_db.data !== exp_cq.pop_front()) fail("cq_db data differs");
      end
      if (op_rq.valid && op_rq.ready) begin
        ctx_op_t e;
        got_rq++;
        if (exp_rq.size() == 0) fail("unexpected op_rq");
        else begin
          e = exp_rq.pop_front();
          if (op_rq.data !== e)
            fail($sformatf(
                 "op_rq qpn %0d gen %0d index %0d, expected qpn %0d gen %0d index %0d",
                 op_rq.data.qpn,
                 op_rq.data.gen,
                 op_rq.data.index,
                 e.qpn,
                 e.gen,
                 e.index
                 ));
        end
      end
    end
  end

  function automatic ctx_op_t rq_op(int q, logic [7:0] gen, logic [15:0] pi);
    ctx_op_t e;
    e = '0;
    e.kind = CTX_RQ_POST;
    e.qpn = 12'(q);
    e.gen = gen;
    e.index = 24'(pi);
    return e;
  endfunction

  // Doorbells for a QP or CQ beyond the tables are dropped.
  task automatic ring(int which, int q, logic [15:0] value, logic arm);
    case (which)
      0: begin
        wr(A_SQ_DB, {4'h0, 12'(q), value});
        if (q < QPS) exp_sq.push_back('{qpn: 12'(q), pi: value});
      end
      1: begin
        // the generation is taken when the doorbell leaves, after the write
        if (q < QPS) exp_rq.push_back(rq_op(q, m_gen[q], value));
        wr(A_RQ_DB, {4'h0, 12'(q), value});
      end
      default: begin
        wr(A_CQ_DB, {arm, 7'h0, 8'(q), value});
        if (q < CQS) exp_cq.push_back('{cq: 8'(q), ci: value, arm: arm});
      end
    endcase
  endtask

  function automatic int db_size(int which);
    return (which == 2) ? CQS : QPS;
  endfunction

  function automatic int db_top(int which);
    return (which == 2) ? CQ_NUM - 1 : QP_NUM - 1;
  endfunction

  // mostly live QPs, sometimes the first index beyond the table or one above it
  function automatic int db_index(int which);
    case ($urandom_range(0, 15))
      0: return db_size(which);
      1: return $urandom_range(db_size(which) + 1, db_top(which));
      default: return $urandom_range(0, QPS - 1);
    endcase
  endfunction

  task automatic drain_doorbells();
    int waited;
    waited = 0;
    while ((exp_sq.size() != 0 || exp_rq.size() != 0 || exp_cq.size() != 0) && waited < 5000) begin
      step();
      waited++;
    end
    if (waited >= 5000) fail("doorbells not delivered");
  endtask

  // EVENT SOURCES AND COUNTER MODEL
  logic [31:0] m_cnt[CNT_IDS];
  logic events_on;
  logic errors_on;
  logic burst_on;
  int burst_step;
  logic stale_on;
  int stale_step;
  logic [HOST_PORTS-1:0] b_err_next;
  cqe_err_t b_err_next_data[HOST_PORTS];
  logic m_irq_cq;
  logic cq_pulse;
  int err_gap[ERR_SOURCES];
  logic inject_on;  // one event on source 0 at the next edge
  qp_err_t inject_event;

  initial begin
    e_valid = '0;
    c_valid = '0;
    verdict.valid = 1'b0;
    verdict.data = '0;
    cq_irq.valid = 1'b0;
    cq_irq.data = '0;
    events_on = 1'b0;
    errors_on = 1'b0;
    burst_on = 1'b0;
    burst_step = 0;
    stale_on = 1'b0;
    stale_step = 0;
    b_err_next = '0;
    cq_pulse = 1'b0;
    inject_on = 1'b0;
    inject_event = '0;
    for (int q = 0; q < QPS; q++) hw_named[q] = 1'b0;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      e_data[s]  = '0;
      err_gap[s] = 0;
    end
    for (int s = 0; s < CNT_SOURCES; s++) c_data[s] = '0;
  end

  always @(posedge clk) begin
    #1;
    c_valid = '0;
    e_valid = '0;
    verdict.valid = 1'b0;
    cq_irq.valid = cq_pulse;
    if (rst_n && events_on) begin
      for (int s = 0; s < CNT_SOURCES; s++) begin
        if ($urandom_range(0, 3) == 0) begin
          c_valid[s] = 1'b1;
          // ids bunch up so that several sources hit one counter in a cycle
          c_data[s] = ($urandom_range(0, 1) == 0) ? cnt_id_t'($urandom_range(48, 51)) :
              cnt_id_t'($urandom);
          m_cnt[c_data[s]]++;
        end
      end
      if ($urandom_range(0, 2) == 0) begin
        verdict_t v;
        v = '0;
        v.kind = ($urandom_range(0, 3) != 0) ? CTX_PKT : ctx_kind_e'($urandom_range(1, 5));
        v.decision = decision_e'($urandom_range(0, 2));
        v.cause = (v.decision == VD_DUP) ? DROP_DUPLICATE : drop_e'($urandom_range(1, 35));
        v.qpn = 12'($urandom);
        verdict.data = v;
        verdict.valid = 1'b1;
        if (v.kind == CTX_PKT) begin
          if (v.decision == VD_ACCEPT) m_cnt[CNT_RX_PKTS]++;
          else m_cnt[v.cause]++;
        end
      end
      if ($urandom_range(0, 30) == 0) begin
        cq_irq.valid = 1'b1;
        cq_irq.data = 8'($urandom);
        m_irq_cq = 1'b1;
      end
    end
    if (rst_n && errors_on) begin
      for (int s = 0; s < ERR_SOURCES; s++) begin
        if (err_gap[s] > 0) err_gap[s]--;
        else if ($urandom_range(0, 20) == 0) begin
          qp_err_t ev;
          int q;
          q = HALF + $urandom_range(0, HALF - 1);
          ev.qpn = 12'(q);
          ev.gen = ($urandom_range(0, 3) != 0) ? m_gen[q] : 8'($urandom);
          ev.status = status_e'($urandom_range(1, 7));
          e_valid[s] = 1'b1;
          e_data[s] = ev;
          hw_pending.push_back(ev);
          if (ev.gen == m_gen[q]) hw_named[q] = 1'b1;
          err_gap[s] = $urandom_range(40, 120);
        end
      end
    end
    // every source, every cycle, cycling over the upper half
    if (rst_n && burst_on) begin
      for (int s = 0; s < ERR_SOURCES; s++) begin
        qp_err_t ev;
        int q;
        q = HALF + ((burst_step + 5 * s) % HALF);
        ev.qpn = 12'(q);
        ev.gen = (s == 0 || $urandom_range(0, 1) == 0) ? m_gen[q] : m_gen[q] - 8'd1;
        ev.status = status_e'($urandom_range(1, 7));
        e_valid[s] = 1'b1;
        e_data[s] = ev;
        hw_pending.push_back(ev);
        if (ev.gen == m_gen[q]) hw_named[q] = 1'b1;
      end
      burst_step++;
    end
    // one source, each QP of the upper half with its generation and then with
    // the one before, so old events meet waiting live ones
    if (rst_n && stale_on) begin
      qp_err_t ev;
      int q;
      q = HALF + (stale_step % HALF);
      ev.qpn = 12'(q);
      ev.gen = (stale_step < HALF) ? m_gen[q] : m_gen[q] - 8'd1;
      ev.status = status_e'($urandom_range(1, 7));
      e_valid[1] = 1'b1;
      e_data[1] = ev;
      hw_pending.push_back(ev);
      if (ev.gen == m_gen[q]) hw_named[q] = 1'b1;
      stale_step++;
    end
    if (rst_n && inject_on) begin
      e_valid[0] = 1'b1;
      e_data[0] = inject_event;
      hw_pending.push_back(inject_event);
      if (inject_event.gen == m_gen[int'(inject_event.qpn)]) hw_named[int'(inject_event.qpn)] = 1'b1;
      inject_on = 1'b0;
    end
    b_err_valid = b_err_next;
    for (int p = 0; p < HOST_PORTS; p++) b_err_data[p] = b_err_next_data[p];
    b_err_next = '0;
  end

  always @(negedge clk) begin
    if (rst_n && verdict.hold !== 1'b0) fail("verdict hold raised");
  end

  task automatic check_counters(string what);
    logic [31:0] value;
    events_on = 1'b0;
    steps(4);
    m_cnt[CNT_QP_ERRORS] = m_cnt[CNT_QP_ERRORS];
    for (int id = 0; id < CNT_IDS; id++) begin
      rd(A_CNT0 + 16'(4 * id), value);
      if (value !== m_cnt[id])
        fail($sformatf("%s: counter %0d is %0d, expected %0d", what, id, value, m_cnt[id]));
    end
  endtask

  // REGISTER TABLE
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_t;

  reg_t rw_regs[$];

  initial begin
    rw_regs = '{
        '{16'h0008, 32'h0, 32'h1},
        '{16'h0010, 32'd4791, 32'hFFFF},
        '{16'h0014, 32'h0, 32'hFFFF_FFFF},
        '{16'h0018, 32'h0, 32'hFFFF},
        '{16'h001C, 32'h0, 32'hFFFF_FFFF},
        '{16'h0020, 32'h0, 32'hFFFF_FFFF},
        '{16'h0024, 32'h0, 32'hFFFF_FFFF},
        '{16'h0028, 32'h0, 32'hFFFF_FFFF},
        '{16'h002C, 32'h0, 32'hFFFF_FFFF},
        '{16'h0030, 32'd64, 32'hFF},
        '{16'h0034, 32'd12, 32'h3F},
        '{16'h0038, 32'd8, 32'hFF},
        '{16'h003C, 32'd768, 32'hFFFF},
        '{16'h0040, 32'd384, 32'h3FF},
        '{16'h0044, 32'd128, 32'h3FF},
        '{16'h0048, 32'd4, 32'hF},
        '{16'h004C, 32'd100, 32'hFFFF},
        '{16'h0054, 32'h0, 32'h7}
    };
    for (int i = 0; i < 32; i++) rw_regs.push_back('{16'h0100 + 16'(4 * i), 32'h0, 32'hFFFF_FFFF});
  end

  function automatic logic [31:0] cfg_word(logic [15:0] addr);
    case (addr)
      16'h0008: return 32'(cfg.enable);
      16'h0010: return 32'(cfg.udp_dport);
      16'h0014: return cfg.local_mac[31:0];
      16'h0018: return 32'(cfg.local_mac[47:32]);
      16'h001C: return cfg.local_ip4;
      16'h0020: return cfg.local_ip6[31:0];
      16'h0024: return cfg.local_ip6[63:32];
      16'h0028: return cfg.local_ip6[95:64];
      16'h002C: return cfg.local_ip6[127:96];
      16'h0030: return 32'(cfg.ip_ttl);
      16'h0034: return 32'(cfg.steer_bit);
      16'h0038: return 32'(cfg.ack_count);
      16'h003C: return 32'(cfg.ack_delay);
      16'h0040: return 32'(cfg.us_cycles);
      16'h0044: return 32'(cfg.rx_reserve);
      16'h0048: return 32'(cfg.strike_limit);
      16'h004C: return 32'(cfg.probe_us);
      default:  return 32'hDEAD_BEEF;
    endcase
  endfunction

  task automatic check_registers();
    logic [31:0] value;
    logic [31:0] old;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] bytes;
    logic err;
    automatic
    logic [15:0]
    unmapped[] = '{
        16'h0060,
        16'h00FC,
        16'h0188,
        16'h01FC,
        16'h020C,
        16'h0218,
        16'h03F8,
        16'h0500,
        16'hFFFC,
        16'h0002,
        16'h0101,
        16'h0403
    };

    // reset values and read/write masks
    foreach (rw_regs[i]) begin
      rd_expect(rw_regs[i].addr, rw_regs[i].reset, "reset value");
      if (rw_regs[i].addr < 16'h0054 && cfg_word(rw_regs[i].addr) !== rw_regs[i].reset)
        fail($sformatf("cfg field of %h not at reset", rw_regs[i].addr));
    end
    foreach (rw_regs[i]) begin
      wr(rw_regs[i].addr, 32'hFFFF_FFFF);
      rd_expect(rw_regs[i].addr, rw_regs[i].mask, "all ones");
      value = $urandom;
      wr(rw_regs[i].addr, value);
      rd_expect(rw_regs[i].addr, value & rw_regs[i].mask, "random");
      if (rw_regs[i].addr < 16'h0054 && cfg_word(rw_regs[i].addr) !== (value & rw_regs[i].mask))
        fail($sformatf("cfg field of %h does not follow the register", rw_regs[i].addr));
      // byte strobes
      old   = value & rw_regs[i].mask;
      data  = $urandom;
      strb  = 4'($urandom);
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      apb(1'b1, rw_regs[i].addr, data, strb, value, err);
      if (err) fail("pslverr on a strobed write");
      rd_expect(rw_regs[i].addr, ((old & ~bytes) | (data & bytes)) & rw_regs[i].mask,
                "strobed write");
      wr(rw_regs[i].addr, rw_regs[i].reset);
    end

    // read-only registers ignore writes
    rd_expect(A_ID, 32'h4A53_4C31, "ID");
    rd_expect(A_VERSION, 32'h0001_0000, "VERSION");
    wr(A_ID, 32'h1234_5678);
    wr(A_VERSION, 32'h1234_5678);
    wr(A_STATUS, 32'h0);
    wr(A_QP_ERR, 32'hFFFF_FFFF);
    wr(A_CQE_ERR, 32'hFFFF_FFFF);
    wr(A_CMD_STATUS, 32'hFFFF_FFFF);
    wr(A_QP_INFO, 32'hFFFF_FFFF);
    wr(A_CNT0 + 16'd8, 32'h1234);
    rd_expect(A_ID, 32'h4A53_4C31, "ID after write");
    rd_expect(A_VERSION, 32'h0001_0000, "VERSION after write");
    rd_expect(A_STATUS, 32'h1, "STATUS after write");
    rd_expect(A_QP_ERR, 32'h0, "QP_ERR after write");
    rd_expect(A_CQE_ERR, 32'h0, "CQE_ERR after write");
    rd_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS reset value");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    rd_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after a clear");
    rd_expect(A_CMD_STATUS, 32'h20, "CMD_STATUS after write");
    rd_expect(A_QP_INFO, 32'h0, "QP_INFO after write");
    rd_expect(A_CNT0 + 16'd8, 32'h0, "counter after write");

    // write-only registers read zero
    rd_expect(A_CMD, 32'h0, "CMD read");
    rd_expect(A_SQ_DB, 32'h0, "SQ_DB read");
    rd_expect(A_RQ_DB, 32'h0, "RQ_DB read");
    rd_expect(A_CQ_DB, 32'h0, "CQ_DB read");
    rd_expect(A_QP_QUERY, 32'h0, "QP_QUERY read");
    rd_expect(A_CNT_CLEAR, 32'h0, "CNT_CLEAR read");

    // unmapped addresses
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], 32'h0, 4'h0, value, err);
      if (!err || value !== 32'h0)
        fail($sformatf("read of unmapped %h: err %0d data %h", unmapped[i], err, value));
      apb(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, value, err);
      if (!err) fail($sformatf("write to unmapped %h without pslverr", unmapped[i]));
    end
    foreach (rw_regs[i]) rd_expect(rw_regs[i].addr, rw_regs[i].reset, "after unmapped writes");
  endtask

  // RESET WITH AN ACCESS WAITING
  // The manager holds an access to ID through reset; it must wait while
  // reset is asserted and complete in the first cycle after it.
  task automatic reset_with_access(int length, logic write);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = write ? A_CTRL : A_ID;
    pwdata = 32'h1;
    pstrb = write ? 4'hF : 4'h0;
    step();
    penable = 1'b1;
    repeat (length) begin
      @(negedge clk);
      if (pready) fail("pready high in reset");
      if (|u_valid || sq_db.valid || op_rq.valid || cq_db.valid) fail("a port is valid in reset");
      step();
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (!pready) fail("access not answered in the first cycle after reset");
    if (!write && prdata !== 32'h4A53_4C31)
      fail($sformatf("ID in the first cycle after reset is %h", prdata));
    if (pslverr) fail("pslverr in the first cycle after reset");
    step();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    if (write && cfg.enable !== 1'b1) fail("write in the first cycle after reset lost");
    // model state after reset
    for (int q = 0; q < QPS; q++) begin
      m_state[q] = QPS_NONE;
      m_gen[q]   = 8'd0;
    end
    for (int id = 0; id < CNT_IDS; id++) m_cnt[id] = '0;
    exp_sq.delete();
    exp_rq.delete();
    exp_cq.delete();
    hw_pending.delete();
    m_irq_cq = 1'b0;
    sw_open  = 1'b0;
  endtask

  task automatic wait_sweep();
    logic [31:0] value;
    int polls;
    polls = 0;
    do begin
      rd(A_STATUS, value);
      polls++;
    end while (value[0] !== 1'b1 && polls < 5000);
    if (value[0] !== 1'b1) fail("init sweep never finished");
    if (init_done !== 1'b1) fail("init_done low after STATUS[0] rose");
  endtask

  // TEST SEQUENCE
  initial begin
    logic [31:0] value;
    logic [31:0] status;
    sw_cmd_t c;
    int q;
    int start;
    int which;
    int plain;  // cycles of an access without wait states
    automatic int edges[3] = '{-1, 0, 1};

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rst_n = 1'b0;
    ready_pct = 70;
    rq_block = 1'b0;
    sw_open = 1'b0;
    hw_run = 0;
    hw_open = 1'b0;
    hw_open_qpn = -1;
    hw_closed_at = -100;
    hw_early_queries = 0;
    presented = 0;
    got_sq = 0;
    got_rq = 0;
    got_cq = 0;
    m_irq_cq = 1'b0;
    steps(3);

    // first cycle after reset, then the sweep
    reset_with_access(4, 1'b0);
    rd(A_STATUS, value);
    if (value !== 32'h0) fail("STATUS shows the sweep done too early");
    if (init_done !== 1'b0) fail("init_done high during the sweep");
    rd_expect(A_CMD_STATUS, 32'h1, "busy during the sweep");
    wr(A_CMD, 32'h0);
    rd_expect(A_CMD_STATUS, 32'h21, "CMD during the sweep");
    wait_sweep();
    rd_expect(A_CMD_STATUS, 32'h20, "after the sweep");

    // registers
    check_registers();
    for (q = 0; q < QPS + 2; q += 7) query_check(q);

    // directed lifecycle on QP 3
    c = random_cmd(CMD_QP_CREATE, 14'd3);
    run_cmd(c);
    c = random_cmd(CMD_QP_CREATE, 14'd3);
    run_cmd(c);
    c = random_cmd(CMD_QP_MODIFY, 14'd3);
    c.args[0][2:0] = 3'd3;
    run_cmd(c);
    c.args[0][2:0] = 3'd2;
    run_cmd(c);
    c.args[0][2:0] = 3'd3;
    run_cmd(c);
    c = random_cmd(CMD_QP_ATTR, 14'd3);
    run_cmd(c);
    c = random_cmd(CMD_QP_MODIFY, 14'd3);
    c.args[0][2:0] = 3'd4;
    run_cmd(c);
    c = random_cmd(CMD_QP_ATTR, 14'd3);
    run_cmd(c);
    c.op = CMD_QP_MODIFY;
    c.args[0][2:0] = 3'd1;
    run_cmd(c);
    c = random_cmd(CMD_QP_DESTROY, 14'd3);
    run_cmd(c);
    run_cmd(c);
    query_check(3);
    run_cmd(random_cmd(CMD_QP_CREATE, 14'(QPS)));
    run_cmd(random_cmd(CMD_NOP, 14'd0));
    run_cmd(random_cmd(CMD_QP_ERROR, 14'd3));
    run_cmd(random_cmd(cmd_op_e'(4'd12), 14'd3));

    // table indexes around the build's sizes and the full ones
    foreach (edges[i]) begin
      run_cmd(random_cmd(CMD_MR_WRITE, 14'(MRS + edges[i])));
      run_cmd(random_cmd(CMD_PEER_WRITE, 14'(PEERS + edges[i])));
      run_cmd(random_cmd(CMD_CQ_WRITE, 14'(CQS + edges[i])));
    end
    run_cmd(random_cmd(CMD_MR_WRITE, 14'(MR_NUM - 1)));
    run_cmd(random_cmd(CMD_PEER_WRITE, 14'(PEER_NUM - 1)));
    run_cmd(random_cmd(CMD_PEER_WRITE, 14'(PEER_NUM)));
    run_cmd(random_cmd(CMD_CQ_WRITE, 14'(CQ_NUM - 1)));
    run_cmd(random_cmd(CMD_CQ_WRITE, 14'(CQ_NUM)));

    // peer and CQs of a new QP around the build's sizes
    foreach (edges[i]) begin
      for (int field = 0; field < 3; field++) begin
        c = with_table_index(random_cmd(CMD_QP_CREATE, 14'd4), field,
                             ((field == 0) ? PEERS : CQS) + edges[i]);
        run_cmd(c);
        query_check(4);
        if (m_state[4] != QPS_NONE) run_cmd(random_cmd(CMD_QP_DESTROY, 14'd4));
      end
    end

    // and of a live one, at the full size's last entry
    run_cmd(random_cmd(CMD_QP_CREATE, 14'd4));
    for (int field = 0; field < 3; field++) begin
      c = random_cmd(CMD_QP_MODIFY, 14'd4);
      c.args[0][2:0] = 3'd2;
      run_cmd(with_table_index(c, field, (field == 0) ? PEER_NUM - 1 : CQ_NUM - 1));
      query_check(4);
    end
    c = random_cmd(CMD_QP_MODIFY, 14'd4);
    c.args[0][2:0] = 3'd2;
    run_cmd(c);
    c.args[0][2:0] = 3'd3;
    run_cmd(with_table_index(c, 2, CQS));
    query_check(4);
    run_cmd(random_cmd(CMD_QP_DESTROY, 14'd4));

    // write while busy
    unit_hold = 1'b1;
    c = random_cmd(CMD_QP_CREATE, 14'd5);
    for (int i = 0; i < 13; i++) wr(A_ARG0 + 16'(4 * i), c.args[i]);
    sw_last = c;
    sw_seen = 1'b0;
    sw_open = 1'b1;
    wr(A_CMD, {2'b00, c.index, 12'h0, 4'(c.op)});
    steps(5);
    wr(A_CMD, {2'b00, 14'd6, 12'h0, 4'(CMD_QP_CREATE)});
    rd(A_CMD_STATUS, status);
    if (status[0] !== 1'b1 || status[7:4] !== 4'd2)
      fail($sformatf("write while busy gave %h", status));
    unit_hold = 1'b0;
    wait_idle(status);
    sw_open = 1'b0;
    if (status[7:4] !== 4'd0 || status[15:8] !== 8'd1)
      fail($sformatf("held command finished with %h", status));
    query_check(6);

    // random commands with counters, doorbells and backpressure
    events_on = 1'b1;
    for (int n = 0; n < 400; n++) begin
      int kind;
      int field;
      kind = $urandom_range(0, 99);
      if (n % 100 == 50) ready_pct = 10;
      if (n % 100 == 80) ready_pct = 70;
      if (kind < 60) begin
        automatic cmd_op_e ops[4] = '{CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR};
        c = random_cmd(ops[$urandom_range(0, 3)], 14'($urandom_range(0, QPS)));
        if ($urandom_range(0, 7) == 0) begin
          field = $urandom_range(0, 2);
          c = with_table_index(c, field, (field == 0) ? $urandom_range(PEERS, PEER_NUM - 1) :
                                   $urandom_range(CQS, CQ_NUM - 1));
        end
        run_cmd(c);
      end else if (kind < 68) begin
        automatic cmd_op_e ops[3] = '{CMD_MR_WRITE, CMD_PEER_WRITE, CMD_CQ_WRITE};
        run_cmd(random_cmd(ops[$urandom_range(0, 2)], 14'($urandom_range(0, 1100))));
      end else if (kind < 95) begin
        which = $urandom_range(0, 2);
        ring(which, db_index(which), 16'($urandom), 1'($urandom));
      end else begin
        query_check($urandom_range(0, QPS));
      end
    end
    ready_pct = 70;
    drain_doorbells();
    check_counters("random phase");
    for (q = 0; q < QPS; q++) query_check(q);

    // doorbell queue full stretches the access
    ready_pct = 0;
    steps(2);
    for (int i = 0; i < 7; i++) ring(i % 3, i, 16'(100 + i), 1'b1);
    ring(0, 10, 16'd200, 1'b0);
    start = cycles;
    fork
      begin
        ring(0, 20, 16'd300, 1'b0);
      end
      begin
        steps(30);
        ready_pct = 60;
      end
    join
    if (cycles - start < 30) fail("doorbell write to a full queue did not wait");
    drain_doorbells();

    // doorbells beyond the tables take no room and keep the order of the others
    ready_pct = 0;
    steps(2);
    start = cycles;
    rd(A_ID, value);
    plain = cycles - start;
    for (which = 0; which < 3; which++) begin
      start = cycles;
      ring(which, db_size(which) - 1, 16'h5000, 1'b1);
      ring(which, db_size(which), 16'h5001, 1'b1);
      ring(which, db_size(which) + 1, 16'h5002, 1'b0);
      ring(which, db_top(which), 16'h5003, 1'b1);
      ring(which, 0, 16'h5004, 1'b1);
      ring(which, db_size(which), 16'h5005, 1'b1);
      ring(which, 1, 16'h5006, 1'b0);
      ring(which, db_top(which), 16'h5007, 1'b1);
      ring(which, 2, 16'h5008, 1'b1);
      if (cycles - start != 9 * plain)
        fail($sformatf("doorbells beyond the tables held the writes for %0d cycles",
                       cycles - start - 9 * plain));
    end

    // a dropped doorbell still waits on a full queue
    for (which = 0; which < 3; which += 2) begin
      start = cycles;
      fork
        begin
          ring(which, db_size(which), 16'h5009, 1'b1);
        end
        begin
          steps(30);
          ready_pct = 60;
        end
      join
      if (cycles - start < 30) fail("doorbell beyond the table did not wait on a full queue");
      drain_doorbells();
      if (which == 0) begin
        ready_pct = 0;
        steps(2);
        for (int i = 0; i < 4; i++) ring(2, 3 + i, 16'(16'h5010 + i), 1'b0);
      end
    end
    ready_pct = 70;
    drain_doorbells();

    // doorbells stay in APB order against a command
    q = 9;
    c = random_cmd(CMD_QP_CREATE, 14'(q));
    if (m_state[q] != QPS_NONE) begin
      run_cmd(random_cmd(CMD_QP_DESTROY, 14'(q)));
      c = random_cmd(CMD_QP_CREATE, 14'(q));
    end
    rq_block = 1'b1;
    steps(2);
    ring(1, q, 16'h0A0A, 1'b0);
    unit_hold = 1'b1;
    for (int i = 0; i < 13; i++) wr(A_ARG0 + 16'(4 * i), c.args[i]);
    sw_last = c;
    sw_seen = 1'b0;
    sw_open = 1'b1;
    wr(A_CMD, {2'b00, c.index, 12'h0, 4'(c.op)});
    rewrite_args();
    if (sw_seen) fail("command overtook an older RQ doorbell");
    rq_block = 1'b0;
    steps(20);
    if (!sw_seen) fail("command not presented after the doorbell left");
    // generation after the command, taken when the command finishes
    exp_rq.push_back(rq_op(q, m_gen[q], 16'h0B0B));
    wr(A_RQ_DB, {4'h0, 12'(q), 16'h0B0B});
    steps(20);
    if (exp_rq.size() != 1) fail("RQ doorbell passed a busy command");
    unit_hold = 1'b0;
    wait_idle(status);
    sw_open = 1'b0;
    drain_doorbells();

    // hardware errors against live QPs in the upper half
    for (q = HALF; q < QPS; q++) begin
      if (m_state[q] == QPS_NONE) run_cmd(random_cmd(CMD_QP_CREATE, 14'(q)));
      if (m_state[q] == QPS_ERROR) begin
        c = random_cmd(CMD_QP_MODIFY, 14'(q));
        c.args[0][2:0] = 3'd1;
        run_cmd(c);
      end
      if (q % 3 == 0) begin
        c = random_cmd(CMD_QP_MODIFY, 14'(q));
        c.args[0][2:0] = 3'd2;
        run_cmd(c);
      end
    end
    wr(A_IRQ_STATUS, 32'h3);
    m_irq_cq = 1'b0;
    rd_expect(A_QP_ERR, 32'h0, "QP_ERR before errors");
    hw_run = 0;
    hw_run_qpns.delete();
    begin
      logic live_before[QPS];
      int   expect_run;
      for (int i = 0; i < QPS; i++)
      live_before[i] = (m_state[i] != QPS_NONE && m_state[i] != QPS_ERROR);
      errors_on = 1'b1;
      events_on = 1'b1;
      for (int n = 0; n < 150; n++) begin
        // now and then wait for a run, so that some queries meet one
        if (n % 10 == 0) for (int k = 0; k < 300 && !hw_open; k++) step();
        if (hw_open) query_check(hw_open_qpn);
        else if ($urandom_range(0, 3) == 0) query_check($urandom_range(0, QPS - 1));
        else begin
          automatic cmd_op_e ops[4] = '{CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR};
          run_cmd(random_cmd(ops[$urandom_range(0, 3)], 14'($urandom_range(0, HALF - 1))));
        end
      end
      errors_on = 1'b0;
      steps(300);
      // every live QP named with its generation was run exactly once
      expect_run = 0;
      for (int i = HALF; i < QPS; i++) begin
        logic named;
        int   runs;
        named = 1'b0;
        runs  = 0;
        foreach (hw_run_qpns[k]) if (hw_run_qpns[k] == 12'(i)) runs++;
        if (live_before[i]) begin
          named = hw_named[i];
          if (runs > 1) fail($sformatf("QP %0d moved to ERROR %0d times", i, runs));
          if (named && runs == 0)
            fail($sformatf("error on live QP %0d with its generation was dropped", i));
        end
        expect_run += runs;
      end
      if (expect_run != hw_run) fail("run count mismatch");
      $display("hardware errors run: %0d, queries during a run: %0d", hw_run, hw_early_queries);
      if (hw_run == 0) fail("no hardware error was run");
      if (hw_early_queries == 0) fail("no QP_INFO query met a hardware error run");
      m_cnt[CNT_QP_ERRORS] += 32'(hw_run);
    end
    check_counters("error phase");
    rd(A_QP_ERR, value);
    check_qp_err(value, "error phase");
    rd_expect(A_QP_ERR, {1'b0, value[30:0]}, "QP_ERR after read");
    for (q = 0; q < QPS; q++) query_check(q);

    // a burst of one event per source per cycle, many for each QP
    for (q = HALF; q < QPS; q++) begin
      if (m_state[q] == QPS_ERROR) begin
        c = random_cmd(CMD_QP_MODIFY, 14'(q));
        c.args[0][2:0] = 3'd1;
        run_cmd(c);
      end
      hw_named[q] = 1'b0;
    end
    hw_run = 0;
    hw_run_qpns.delete();
    hw_pending.delete();
    begin
      logic live_before[QPS];
      int   quiet;
      int   last_run;
      for (int i = 0; i < QPS; i++)
      live_before[i] = (m_state[i] != QPS_NONE && m_state[i] != QPS_ERROR);
      burst_step = 0;
      burst_on   = 1'b1;
      steps(3 * HALF);
      burst_on = 1'b0;
      quiet = 0;
      last_run = -1;
      while (quiet < 2000) begin
        step();
        if (hw_run == last_run) quiet++;
        else quiet = 0;
        last_run = hw_run;
      end
      for (int i = HALF; i < QPS; i++) begin
        int   runs;
        logic named;
        runs  = 0;
        named = 1'b0;
        foreach (hw_run_qpns[k]) if (hw_run_qpns[k] == 12'(i)) runs++;
        named = hw_named[i];
        if (live_before[i] && named && runs != 1)
          fail($sformatf("burst: live QP %0d moved to ERROR %0d times", i, runs));
        if (!live_before[i] && runs != 0) fail($sformatf("burst: QP %0d not live but run", i));
      end
      $display("burst of %0d events: %0d run", 4 * burst_step, hw_run);
      if (hw_run < HALF / 2) fail("burst: too few QPs were live");
      m_cnt[CNT_QP_ERRORS] += 32'(hw_run);
      check_counters("burst");
    end
    rd(A_QP_ERR, value);
    check_qp_err(value, "burst");
    for (q = 0; q < QPS; q++) query_check(q);

    // old-generation events behind waiting live ones
    for (q = HALF; q < QPS; q++) begin
      if (m_state[q] == QPS_NONE) run_cmd(random_cmd(CMD_QP_CREATE, 14'(q)));
      if (m_state[q] == QPS_ERROR) begin
        c = random_cmd(CMD_QP_MODIFY, 14'(q));
        c.args[0][2:0] = 3'd1;
        run_cmd(c);
      end
      hw_named[q] = 1'b0;
    end
    hw_run = 0;
    hw_run_qpns.delete();
    hw_pending.delete();
    begin
      int quiet;
      int last_run;
      stale_step = 0;
      stale_on   = 1'b1;
      steps(2 * HALF);
      stale_on = 1'b0;
      quiet = 0;
      last_run = -1;
      while (quiet < 2000) begin
        step();
        if (hw_run == last_run) quiet++;
        else quiet = 0;
        last_run = hw_run;
      end
      for (int i = HALF; i < QPS; i++) begin
        int runs;
        runs = 0;
        foreach (hw_run_qpns[k]) if (hw_run_qpns[k] == 12'(i)) runs++;
        if (!hw_named[i]) fail($sformatf("old generation: QP %0d was not named", i));
        if (runs != 1) fail($sformatf("old generation: live QP %0d moved to ERROR %0d times", i, runs));
      end
      $display("old-generation events: %0d QPs run", hw_run);
      m_cnt[CNT_QP_ERRORS] += 32'(hw_run);
      check_counters("old generation");
    end
    rd(A_QP_ERR, value);
    check_qp_err(value, "old generation");
    for (q = 0; q < QPS; q++) query_check(q);

    // commands held behind a hardware error run, arguments rewritten meanwhile
    q = 7;
    if (m_state[q] != QPS_NONE) run_cmd(random_cmd(CMD_QP_DESTROY, 14'(q)));
    run_cmd(random_cmd(CMD_QP_CREATE, 14'(q)));
    c = random_cmd(CMD_QP_MODIFY, 14'(q));
    c.args[0][2:0] = 3'd2;
    run_cmd(c);
    begin
      automatic cmd_op_e ops[5] = '{
          CMD_QP_MODIFY, CMD_MR_WRITE, CMD_PEER_WRITE, CMD_CQ_WRITE, CMD_QP_ATTR
      };
      foreach (ops[i]) begin
        int victim;
        int waited;
        victim = HALF + i;
        if (m_state[victim] == QPS_NONE) run_cmd(random_cmd(CMD_QP_CREATE, 14'(victim)));
        if (m_state[victim] == QPS_ERROR) begin
          c = random_cmd(CMD_QP_MODIFY, 14'(victim));
          c.args[0][2:0] = 3'd1;
          run_cmd(c);
        end
        unit_hold = 1'b1;
        inject_event = '{
            qpn: 12'(victim),
            gen: m_gen[victim],
            status: status_e'($urandom_range(1, 7))
        };
        inject_on = 1'b1;
        waited = 0;
        while (!hw_open && waited < 100) begin
          step();
          waited++;
        end
        if (!hw_open) fail("held hardware error not presented");
        case (ops[i])
          CMD_QP_MODIFY: begin
            c = random_cmd(CMD_QP_MODIFY, 14'(q));
            c.args[0][2:0] = 3'd3;
          end
          CMD_MR_WRITE: c = random_cmd(CMD_MR_WRITE, 14'($urandom_range(0, MRS - 1)));
          CMD_PEER_WRITE: c = random_cmd(CMD_PEER_WRITE, 14'($urandom_range(0, PEERS - 1)));
          CMD_CQ_WRITE: c = random_cmd(CMD_CQ_WRITE, 14'($urandom_range(0, CQS - 1)));
          default: c = random_cmd(ops[i], 14'(q));
        endcase
        issue_cmd(c);
        rewrite_args();
        if (sw_seen) fail("command started while a hardware error run was held");
        unit_hold = 1'b0;
        finish_cmd(c);
        if (!expect_issue) fail("held command was not meant to reach the units");
        hw_named[victim] = 1'b0;
        m_cnt[CNT_QP_ERRORS]++;
      end
      rd(A_QP_ERR, value);
      check_qp_err(value, "held commands");
      check_counters("held commands");
    end

    // CQE write errors, one port and then both in one cycle
    rd_expect(A_CQE_ERR, 32'h0, "CQE_ERR before errors");
    b_err_next_data[0] = '{cq: 8'h12, index: 16'h3456};
    b_err_next[0] = 1'b1;
    steps(4);
    m_cnt[CNT_CQE_ERRORS]++;
    rd_expect(A_CQE_ERR, {1'b1, 7'h0, 16'h3456, 8'h12}, "CQE_ERR on port 0");
    rd_expect(A_CQE_ERR, {1'b0, 7'h0, 16'h3456, 8'h12}, "CQE_ERR after read");
    b_err_next_data[0] = '{cq: 8'h21, index: 16'h0001};
    b_err_next_data[1] = '{cq: 8'h43, index: 16'h00FF};
    b_err_next = 2'b11;
    steps(4);
    m_cnt[CNT_CQE_ERRORS] += 2;
    rd_expect(A_CQE_ERR, {1'b1, 7'h0, 16'h00FF, 8'h43}, "CQE_ERR on both ports");
    check_counters("CQE errors");

    // interrupts
    rd_expect(A_IRQ_STATUS, {29'h0, 2'b11, m_irq_cq}, "IRQ_STATUS");
    if (irq !== 1'b0) fail("irq without enable");
    wr(A_IRQ_ENABLE, 32'h4);
    steps(1);
    if (irq !== 1'b1) fail("irq not raised for a CQE write error");
    wr(A_IRQ_STATUS, 32'h4);
    steps(1);
    if (irq !== 1'b0) fail("irq not cleared after a CQE write error");
    wr(A_IRQ_ENABLE, 32'h0);
    wr(A_IRQ_ENABLE, 32'h2);
    steps(1);
    if (irq !== 1'b1) fail("irq not raised for a QP error");
    wr(A_IRQ_STATUS, 32'h2);
    steps(1);
    if (irq !== 1'b0) fail("irq not cleared");
    rd_expect(A_IRQ_STATUS, {31'h0, m_irq_cq}, "IRQ_STATUS after clear");
    wr(A_IRQ_ENABLE, 32'h1);
    wr(A_IRQ_STATUS, 32'h1);
    rd_expect(A_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");
    cq_pulse = 1'b1;
    step();
    cq_pulse = 1'b0;
    steps(3);
    if (irq !== 1'b1) fail("irq not raised for a CQ event");
    rd_expect(A_IRQ_STATUS, 32'h1, "CQ event");
    wr(A_IRQ_STATUS, 32'h1);
    wr(A_IRQ_ENABLE, 32'h0);

    // counter clear
    wr(A_CNT_CLEAR, 32'h0);
    check_counters("clear with bit 0 low");
    wr(A_CNT_CLEAR, 32'h1);
    for (int id = 0; id < CNT_IDS; id++) m_cnt[id] = '0;
    check_counters("after clear");

    // reset in mid-command with traffic
    events_on = 1'b1;
    unit_hold = 1'b1;
    ready_pct = 0;
    c = random_cmd(CMD_QP_CREATE, 14'd40);
    if (m_state[40] != QPS_NONE) c.op = CMD_QP_DESTROY;
    for (int i = 0; i < 13; i++) wr(A_ARG0 + 16'(4 * i), c.args[i]);
    sw_last = c;
    sw_seen = 1'b0;
    sw_open = 1'b1;
    wr(A_CMD, {2'b00, c.index, 12'h0, 4'(c.op)});
    steps(10);
    if (!sw_seen) fail("command for the reset test not presented");
    ring(0, 1, 16'h1111, 1'b0);
    ring(1, 2, 16'h2222, 1'b0);
    events_on = 1'b0;
    unit_hold = 1'b0;
    reset_with_access(3, 1'b1);
    ready_pct = 70;
    rd_expect(A_CTRL, 32'h1, "CTRL written in the first cycle after reset");
    wr(A_CTRL, 32'h0);
    rd_expect(A_CMD_STATUS, 32'h1, "busy in the sweep after reset");
    wait_sweep();
    rd_expect(A_CMD_STATUS, 32'h0, "command state after reset");
    for (q = 0; q < QPS; q += 5) query_check(q);
    check_counters("after reset");
    run_cmd(random_cmd(CMD_QP_CREATE, 14'd40));
    ring(1, 40, 16'h4040, 1'b0);
    ring(0, 40, 16'h4141, 1'b0);
    drain_doorbells();
    steps(10);
    if (exp_sq.size() != 0 || exp_rq.size() != 0 || exp_cq.size() != 0) fail("doorbells left over");

    $display("commands presented %0d, doorbells sq %0d rq %0d cq %0d", presented, got_sq, got_rq,
             got_cq);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
