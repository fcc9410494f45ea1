// Unit testbench of the send scheduler and segmenter.
module tb_tx_sched;
  import jsl_pkg::*;
  import tb_tx_sched_pkg::*;

  localparam int QPS = 16;
  localparam int SLOTS = 64;
  localparam int RDJOBS = 16;
  localparam int RING_LOG2 = 4;
  localparam int CHUNK_POOL = 10;
  localparam int RQPN_BASE = 'h100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  int   errors = 0;
  int   cycle = 0;

  always #1 clk = ~clk;

  // INTERFACES
  jsl_cmd_if cmd ();
  jsl_stream_if #(.T(sq_db_t)) sq_db ();
  jsl_axi_rd_if wqe_rd[HOST_PORTS] ();
  jsl_axi_rd_if pay_rd[HOST_PORTS] ();
  jsl_lookup_if #(
      .REQ_T(path_req_t),
      .RSP_T(path_rsp_t)
  ) path ();
  jsl_stream_if #(.T(tx_pkt_t)) tx_pkt ();
  jsl_lookup_if #(
      .REQ_T(txbuf_req_t),
      .RSP_T(txbuf_rsp_t)
  ) txbuf_rd ();
  jsl_event_if #(.T(logic [SLOT_W-1:0])) txbuf_free ();
  jsl_stream_if #(.T(sent_t)) sent ();
  jsl_event_if #(.T(ackinfo_t)) ackinfo ();
  jsl_stream_if #(.T(rtq_t)) rtq ();
  jsl_stream_if #(.T(chunk_t)) tx_chunk ();
  jsl_event_if #(.T(chunk_t)) tx_chunk_free ();
  jsl_stream_if #(.T(msgopen_t)) msgopen ();
  jsl_stream_if #(.T(retire_t)) tx_retire ();
  jsl_event_if #(.T(rdtab_t)) rdtab_wr ();
  jsl_stream_if #(.T(rdjob_t)) rdjob ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(ctx_op_t)) op_job ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_owner ();
  logic pool_short = 1'b0;

  jsl_tx_sched #(
      .QPS   (QPS),
      .SLOTS (SLOTS),
      .RDJOBS(RDJOBS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd),
      .sq_db        (sq_db),
      .wqe_rd       (wqe_rd),
      .pay_rd       (pay_rd),
      .path         (path),
      .tx_pkt       (tx_pkt),
      .txbuf_rd     (txbuf_rd),
      .txbuf_free   (txbuf_free),
      .sent         (sent),
      .ackinfo      (ackinfo),
      .rtq          (rtq),
      .tx_chunk     (tx_chunk),
      .tx_chunk_free(tx_chunk_free),
      .msgopen      (msgopen),
      .tx_retire    (tx_retire),
      .rdtab_wr     (rdtab_wr),
      .rdjob        (rdjob),
      .verdict      (verdict),
      .op_job       (op_job),
      .qp_err       (qp_err),
      .pool_short    (pool_short),
      .tx_owner      (tx_owner),
      .tx_want       (tx_want)
  );

  // HOST MEMORY
  int violations[4];

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_mem
    tb_tx_sched_mem u_wqe_mem (
        .clk       (clk),
        .rst_n     (rst_n),
        .rd        (wqe_rd[port]),
        .port_index(port),
        .steer_bit (cfg.steer_bit),
        .violations(violations[port])
    );
    tb_tx_sched_mem u_pay_mem (
        .clk       (clk),
        .rst_n     (rst_n),
        .rd        (pay_rd[port]),
        .port_index(port),
        .steer_bit (cfg.steer_bit),
        .violations(violations[2+port])
    );
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_packet_cycle > 60000) begin
      foreach (qp_live[q]) begin
        if (qp_live[q]) begin
          $display("qp %0d: %0d packets expected, %0d jobs, %0d of %0d retired, %0d opened", q,
                   qp_expect[q].size(), qp_jobs[q].size(), qp_retired[q], qp_posted[q],
                   qp_open_msn[q]);
        end
      end
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // PATH MODEL
  function automatic logic [PATH_W-1:0] model_path(int qpn, logic [PSN_W-1:0] psn, bit resend);
    return PATH_W'(int'(psn[4:0]) ^ qpn ^ (resend ? 7 : 0));
  endfunction

  logic [PATH_LAT:1] path_valid_q;
  path_req_t [PATH_LAT:1] path_req_q;

  always @(posedge clk) begin
    path_valid_q <= {path_valid_q[PATH_LAT-1:1], path.req_valid};
    path_req_q   <= {path_req_q[PATH_LAT-1:1], path.req};
  end

  assign path.rsp_valid = path_valid_q[PATH_LAT];
  assign path.rsp.path = model_path(
      int'(path_req_q[PATH_LAT].qpn), path_req_q[PATH_LAT].psn, path_req_q[PATH_LAT].resend
  );
  assign path.rsp.udp_sport = sport_of(path.rsp.path, path_req_q[PATH_LAT].qpn);

  // SEGMENTATION MODEL
  typedef struct {
    opcode_e         opcode;
    int unsigned     len;
    longint unsigned local_va;
    longint unsigned remote_va;
    int unsigned     rkey;
    int unsigned     imm;
    int unsigned     lkey;
    longint unsigned wr_id;
  } wqe_m;

  typedef struct {
    bit              resp;
    int              msn;
    opcode_e         opcode;
    int unsigned     moff;
    int unsigned     mlen;
    int              pay_len;
    bit              last;
    longint unsigned va;
    int unsigned     rkey;
    int unsigned     imm;
    int              recv_idx;
    int              rd_tag;
    longint unsigned haddr;
    int              job;
    int              peer;
  } pkt_m;

  pkt_m pkt_zero;  // every field zero

  typedef struct {
    int              qpn;
    int              job;
    int              msn;
    int unsigned     mlen;
    longint unsigned haddr;
    int              rd_tag;
    int              sent;
    int              npkts;
    int              last_psn;
    bit              running;
    bit              empty;     // zero length, retired, freed without a READ_RESP
    bit              flushed;   // freed by a move to ERROR
    bit              sent_told;  // reported fully sent to the context pipeline
  } job_m;

  bit qp_live[QPS];
  bit qp_stop[QPS];  // a restart was presented, no packet may follow
  int qp_gen[QPS];
  int qp_mtu_log2[QPS];
  longint unsigned qp_sq_base[QPS];
  int qp_posted[QPS];  // WQEs posted, also the next MSN
  int qp_retired[QPS];
  int qp_sends[QPS];
  int qp_next_psn[QPS];
  int qp_una[QPS];
  int qp_frozen[QPS];  // retransmissions still expected
  int qp_chunk[QPS];
  int qp_open[QPS];
  int qp_reads[QPS];  // Reads sent and not retired
  wqe_m qp_wqe[QPS][int];
  int qp_msg_last[QPS][int];  // last PSN of a message, -1 until sent
  int qp_cnt_idx[QPS][int];
  pkt_m qp_expect[QPS][$];
  pkt_m qp_by_psn[QPS][int];
  int qp_open_msn[QPS];  // next msgopen expected
  // host read errors
  int qp_fail_msn[QPS];  // first WQE whose fetch fails, -1 for none
  int qp_cut_msn[QPS];  // message whose payload read fails, -1 for none
  int qp_cut_moff[QPS];
  bit qp_flushing[QPS];  // in ERROR, every open message retires
  bit qp_err_expect[QPS];
  int qp_err_seen[QPS];
  int qp_marks[QPS];
  bit qp_open_done[QPS][int];  // opened as done
  job_m jobs[int];
  int qp_jobs[QPS][$];  // runnable jobs in send order
  int jobs_started;
  int jobs_freed;
  int jobs_sent_told;
  int packets;
  int retx_packets;
  int payload_bytes;
  int last_packet_cycle = 0;

  function automatic int packets_of(int unsigned len, int mtu_log2);
    return (len == 0) ? 1 : int'((longint'(len) + (1 << mtu_log2) - 1) >> mtu_log2);
  endfunction

  function automatic int psn_add(int psn, int n);
    return (psn + n) & 'hffffff;
  endfunction

  // COMMANDS
  task automatic command(cmd_op_e op, int qpn, qp_state_e state, int send_psn, int mtu_log2);
    cmd_t c;
    c = '0;
    c.op = op;
    c.qpn = QPN_W'(qpn);
    c.gen = GEN_W'((op == CMD_QP_ERROR) ? qp_gen[qpn] : qp_gen[qpn] + 1);
    c.cfg.state = state;
    c.cfg.peer = PEER_W'(qpn + 3);
    c.cfg.rqpn = WIRE_QPN_W'(RQPN_BASE + qpn);
    c.cfg.rgen = GEN_W'(qpn + 9);
    c.cfg.mtu_log2 = 4'(mtu_log2);
    c.cfg.sq_base = qp_sq_base[qpn];
    c.cfg.sq_log2 = 4'(RING_LOG2);
    c.cfg.max_rd = 3'd4;
    c.cfg.send_psn = PSN_W'(send_psn);
    cmd.cmd   <= c;
    cmd.valid <= 1'b1;
    if (op == CMD_QP_CREATE || op == CMD_QP_DESTROY || op == CMD_QP_MODIFY && state == QPS_RESET) begin
      drop_waiter(qpn);
    end
    do @(posedge clk); while (!cmd.ready);
    cmd.valid <= 1'b0;
    while (!cmd.done) @(posedge clk);
    if (op != CMD_QP_ERROR) qp_gen[qpn] = (qp_gen[qpn] + 1) & 255;
  endtask

  task automatic open_qp(int qpn, int send_psn, int mtu_log2);
    qp_sq_base[qpn] = 64'h1_0000_0000 + 64'(qpn) * 64'h3000 + 64'h40 * 64'($urandom_range(0, 40));
    command(CMD_QP_CREATE, qpn, QPS_RESET, send_psn, mtu_log2);
    command(CMD_QP_MODIFY, qpn, QPS_RTR, send_psn, mtu_log2);
    command(CMD_QP_MODIFY, qpn, QPS_RTS, send_psn, mtu_log2);
    clear_qp(qpn, send_psn, mtu_log2);
  endtask

  // model state of a QP that starts again in RTS
  task automatic clear_qp(int qpn, int send_psn, int mtu_log2);
    qp_live[qpn] = 1'b1;
    qp_stop[qpn] = 1'b0;
    qp_mtu_log2[qpn] = mtu_log2;
    qp_posted[qpn] = 0;
    qp_retired[qpn] = 0;
    qp_sends[qpn] = 0;
    qp_next_psn[qpn] = send_psn;
    qp_una[qpn] = send_psn;
    qp_frozen[qpn] = 0;
    qp_chunk[qpn] = -1;
    qp_open[qpn] = 0;
    qp_reads[qpn] = 0;
    qp_open_msn[qpn] = 0;
    qp_fail_msn[qpn] = -1;
    qp_cut_msn[qpn] = -1;
    qp_cut_moff[qpn] = 0;
    qp_flushing[qpn] = 1'b0;
    qp_err_expect[qpn] = 1'b0;
    qp_err_seen[qpn] = 0;
    qp_marks[qpn] = 0;
    qp_open_done[qpn].delete();
    qp_wqe[qpn].delete();
    qp_msg_last[qpn].delete();
    qp_cnt_idx[qpn].delete();
    qp_expect[qpn].delete();
    qp_by_psn[qpn].delete();
    qp_jobs[qpn].delete();
  endtask

  // WORK POSTING
  sq_db_t db_q[$];

  always @(posedge clk) begin
    if (!sq_db.valid || sq_db.ready) begin
      if (db_q.size() != 0 && rst_n) begin
        sq_db.valid <= 1'b1;
        sq_db.data  <= db_q.pop_front();
      end else begin
        sq_db.valid <= 1'b0;
      end
    end
  end

  function automatic void write_wqe(int qpn, int index, wqe_m w);
    wqe_t raw;
    longint unsigned addr;
    raw = '0;
    raw.opcode = 8'(w.opcode);
    raw.length = w.len;
    raw.wr_id = w.wr_id;
    raw.local_va = w.local_va;
    raw.lkey = w.lkey;
    raw.imm = w.imm;
    raw.remote_va = w.remote_va;
    raw.rkey = w.rkey;
    addr = qp_sq_base[qpn] + longint'(index % (1 << RING_LOG2)) * 64;
    for (int k = 0; k < WQE_BYTES; k++) begin
      wqe_mem[addr+k] = raw[8*k+:8];
    end
  endfunction

  task automatic post(int qpn, int count, int max_len, bit allow_read);
    for (int i = 0; i < count; i++) begin
      wqe_m w;
      int   msn = qp_posted[qpn];
      int   n;
      int   roll = $urandom_range(0, 9);
      w.opcode = (roll < 4) ? OP_WRITE : (roll < 6) ? OP_WRITE_IMM : (roll < 8 || !allow_read) ?
          OP_SEND : OP_READ_REQ;
      w.len = (max_len == 0) ? 8192 :
          $urandom_range(0, 3) == 0 ? $urandom_range(0, 300) : $urandom_range(0, max_len);
      w.local_va = 64'h2_0000_0000 + 64'($urandom_range(0, 1 << 20));
      w.remote_va = {$urandom, $urandom};
      w.rkey = $urandom;
      w.imm = $urandom;
      w.lkey = $urandom;
      w.wr_id = {$urandom, $urandom};
      write_wqe(qpn, msn, w);
      qp_wqe[qpn][msn] = w;
      qp_msg_last[qpn][msn] = -1;
      n = (w.opcode == OP_READ_REQ) ? 1 : packets_of(w.len, qp_mtu_log2[qpn]);
      for (int k = 0; k < n; k++) begin
        pkt_m p;
        int unsigned moff = k << qp_mtu_log2[qpn];
        p = pkt_zero;
        p.msn = msn;
        p.opcode = w.opcode;
        p.moff = moff;
        p.mlen = w.len;
        p.pay_len = (w.opcode == OP_READ_REQ) ? 0 :
            ((w.len - moff > (1 << qp_mtu_log2[qpn])) ? (1 << qp_mtu_log2[qpn]) : int'(w.len - moff));
        p.last = k == n - 1;
        p.va = (w.opcode == OP_SEND) ? 0 : w.remote_va;
        p.rkey = (w.opcode == OP_SEND) ? 0 : w.rkey;
        p.imm = (w.opcode == OP_WRITE_IMM) ? w.imm : 0;
        p.recv_idx = (w.opcode == OP_SEND) ? qp_sends[qpn] : 0;
        p.haddr = w.local_va + moff;
        p.peer = qpn + 3;
        if (qp_cut_msn[qpn] < 0 || msn < qp_cut_msn[qpn] ||
            msn == qp_cut_msn[qpn] && moff < qp_cut_moff[qpn]) begin
          qp_expect[qpn].push_back(p);
        end
      end
      if (w.opcode == OP_SEND) qp_sends[qpn]++;
      qp_posted[qpn]++;
    end
    db_q.push_back('{qpn: QPN_W'(qpn), pi: 16'(qp_posted[qpn])});
  endtask

  // one-beat Writes, so that payload reads never limit the packet rate
  task automatic post_short(int qpn, int count);
    for (int i = 0; i < count; i++) begin
      wqe_m w;
      pkt_m p;
      int   msn = qp_posted[qpn];
      w.opcode = OP_WRITE;
      w.len = 64;
      w.local_va = 64'h2_0000_0000 + 64'($urandom_range(0, 1 << 13)) * 128;
      w.remote_va = {$urandom, $urandom};
      w.rkey = $urandom;
      w.imm = $urandom;
      w.lkey = $urandom;
      w.wr_id = {$urandom, $urandom};
      write_wqe(qpn, msn, w);
      qp_wqe[qpn][msn] = w;
      qp_msg_last[qpn][msn] = -1;
      p = pkt_zero;
      p.msn = msn;
      p.opcode = OP_WRITE;
      p.mlen = w.len;
      p.pay_len = w.len;
      p.last = 1'b1;
      p.va = w.remote_va;
      p.rkey = w.rkey;
      p.haddr = w.local_va;
      p.peer = qpn + 3;
      qp_expect[qpn].push_back(p);
      qp_posted[qpn]++;
    end
    db_q.push_back('{qpn: QPN_W'(qpn), pi: 16'(qp_posted[qpn])});
  endtask

  // one Write from a 128-byte aligned buffer
  task automatic post_write(int qpn, int len, longint unsigned va);
    int saved = qp_posted[qpn];
    post(qpn, 1, 4096, 1'b0);
    qp_wqe[qpn][saved].opcode = OP_WRITE;
    qp_wqe[qpn][saved].len = len;
    qp_wqe[qpn][saved].local_va = va;
    write_wqe(qpn, saved, qp_wqe[qpn][saved]);
    qp_expect[qpn].delete();
    for (int k = 0; k < packets_of(len, qp_mtu_log2[qpn]); k++) begin
      pkt_m p;
      int unsigned moff = k << qp_mtu_log2[qpn];
      if (qp_cut_msn[qpn] >= 0 && (saved > qp_cut_msn[qpn] ||
          saved == qp_cut_msn[qpn] && moff >= qp_cut_moff[qpn])) break;
      p = pkt_zero;
      p.msn = saved;
      p.opcode = OP_WRITE;
      p.moff = moff;
      p.mlen = len;
      p.pay_len = (len - moff > (1 << qp_mtu_log2[qpn])) ? (1 << qp_mtu_log2[qpn]) :
          int'(len - moff);
      p.last = k == packets_of(len, qp_mtu_log2[qpn]) - 1;
      p.va = qp_wqe[qpn][saved].remote_va;
      p.rkey = qp_wqe[qpn][saved].rkey;
      p.haddr = va + moff;
      p.peer = qpn + 3;
      qp_expect[qpn].push_back(p);
    end
  endtask

  function automatic bit errors_seen();
    return qp_err_seen[12] != 0 && qp_err_seen[13] != 0 && qp_err_seen[14] != 0 &&
        qp_marks[13] != 0;
  endfunction

  task automatic flush_qp(int q);
    int guard = 0;
    while (qp_expect[q].size() != 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    repeat (40) @(posedge clk);
    command(CMD_QP_ERROR, q, QPS_ERROR, 0, qp_mtu_log2[q]);
    qp_flushing[q] = 1'b1;
  endtask

  // MESSAGE OPENS
  always @(posedge clk) begin
    msgopen.ready <= ready_random ? ($urandom_range(0, 3) != 0) : 1'b1;
    if (rst_n && msgopen.valid && msgopen.ready) begin
      int q;
      int m;
      q = int'(msgopen.data.qpn);
      m = int'(msgopen.data.msn);
      if (msgopen.data.mark) begin
        if (!qp_live[q] || m != qp_cut_msn[q] || msgopen.data.status != ST_LOCAL_HOST ||
            msgopen.data.gen != GEN_W'(qp_gen[q]) || !qp_cnt_idx[q].exists(m) ||
            msgopen.data.cnt_idx != CNT_IDX_W'(qp_cnt_idx[q][m])) begin
          fail($sformatf("mark of qp %0d msn %0d status %0d", q, m, msgopen.data.status));
        end
        qp_marks[q]++;
      end else if (!qp_live[q] || m != qp_open_msn[q] || !qp_wqe[q].exists(m)) begin
        fail($sformatf("msgopen qp %0d msn %0d, expected msn %0d", q, m, qp_open_msn[q]));
      end else begin
        wqe_m    w;
        status_e want;
        bit      zero;
        w = qp_wqe[q][m];
        want = ST_OK;
        if (qp_fail_msn[q] >= 0 && m == qp_fail_msn[q]) want = ST_LOCAL_HOST;
        else if (qp_fail_msn[q] >= 0 && m > qp_fail_msn[q] || qp_flushing[q]) want = ST_FLUSH;
        zero = msgopen.data.opcode == OP_WRITE && msgopen.data.len == 0 &&
            msgopen.data.wr_id == 0;
        if (msgopen.data.status != want || msgopen.data.gen != GEN_W'(qp_gen[q]) ||
            msgopen.data.wqe_idx != 16'(m % (1 << RING_LOG2)) ||
            msgopen.data.cnt_idx[2:0] != 3'(m) ||
            want == ST_LOCAL_HOST && !zero || (want == ST_OK || !zero) && (
            msgopen.data.opcode != w.opcode || msgopen.data.len != w.len ||
            msgopen.data.wr_id != w.wr_id)) begin
          fail($sformatf("msgopen fields of qp %0d msn %0d, status %0d expected %0d", q, m,
                         msgopen.data.status, want));
        end
        if (msgopen.data.status != ST_OK) begin
          pkt_m keep[$];
          qp_open_done[q][m] = 1'b1;
          keep.delete();
          foreach (qp_expect[q][k]) begin
            if (qp_expect[q][k].msn != m) keep.push_back(qp_expect[q][k]);
          end
          qp_expect[q] = keep;
        end
        if (qp_open[q] == 0) begin
          qp_chunk[q] = int'(msgopen.data.cnt_idx >> 3);
        end else if (qp_chunk[q] != int'(msgopen.data.cnt_idx >> 3)) begin
          fail("send chunk changed while messages are open");
        end
        qp_cnt_idx[q][m] = int'(msgopen.data.cnt_idx);
        qp_open[q]++;
        qp_open_msn[q]++;
      end
    end
    if (rst_n && rdtab_wr.valid) begin
      int q;
      int m;
      q = int'(rdtab_wr.data.qpn);
      m = int'(rdtab_wr.data.msn);
      if (!qp_wqe[q].exists(
              m
          ) || qp_wqe[q][m].opcode != OP_READ_REQ || rdtab_wr.data.va != qp_wqe[q][m].local_va ||
              rdtab_wr.data.len != qp_wqe[q][m].len || rdtab_wr.data.lkey != qp_wqe[q][m].lkey ||
              rdtab_wr.data.cnt_idx[2:0] != 3'(m)) begin
        fail($sformatf("rdtab_wr of qp %0d msn %0d", q, m));
      end
    end
  end

  // SEND CHUNKS
  // The pool model keeps the QPs whose want joined in order, and the chunk on
  // offer is granted to the oldest of them. It is offered to any QP while none
  // waits, or while a want is taken to be still on its way (want_on_way).
  int chunk_pool[$];
  int chunk_waiters[$];
  bit chunk_hold = 1'b0;  // no chunk offered
  bit want_on_way = 1'b0;
  int grants_taken = 0;

  function automatic bit chunk_waiting(int q);
    foreach (chunk_waiters[i]) if (chunk_waiters[i] == q) return 1'b1;
    return 1'b0;
  endfunction

  // a restart takes the QP out of the waiters
  function automatic void drop_waiter(int q);
    int keep[$];
    foreach (chunk_waiters[i]) if (chunk_waiters[i] != q) keep.push_back(chunk_waiters[i]);
    chunk_waiters = keep;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_chunk.valid <= 1'b0;
      tx_owner.valid <= 1'b0;
      chunk_waiters.delete();
    end else begin
      if (tx_chunk.valid && tx_chunk.ready) begin
        void'(chunk_pool.pop_front());
        if (tx_owner.valid) begin
          void'(chunk_waiters.pop_front());
          grants_taken++;
        end
      end
      if (tx_want.valid && !chunk_waiting(int'(tx_want.data))) begin
        chunk_waiters.push_back(int'(tx_want.data));
      end
      if (tx_chunk_free.valid) begin
        if (qp_open[qp_of_chunk(int'(tx_chunk_free.data))] != 0) begin
          fail($sformatf("chunk %0d freed with messages open", tx_chunk_free.data));
        end
        chunk_pool.push_back(int'(tx_chunk_free.data));
      end
      tx_chunk.valid <= chunk_pool.size() != 0 && !chunk_hold;
      tx_chunk.data  <= chunk_t'(chunk_pool.size() != 0 ? chunk_pool[0] : 0);
      tx_owner.valid <= chunk_pool.size() != 0 && !chunk_hold && chunk_waiters.size() != 0 &&
          !want_on_way;
      tx_owner.data  <= QPN_W'(chunk_waiters.size() != 0 ? chunk_waiters[0] : 0);
    end
  end

  function automatic int qp_of_chunk(int chunk);
    foreach (qp_chunk[q]) begin
      if (qp_live[q] && qp_chunk[q] == chunk) return q;
    end
    return 0;
  endfunction

  // PACKET CHECKER
  typedef struct {
    int              slot;
    int              pay_len;
    longint unsigned haddr;
  } payload_m;

  payload_m pay_q                [$];
  sent_t    sent_expect          [$];
  bit       builder_stall = 1'b0;

  always @(posedge clk) begin
    tx_pkt.ready <= !builder_stall && (ready_random ? ($urandom_range(0, 4) != 0) : 1'b1);
    if (rst_n && tx_pkt.valid && tx_pkt.ready) begin
      check_packet(tx_pkt.data);
    end
  end

  function automatic void check_packet(tx_pkt_t p);
    int   q = int'(p.th.dqpn) - RQPN_BASE;
    int   psn = int'(p.th.psn);
    bit   retx = p.th.flags[FLAG_RETX];
    pkt_m e;
    packets++;
    last_packet_cycle = cycle;
    if (q < 0 || q >= QPS || !qp_live[q]) begin
      fail($sformatf("packet to unknown QP %0d", q));
      return;
    end
    if (qp_stop[q]) begin
      fail($sformatf("packet of qp %0d after its restart was presented", q));
      return;
    end
    if (p.th.path != model_path(
            q, p.th.psn, retx
        ) || p.udp_sport != sport_of(
            p.th.path, QPN_W'(q)
        )) begin
      fail($sformatf("qp %0d psn %0d path %0d", q, psn, p.th.path));
    end
    if (retx) begin
      retx_packets++;
      if (!qp_by_psn[q].exists(psn)) begin
        fail($sformatf("retransmission of unsent psn %0d on qp %0d", psn, q));
        return;
      end
      e = qp_by_psn[q][psn];
      if (qp_frozen[q] > 0) qp_frozen[q]--;
    end else begin
      if (psn != qp_next_psn[q]) begin
        fail($sformatf("qp %0d psn %0d, expected %0d", q, psn, qp_next_psn[q]));
      end
      if (psn_add(psn, -qp_una[q]) >= WIN) begin
        fail($sformatf("qp %0d psn %0d outside the window from %0d", q, psn, qp_una[q]));
      end
      qp_next_psn[q] = psn_add(psn, 1);
      if (p.th.opcode == OP_READ_RESP) begin
        job_m j;
        if (qp_jobs[q].size() == 0) begin
          fail($sformatf("READ_RESP on qp %0d without a runnable job", q));
          return;
        end
        j = jobs[qp_jobs[q][0]];
        e = pkt_zero;
        e.resp = 1'b1;
        e.opcode = OP_READ_RESP;
        e.msn = j.msn;
        e.mlen = j.mlen;
        e.moff = j.sent << qp_mtu_log2[q];
        e.pay_len = (j.mlen - e.moff > (1 << qp_mtu_log2[q])) ? (1 << qp_mtu_log2[q]) :
            int'(j.mlen - e.moff);
        e.last = j.sent + 1 == j.npkts;
        e.rd_tag = j.rd_tag;
        e.haddr = j.haddr + e.moff;
        e.job = j.job;
        e.peer = q + 3;
        j.sent++;
        if (e.last) begin
          j.last_psn = psn;
          void'(qp_jobs[q].pop_front());
        end
        jobs[j.job] = j;
      end else begin
        if (qp_expect[q].size() == 0) begin
          fail($sformatf("unexpected packet on qp %0d", q));
          return;
        end
        e = qp_expect[q].pop_front();
        if (e.msn - qp_retired[q] >= MSG_WIN) begin
          fail($sformatf("qp %0d msn %0d beyond credit %0d", q, e.msn, qp_retired[q]));
        end
        if (e.opcode == OP_READ_REQ && ++qp_reads[q] > MAX_RD) begin
          fail($sformatf("qp %0d has %0d Reads open", q, qp_reads[q]));
        end
        if (e.last) qp_msg_last[q][e.msn] = psn;
      end
      qp_by_psn[q][psn] = e;
    end
    if (p.th.opcode != e.opcode || p.th.msn != MSN_W'(e.msn) || p.th.moff != e.moff ||
        p.th.mlen != e.mlen || p.pay_len != PAYLEN_W'(e.pay_len) ||
        p.has_payload != (e.pay_len != 0) || p.th.flags[FLAG_LAST] != e.last ||
        p.th.flags[FLAG_ACKREQ] != e.last || p.th.va != e.va || p.th.rkey != e.rkey ||
        p.th.imm != e.imm || p.th.recv_idx != 24'(e.recv_idx) || p.peer != PEER_W'(e.peer) ||
        p.th.dgen != GEN_W'(q + 9)) begin
      fail($sformatf(
           "qp %0d psn %0d retx %0b header: opcode %0d/%0d msn %0d/%0d moff %0d/%0d len %0d/%0d last %0b/%0b mlen %0d/%0d recv %0d/%0d",
           q,
           psn,
           retx,
           p.th.opcode,
           e.opcode,
           p.th.msn,
           e.msn,
           p.th.moff,
           e.moff,
           p.pay_len,
           e.pay_len,
           p.th.flags[FLAG_LAST],
           e.last,
           p.th.mlen,
           e.mlen,
           p.th.recv_idx,
           e.recv_idx
           ));
    end
    if (e.opcode == OP_READ_REQ && p.th.rd_tag != {p.th.msn[11:0], 12'(qp_cnt_idx[q][e.msn])}) begin
      fail("READ_REQ tag");
    end
    if (e.opcode == OP_READ_RESP && p.th.rd_tag != 24'(e.rd_tag)) begin
      fail("READ_RESP tag");
    end
    pay_q.push_back('{int'(p.slot), e.pay_len, e.haddr});
    payload_bytes += e.pay_len;
    sent_expect.push_back('{qpn: QPN_W'(q), gen: GEN_W'(qp_gen[q]), psn: p.th.psn,
                          msn: p.th.msn, opcode: p.th.opcode, last: e.last, resend: retx,
                          read_resp: e.resp,
                          cnt_idx: e.resp ? '0 : CNT_IDX_W'(qp_cnt_idx[q][e.msn])});
  endfunction

  // SENT REPORTS
  always @(posedge clk) begin
    sent.ready <= ready_random ? ($urandom_range(0, 3) != 0) : 1'b1;
    if (rst_n && sent.valid && sent.ready) begin
      if (sent_expect.size() == 0) begin
        fail("sent report without packet");
      end else if (sent.data != sent_expect.pop_front()) begin
        fail($sformatf("sent report of psn %0d", sent.data.psn));
      end
    end
  end

  // PAYLOAD READER
  typedef struct {
    int              slot;
    int              beat;
    bit              last;
    int              bytes;
    longint unsigned haddr;
  } read_m;

  read_m reads[$];
  int    free_q[$];
  int    read_beat = 0;

  always @(posedge clk) begin
    txbuf_rd.req_valid <= 1'b0;
    txbuf_free.valid   <= 1'b0;
    if (rst_n) begin
      if (free_q.size() != 0) begin
        txbuf_free.valid <= 1'b1;
        txbuf_free.data  <= SLOT_W'(free_q.pop_front());
      end
      if (pay_q.size() != 0) begin
        payload_m m;
        int beats;
        m = pay_q[0];
        beats = (m.pay_len + MAC_BEAT_BYTES - 1) / MAC_BEAT_BYTES;
        if (beats == 0) begin
          reads.push_back('{m.slot, -1, 1'b1, 0, 0});
          void'(pay_q.pop_front());
          read_beat = 0;
        end else begin
          txbuf_rd.req_valid <= 1'b1;
          txbuf_rd.req <= '{slot: SLOT_W'(m.slot), beat: 5'(read_beat)};
          reads.push_back(
              '{m.slot, read_beat, read_beat + 1 == beats,
              (read_beat + 1 == beats) ? m.pay_len - read_beat * MAC_BEAT_BYTES : MAC_BEAT_BYTES,
              m.haddr + longint'(read_beat * MAC_BEAT_BYTES)});
          read_beat++;
          if (read_beat == beats) begin
            void'(pay_q.pop_front());
            read_beat = 0;
          end
        end
      end
    end
  end

  logic [TXBUF_LAT:1] rd_valid_q;

  always @(posedge clk) begin
    rd_valid_q <= {rd_valid_q[TXBUF_LAT-1:1], txbuf_rd.req_valid};
    if (!rst_n) begin
      reads.delete();
    end else begin
      // zero-length packets free their slot at once
      while (reads.size() != 0 && reads[0].beat < 0) begin
        free_q.push_back(reads[0].slot);
        void'(reads.pop_front());
      end
      if (txbuf_rd.rsp_valid) begin
        read_m r;
        r = reads.pop_front();
        for (int k = 0; k < r.bytes; k++) begin
          if (txbuf_rd.rsp[8*k+:8] != mem_byte(r.haddr + longint'(k))) begin
            fail($sformatf("payload byte %0d of slot %0d beat %0d", k, r.slot, r.beat));
            break;
          end
        end
        if (r.last) free_q.push_back(r.slot);
      end
    end
  end

  // ACKNOWLEDGMENT AND RETIREMENT
  retire_t  retire_q       [$];
  ackinfo_t ack_q          [$];
  bit       acks_on = 1'b1;

  always @(posedge clk) begin
    if (!tx_retire.valid || tx_retire.ready) begin
      if (retire_q.size() != 0 && rst_n) begin
        tx_retire.valid <= 1'b1;
        tx_retire.data  <= retire_q.pop_front();
      end else begin
        tx_retire.valid <= 1'b0;
      end
    end
    ackinfo.valid <= 1'b0;
    if (rst_n && ack_q.size() != 0) begin
      ackinfo.valid <= 1'b1;
      ackinfo.data  <= ack_q.pop_front();
    end
  end

  // acknowledge everything sent on one QP and retire what that covers
  task automatic ack_qp(int q, bit only_new = 1'b0);
    int m;
    if (!qp_live[q] || qp_frozen[q] > 0) return;
    if (only_new && qp_una[q] == qp_next_psn[q] && !qp_open_done[q].exists(qp_retired[q])) return;
    qp_una[q] = qp_next_psn[q];
    m = qp_retired[q];
    while (m < qp_posted[q] && qp_cnt_idx[q].exists(
        m
    ) && (qp_flushing[q] || qp_open_done[q].exists(
        m
    ) || qp_msg_last[q].exists(
        m
    ) && qp_msg_last[q][m] >= 0 && psn_add(
        qp_una[q], -qp_msg_last[q][m] - 1
    ) < (1 << 23))) begin
      retire_q.push_back('{qpn: QPN_W'(q), gen: GEN_W'(qp_gen[q]), msn: MSN_W'(m),
                         cnt_idx: CNT_IDX_W'(qp_cnt_idx[q][m]), opcode: qp_wqe[q][m].opcode,
                         status: ST_OK});
      qp_open[q]--;
      if (qp_wqe[q][m].opcode == OP_READ_REQ) qp_reads[q]--;
      m++;
    end
    qp_retired[q] = m;
    ack_q.push_back('{qpn: QPN_W'(q), gen: GEN_W'(qp_gen[q]), una: PSN_W'(qp_una[q]),
                    credit: MSN_W'(m)});
  endtask

  bit fast_acks = 1'b0;
  bit rate_only = 1'b0;
  localparam real RATE_MIN = 0.9;  // packets per cycle, ten or more QPs, one-beat payloads  // one QP acknowledged every cycle, in turn
  int ack_turn = 0;

  always @(posedge clk) begin
    if (rst_n && fast_acks) begin
      ack_qp(ack_turn, 1'b1);
      ack_turn = (ack_turn + 1) % QPS;
    end else if (rst_n && acks_on && $urandom_range(0, 5) == 0) begin
      ack_qp($urandom_range(0, QPS - 1));
    end
  end

  // READ JOBS
  verdict_t verdict_q[$];
  int       job_q    [$];
  bit       pool_drain = 1'b0;  // take every record the pool offers

  always @(posedge clk) begin
    verdict.valid <= 1'b0;
    if (rst_n && verdict_q.size() != 0 && !verdict.hold) begin
      verdict.valid <= 1'b1;
      verdict.data  <= verdict_q.pop_front();
    end
    rdjob.ready <= pool_drain || job_q.size() < 2;
    if (rst_n && rdjob.valid && rdjob.ready) begin
      job_q.push_back(int'(rdjob.data));
    end
    if (!rst_n) job_q.delete();
  end

  task automatic start_job(int q, int unsigned mlen, bit fail_read = 1'b0);
    verdict_t v;
    job_m     j;
    while (job_q.size() == 0) @(posedge clk);
    j.qpn = q;
    j.job = job_q.pop_front();
    j.msn = 500 + jobs_started;
    j.mlen = mlen;
    j.haddr = 64'h3_0000_0000 + 64'($urandom_range(0, 1 << 20));
    j.rd_tag = $urandom_range(0, (1 << 24) - 1);
    j.sent = 0;
    j.npkts = packets_of(mlen, qp_mtu_log2[q]);
    j.last_psn = -1;
    j.running = 1'b0;
    j.empty = 1'b0;
    j.flushed = fail_read;
    j.sent_told = 1'b0;
    if (fail_read) err_beat[j.haddr & ~64'd127] = 1'b1;
    jobs[j.job] = j;
    jobs_started++;
    v = '0;
    v.kind = CTX_PKT;
    v.decision = VD_ACCEPT;
    v.qpn = QPN_W'(q);
    v.gen = GEN_W'(qp_gen[q]);
    v.peer = PEER_W'(q + 3);
    v.rqpn = WIRE_QPN_W'(RQPN_BASE + q);
    v.rgen = GEN_W'(q + 9);
    v.haddr = j.haddr;
    v.rdjob = RDJOB_W'(j.job);
    v.desc.th.opcode = OP_READ_REQ;
    v.desc.th.msn = MSN_W'(j.msn);
    v.desc.th.mlen = mlen;
    v.desc.th.rd_tag = 24'(j.rd_tag);
    verdict_q.push_back(v);
    repeat ($urandom_range(1, 30)) @(posedge clk);
    v = '0;
    v.kind = CTX_RETIRE;
    v.qpn = QPN_W'(q);
    v.gen = GEN_W'(qp_gen[q]);
    v.rdjob = RDJOB_W'(j.job);
    v.retire_opcode = OP_READ_REQ;
    v.retire_msn = MSN_W'(j.msn);
    verdict_q.push_back(v);
    if (mlen == 0) jobs[j.job].empty = 1'b1;
    else if (!fail_read) qp_jobs[q].push_back(j.job);
  endtask

  always @(posedge clk) begin
    op_job.ready <= ready_random ? ($urandom_range(0, 2) != 0) : 1'b1;
    if (rst_n && op_job.valid && op_job.ready) begin
      int jb;
      jb = int'(op_job.data.rdjob);
      if (!(op_job.data.kind inside {CTX_JOB_FREE, CTX_JOB_SENT}) || !jobs.exists(
              jb
          ) || op_job.data.qpn != QPN_W'(jobs[jb].qpn)) begin
        fail($sformatf("op_job for job %0d", jb));
      end else if (op_job.data.kind == CTX_JOB_SENT) begin
        // every READ_RESP of the job has left the engine, once
        if (jobs[jb].empty || jobs[jb].sent_told) begin
          fail($sformatf("job %0d reported sent twice or without READ_RESP", jb));
        end
        jobs[jb].sent_told = 1'b1;
        jobs_sent_told++;
      end else if (!jobs[jb].empty && !jobs[jb].flushed && (!jobs[jb].sent_told ||
                   jobs[jb].last_psn < 0 || psn_add(
              qp_una[jobs[jb].qpn], -jobs[jb].last_psn - 1
          ) >= (1 << 23))) begin
        fail($sformatf("job %0d freed before its PSNs were acknowledged", jb));
      end else begin
        jobs.delete(jb);
        jobs_freed++;
      end
    end
  end

  // RETRANSMIT REQUESTS
  rtq_t rtq_q[$];

  always @(posedge clk) begin
    if (!rtq.valid || rtq.ready) begin
      if (rtq_q.size() != 0 && rst_n) begin
        rtq.valid <= 1'b1;
        rtq.data  <= rtq_q.pop_front();
      end else begin
        rtq.valid <= 1'b0;
      end
    end
  end

  task automatic request_retx(int q);
    int span = psn_add(qp_next_psn[q], -qp_una[q]);
    int first;
    int count;
    if (!qp_live[q] || span == 0 || qp_frozen[q] > 0) return;
    first = $urandom_range(0, span - 1);
    count = $urandom_range(1, (span - first > 3) ? 3 : span - first);
    qp_frozen[q] = count;
    rtq_q.push_back('{qpn: QPN_W'(q), gen: GEN_W'(qp_gen[q]),
                    psn: PSN_W'(psn_add(qp_una[q], first)), count: 9'(count), timeout: 1'b0});
  endtask

  // QP ERRORS
  always @(posedge clk) begin
    if (rst_n && qp_err.valid) begin
      int q;
      q = int'(qp_err.data.qpn);
      if (q >= QPS || !qp_err_expect[q] || qp_err.data.status != ST_LOCAL_HOST ||
          qp_err.data.gen != GEN_W'(qp_gen[q])) begin
        fail($sformatf("unexpected qp_err for qp %0d status %0d", q, qp_err.data.status));
      end else begin
        qp_err_seen[q]++;
      end
    end
  end


  // RATE PHASE TIMING
  // The rate phase measures at the ports how long WQE bursts and messages
  // take. These lines are printed only and never checked.
  bit     counting = 1'b0;
  int     burst_at      [HOST_PORTS][int];  // by the burst's AXI user bits
  longint burst_cycles = 0;
  int     bursts = 0;
  int     msg_open_at   [QPS][int];
  int     msg_sent_at   [QPS][int];
  longint open_to_send = 0;
  longint send_to_retire = 0;
  int     retired = 0;

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_burst
    always @(posedge clk) begin
      if (rst_n && counting) begin
        if (wqe_rd[port].ar_valid && wqe_rd[port].ar_ready) begin
          burst_at[port][int'(wqe_rd[port].ar.user)] = cycle;
        end
        if (wqe_rd[port].r_valid && wqe_rd[port].r.last &&
            burst_at[port].exists(int'(wqe_rd[port].r.user))) begin
          burst_cycles += cycle - burst_at[port][int'(wqe_rd[port].r.user)];
          bursts++;
          burst_at[port].delete(int'(wqe_rd[port].r.user));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && counting) begin
      if (msgopen.valid && msgopen.ready && !msgopen.data.mark) begin
        msg_open_at[int'(msgopen.data.qpn)][int'(msgopen.data.msn)] = cycle;
      end
      if (tx_pkt.valid && tx_pkt.ready && tx_pkt.data.th.moff == 0 &&
          tx_pkt.data.th.opcode != OP_READ_RESP) begin
        msg_sent_at[int'(tx_pkt.data.th.dqpn) - RQPN_BASE][int'(tx_pkt.data.th.msn)] = cycle;
      end
      if (tx_retire.valid && tx_retire.ready) begin
        automatic int rq = int'(tx_retire.data.qpn);
        automatic int m = int'(tx_retire.data.msn);
        if (msg_open_at[rq].exists(m) && msg_sent_at[rq].exists(m)) begin
          open_to_send += msg_sent_at[rq][m] - msg_open_at[rq][m];
          send_to_retire += cycle - msg_sent_at[rq][m];
          retired++;
        end
      end
    end
  end

  function automatic void print_timing();
    $display("WQE bursts: %0d, %0.1f cycles from request to last beat", bursts,
             real'(burst_cycles) / bursts);
    $display("messages: %0d, %0.1f cycles open to first packet, %0.1f first packet to retirement",
             retired, real'(open_to_send) / retired, real'(send_to_retire) / retired);
  endfunction

  // TRAFFIC PHASES
  function automatic bit all_done();
    foreach (qp_live[q]) begin
      if (qp_live[q] && (qp_expect[q].size() != 0 || qp_jobs[q].size() != 0 ||
                         qp_retired[q] != qp_posted[q] || qp_frozen[q] != 0)) begin
        return 1'b0;
      end
    end
    return pay_q.size() == 0 && reads.size() == 0 && sent_expect.size() == 0 &&
        jobs.size() == 0 && retire_q.size() == 0;
  endfunction

  task automatic drain();
    int guard = 0;
    while (!all_done()) begin
      @(posedge clk);
      guard++;
      if (guard % 50 == 0) begin
        foreach (qp_live[q]) ack_qp(q);
      end
      if (guard > 200000) $fatal(1, "traffic did not drain");
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    db_q.delete();
    retire_q.delete();
    ack_q.delete();
    verdict_q.delete();
    rtq_q.delete();
    pay_q.delete();
    free_q.delete();
    sent_expect.delete();
    jobs.delete();
    chunk_pool.delete();
    read_beat = 0;
    for (int c = 0; c < CHUNK_POOL; c++) chunk_pool.push_back(c * 37 % CHUNK_NUM);
    foreach (qp_live[q]) begin
      qp_live[q] = 1'b0;
      qp_expect[q].delete();
      qp_jobs[q].delete();
    end
    jobs_started = 0;
    jobs_freed   = 0;
    cmd.valid <= 1'b0;
    rst_n <= 1'b1;
  endtask

  function automatic int jobs_of(int q);
    int n = 0;
    foreach (jobs[j]) n += int'(jobs[j].qpn == q);
    return n;
  endfunction

  task automatic mixed_traffic(int rounds, int max_len);
    for (int r = 0; r < rounds; r++) begin
      int q = $urandom_range(0, QPS - 1);
      if (qp_live[q] && qp_posted[q] - qp_retired[q] < (1 << RING_LOG2) - 4) begin
        post(q, $urandom_range(1, 4), max_len, 1'b1);
      end
      if ($urandom_range(0, 5) == 0) begin
        request_retx($urandom_range(0, QPS - 1));
      end
      if ($urandom_range(
              0, 7
          ) == 0 && qp_live[q] && jobs.size() < RDJOBS - 4 && jobs_of(
              q
          ) < 3) begin
        fork
          start_job(q, $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 9000));
        join_none
      end
      repeat ($urandom_range(1, 20)) @(posedge clk);
    end
  endtask

  // SEQUENCE
  initial begin
    int start_cycle;
    int start_packets;
    int start_bytes;
    cfg = '0;
    cfg.steer_bit = 6'd12;
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    sq_db.valid = 1'b0;
    rtq.valid = 1'b0;
    tx_retire.valid = 1'b0;
    verdict.valid = 1'b0;
    ackinfo.valid = 1'b0;
    txbuf_rd.req_valid = 1'b0;
    txbuf_free.valid = 1'b0;
    foreach (qp_gen[q]) qp_gen[q] = 0;

    reset_dut();

    // +RATE measures the packet rate alone against the specification
    if ($test$plusargs("RATE")) begin
      rate_only = 1'b1;
      for (int q = 2; q < QPS; q++) open_qp(q, q * 1000, 8);
    end else begin

    // a command in the first cycle after reset waits for the sweep
    open_qp(0, 100, 8);
    for (int q = 1; q < 8; q++) begin
      open_qp(q, (q == 3) ? 'hffff00 : $urandom_range(0, 1 << 20), 8 + q % 5);
    end

    // mixed traffic with backpressure, retransmissions and read jobs
    mixed_traffic(400, 9000);
    drain();
    $display("mixed traffic: %0d packets, %0d retransmitted, %0d read jobs", packets, retx_packets,
             jobs_started);
    if (jobs_freed != jobs_started) begin
      fail($sformatf("%0d of %0d read jobs freed", jobs_freed, jobs_started));
    end
    if (chunk_pool.size() != CHUNK_POOL) begin
      fail($sformatf("%0d of %0d send chunks returned", chunk_pool.size(), CHUNK_POOL));
    end

    // the builder stalls for a while with work queued
    builder_stall = 1'b1;
    for (int q = 0; q < 8; q++) post(q, 3, 2000, 1'b0);
    repeat (300) @(posedge clk);
    builder_stall = 1'b0;
    drain();

    // reset in mid-traffic
    for (int q = 0; q < 8; q++) post(q, 4, 6000, 1'b0);
    repeat ($urandom_range(50, 150)) @(posedge clk);
    reset_dut();
    open_qp(2, 77, 10);
    open_qp(5, 'hfffff0, 8);
    mixed_traffic(60, 5000);
    drain();
    end

    // packet rate with short packets and no backpressure
    ready_random = 1'b0;
    max_latency  = 20;
    for (int q = 8; q < QPS; q++) open_qp(q, q * 1000, 8);
    start_packets = packets;
    for (int q = 0; q < QPS; q++) begin
      if (qp_live[q]) post(q, 8, 4096, 1'b0);
    end
    while (packets == start_packets) @(posedge clk);
    start_cycle   = cycle;
    start_packets = packets;
    start_bytes   = payload_bytes;
    drain();
    $display("packet rate: %0d packets in %0d cycles, %0.3f per cycle, %0.1f bytes per cycle",
             packets - start_packets, last_packet_cycle - start_cycle,
             real'(packets - start_packets) / real'(last_packet_cycle - start_cycle),
             real'(payload_bytes - start_bytes) / real'(last_packet_cycle - start_cycle));

    // one-beat packets over ten QPs, kept posted, with prompt acknowledgments
    fast_acks = 1'b1;
    start_packets = packets;
    for (int q = 0; q < QPS; q++) begin
      if (qp_live[q]) post_short(q, 8);
    end
    while (packets < start_packets + 40) @(posedge clk);
    start_cycle   = cycle;
    start_packets = packets;
    counting = 1'b1;
    while (packets < start_packets + 1000) begin
      @(posedge clk);
      for (int q = 0; q < QPS; q++) begin
        if (qp_live[q] && qp_posted[q] - qp_retired[q] <= 8) post_short(q, 4);
      end
    end
    $display("short packets: %0d packets in %0d cycles, %0.3f per cycle", packets - start_packets,
             cycle - start_cycle, real'(packets - start_packets) / real'(cycle - start_cycle));
    counting = 1'b0;
    print_timing();
    $display("FIGURE sched_pkts_per_cycle=%0.3f",
             real'(packets - start_packets) / real'(cycle - start_cycle));
    if (rate_only && real'(packets - start_packets) < RATE_MIN * real'(cycle - start_cycle)) begin
      fail($sformatf("the scheduler sends fewer than %0.2f packets per cycle over ten QPs",
                     RATE_MIN));
    end
    drain();
    fast_acks = 1'b0;

    // one QP alone keeps at least one packet every 8 cycles
    start_packets = packets;
    post(8, 2, 0, 1'b0);
    while (packets == start_packets) @(posedge clk);
    start_cycle   = cycle;
    start_packets = packets;
    drain();
    $display("single QP: %0d packets in %0d cycles", packets - start_packets,
             last_packet_cycle - start_cycle);
    if ((last_packet_cycle - start_cycle) > 8 * (packets - start_packets)) begin
      fail("one QP sends less than one packet every 8 cycles");
    end

    if (rate_only) begin
      if (errors == 0) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $fatal(1, "%0d errors", errors);
      end
    end

    // host read errors on the WQE fetch, a Write payload and a READ_RESP payload
    ready_random = 1'b1;
    max_latency  = 40;
    open_qp(12, 5000, 8);
    open_qp(13, 6000, 8);
    open_qp(14, 7000, 8);
    begin
      longint unsigned bad;
      bad = (qp_sq_base[12] + 2 * 64) & ~64'd127;
      err_beat[bad] = 1'b1;
      qp_fail_msn[12] = (((qp_sq_base[12] + 64) & ~64'd127) == bad) ? 1 : 2;
      qp_err_expect[12] = 1'b1;
      post(12, 6, 1000, 1'b0);
    end
    qp_cut_msn[13] = 0;
    qp_cut_moff[13] = 256;
    qp_err_expect[13] = 1'b1;
    err_beat[64'h2_4000_0000+256] = 1'b1;
    post_write(13, 768, 64'h2_4000_0000);
    post(13, 2, 1000, 1'b0);
    qp_err_expect[14] = 1'b1;
    start_job(14, 1000, 1'b1);
    begin
      int guard = 0;
      while (!errors_seen() && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      if (!errors_seen()) fail("a host read error was not reported");
    end
    flush_qp(12);
    flush_qp(13);
    flush_qp(14);
    post(12, 3, 1000, 1'b0);
    drain();
    if (qp_err_seen[12] != 1 || qp_err_seen[13] != 1 || qp_err_seen[14] != 1 ||
        qp_marks[13] != 1 || qp_marks[12] != 0 || qp_marks[14] != 0) begin
      fail($sformatf("read errors: %0d %0d %0d errors, %0d marks", qp_err_seen[12],
                     qp_err_seen[13], qp_err_seen[14], qp_marks[13]));
    end
    $display("host read errors: fetch from msn %0d, payload and read response failed",
             qp_fail_msn[12]);
    err_beat.delete();

    // RESTARTS
    // A destroy presented while a WQE burst is out is taken once the burst
    // has opened its WQEs, and the QP sends nothing from then on.
    acks_on = 1'b0;
    drain();
    min_latency = 400;
    max_latency = 600;
    begin
      int opened = qp_open_msn[9];
      post(9, 6, 1000, 1'b0);
      repeat (40) @(posedge clk);
      qp_stop[9] = 1'b1;
      qp_expect[9].delete();
      command(CMD_QP_DESTROY, 9, QPS_NONE, 0, qp_mtu_log2[9]);
      min_latency = 2;
      max_latency = 40;
      // an open after the destroy would carry the old generation
      if (qp_open_msn[9] == opened) fail("destroy taken before the burst out had opened its WQEs");
    end
    // the flushed messages retire with the generation of the destroy
    qp_flushing[9] = 1'b1;
    ack_qp(9);
    repeat (200) @(posedge clk);
    if (chunk_pool.size() != CHUNK_POOL) begin
      fail($sformatf("%0d of %0d send chunks back after a destroy", chunk_pool.size(), CHUNK_POOL));
    end
    qp_live[9] = 1'b0;
    open_qp(9, 'h123456, 9);

    // FLUSH retirements of the ERROR before a RESET come back after the QP
    // runs again from MSN 0, and must not retire its new messages.
    command(CMD_QP_MODIFY, 9, QPS_ERROR, 0, qp_mtu_log2[9]);
    qp_flushing[9] = 1'b1;
    post(9, 2, 1000, 1'b0);
    while (qp_open_msn[9] != 2) @(posedge clk);
    repeat (40) @(posedge clk);
    begin
      retire_t stale[$];
      for (int m = 0; m < 2; m++) begin
        stale.push_back('{qpn: QPN_W'(9), gen: GEN_W'(qp_gen[9]), msn: MSN_W'(m),
                        cnt_idx: CNT_IDX_W'(qp_cnt_idx[9][m]), opcode: qp_wqe[9][m].opcode,
                        status: ST_FLUSH});
      end
      // a restart abandons what the tracker has not retired
      qp_open[9] = 0;
      command(CMD_QP_MODIFY, 9, QPS_RESET, 'h200, 8);
      command(CMD_QP_MODIFY, 9, QPS_RTR, 'h200, 8);
      command(CMD_QP_MODIFY, 9, QPS_RTS, 'h200, 8);
      clear_qp(9, 'h200, 8);
      foreach (stale[i]) retire_q.push_back(stale[i]);
    end
    // Taken as retirements of the new MSNs 0 and 1, they would empty the
    // window of the two new messages and give its chunk back while they are
    // open.
    while (retire_q.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    post(9, 2, 1000, 1'b0);
    repeat (400) @(posedge clk);
    acks_on = 1'b1;
    drain();
    if (chunk_pool.size() != CHUNK_POOL) begin
      fail($sformatf("%0d of %0d send chunks back after a reset", chunk_pool.size(), CHUNK_POOL));
    end
    $display("restarts: destroy while fetching, stale retirements after a reset");

    // Packets of QP 10 decided before its move to ERROR wait behind packets
    // of QP 11 while the builder stalls. The QP is reset and brought up
    // again before the stall ends, and none of them may leave.
    builder_stall = 1'b1;
    post(11, 4, 3000, 1'b0);
    repeat (300) @(posedge clk);
    begin
      int sent_before;
      sent_before = packets;
      post(10, 4, 3000, 1'b0);
      while (qp_open_msn[10] != qp_posted[10]) @(posedge clk);
      repeat (300) @(posedge clk);
      if (packets != sent_before) fail("a packet left while the builder stalled");
    end
    qp_stop[10] = 1'b1;
    command(CMD_QP_MODIFY, 10, QPS_ERROR, 0, qp_mtu_log2[10]);
    qp_open[10] = 0;
    command(CMD_QP_MODIFY, 10, QPS_RESET, 'h300, 8);
    command(CMD_QP_MODIFY, 10, QPS_RTR, 'h300, 8);
    command(CMD_QP_MODIFY, 10, QPS_RTS, 'h300, 8);
    builder_stall = 1'b0;
    repeat (600) @(posedge clk);
    clear_qp(10, 'h300, 8);
    post(10, 3, 2000, 1'b0);
    drain();
    if (chunk_pool.size() != CHUNK_POOL) begin
      fail($sformatf("%0d of %0d send chunks back after a reset with packets queued",
                     chunk_pool.size(), CHUNK_POOL));
    end
    $display("restarts: packets queued before ERROR dropped at the reset");

    // QP 11 wants a send chunk and none is free. A chunk then comes free while
    // its want is taken to be still on its way to the pool's waiters, so it is
    // offered to any QP, and is granted to QP 11 once the want has joined. The
    // grant must be taken at once.
    begin
      int taken_before;
      int guard;
      chunk_hold = 1'b1;
      repeat (4) @(posedge clk);
      post(11, 2, 1000, 1'b0);
      guard = 0;
      while (!chunk_waiting(11) && guard < 2000) begin
        @(posedge clk);
        guard++;
      end
      if (!chunk_waiting(11)) fail("QP 11 never asked for a send chunk");
      taken_before = grants_taken;
      want_on_way = 1'b1;
      chunk_hold = 1'b0;
      repeat (24) @(posedge clk);
      want_on_way = 1'b0;
      guard = 0;
      while (grants_taken == taken_before && guard < 2000) begin
        @(posedge clk);
        guard++;
      end
      if (grants_taken == taken_before) begin
        fail($sformatf("grant to QP 11 not taken in %0d cycles, %0d QPs wait", guard,
                       chunk_waiters.size()));
      end
      chunk_waiters.delete();
      drain();
      if (chunk_pool.size() != CHUNK_POOL) begin
        fail($sformatf("%0d of %0d send chunks back after the grant", chunk_pool.size(), CHUNK_POOL));
      end
      $display("send chunk grant to a QP whose want was on its way taken after %0d cycles", guard);
    end

    // Two READ_REQs of QP 10 are accepted just before its move to ERROR, and
    // their retirements never come, as the completion tracker drops them. The
    // restart returns both records, so the whole pool can be taken afterwards.
    begin
      verdict_t v;
      int lost[$];
      for (int n = 0; n < 2; n++) begin
        while (job_q.size() == 0) @(posedge clk);
        lost.push_back(job_q.pop_front());
        v = '0;
        v.kind = CTX_PKT;
        v.decision = VD_ACCEPT;
        v.qpn = QPN_W'(10);
        v.gen = GEN_W'(qp_gen[10]);
        v.rdjob = RDJOB_W'(lost[n]);
        v.desc.th.opcode = OP_READ_REQ;
        v.desc.th.msn = MSN_W'(n);
        v.desc.th.mlen = 512;
        verdict_q.push_back(v);
      end
      while (verdict_q.size() != 0) @(posedge clk);
      command(CMD_QP_MODIFY, 10, QPS_ERROR, 0, 8);
      command(CMD_QP_MODIFY, 10, QPS_RESET, 'h400, 8);
      command(CMD_QP_MODIFY, 10, QPS_RTR, 'h400, 8);
      command(CMD_QP_MODIFY, 10, QPS_RTS, 'h400, 8);
      clear_qp(10, 'h400, 8);
      pool_drain = 1'b1;
      repeat (4 * RDJOBS) @(posedge clk);
      if (job_q.size() != RDJOBS) begin
        fail($sformatf("%0d of %0d read job records back after a restart with two Reads unretired",
                       job_q.size(), RDJOBS));
      end
      $display("restarts: %0d of %0d read job records back after a restart with two Reads unretired",
               job_q.size(), RDJOBS);
    end

    foreach (violations[i]) begin
      if (violations[i] != 0) fail("host read rule broken");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
