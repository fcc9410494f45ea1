package jsl_tests_fail_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tests_pkg::*;

  localparam int FAST_US = 96;  // cycles per microsecond in the retry tests
  localparam int MIN_TIMEOUT_US = 4;
  localparam int SPEC_RETRIES = 7;
  localparam int EARLY = FAST_US + 48;  // a deadline kept in whole slots, and the send path
  localparam int LATE = 64 + 48;
  localparam int ERROR_SLACK = 1024;  // error command and flush CQE after the last deadline
  localparam int CNT_CQE_ERRORS_ID = 56;

  // HOOKS
  // records the packets that one side sends to one QP, and drops the chosen ones
  class qp_watch extends jsl_tb_hook;
    int qpn;
    bit drop_all;
    int drop_opcode = -1;
    bit enable = 1;
    int unsigned burst_gap = 2 * FAST_US;
    jsl_tb_mac mac;  // transmit port of the watched side
    longint unsigned t_ack_req[$];
    longint unsigned t_retx[$];  // first resend of each burst
    // first cycle of the transmit port's busy run that each of these left in
    longint unsigned t_ack_req_from[$];
    longint unsigned t_retx_from[$];
    longint unsigned t_last_retx;
    int data_pkts;
    int retx_pkts;
    int dropped;
    jsl_tb_frame last;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      longint unsigned from = mac.tx_idle_t + 1;
      if (f.dqpn != qpn) return;
      last = f;
      if (f.opcode <= OP_READ_RESP) begin
        data_pkts++;
        if (f.flags[FLAG_RETX]) begin
          if (retx_pkts == 0 || tb_cycle - t_last_retx > burst_gap) begin
            t_retx.push_back(tb_cycle);
            t_retx_from.push_back(from);
          end
          t_last_retx = tb_cycle;
          retx_pkts++;
        end
      end
      if (f.opcode == OP_ACK_REQ) begin
        t_ack_req.push_back(tb_cycle);
        t_ack_req_from.push_back(from);
      end
      if (enable && (drop_all || f.opcode == drop_opcode)) begin
        f.drop = 1;
        dropped++;
      end
    endfunction

    function void restart();
      t_ack_req.delete();
      t_retx.delete();
      t_ack_req_from.delete();
      t_retx_from.delete();
      retx_pkts = 0;
    endfunction
  endclass

  // COMMON STEPS
  // short host latency and no reorder hold, so that a 4 us timeout at FAST_US never fires on a live QP
  task automatic fast_timers(jsl_tb_env env, int side);
    env.sw[side].apb.write(R_US_CYCLES, FAST_US);
    env.sw[side].apb.write(R_ACK_DELAY, 32);
  endtask

  task automatic start_fast(jsl_tb_env env);
    env.cfg.host_lat = 64;
    env.cfg.host_jitter = 8;
    env.cfg.reorder_depth = 1;
    start(env);
    for (int s = 0; s < 2; s++) fast_timers(env, s);
  endtask

  task automatic pair(jsl_tb_env env, int qpn, int timeout_us, output jsl_tb_qp a, output jsl_tb_qp b);
    a = new_pair(env, qpn, 24'(qpn * 24'h000101), 24'(qpn * 24'h010001), timeout_us, -1, b);
  endtask

  // connected pair with the shortest timeout
  task automatic fast_pair(jsl_tb_env env, int qpn, output jsl_tb_qp a, output jsl_tb_qp b);
    pair(env, qpn, MIN_TIMEOUT_US, a, b);
    env.connect(a, b);
  endtask

  function automatic void add_watch(jsl_tb_env env, int side, qp_watch watch, int qpn);
    watch.qpn = qpn;
    watch.mac = env.mac[side];
    env.fabric[side].hooks.push_back(watch);
  endfunction

  task automatic snapshot(jsl_tb_env env);
    for (int s = 0; s < 2; s++) env.sw[s].snapshot_counters();
  endtask

  task automatic check_counters(jsl_tb_env env);
    for (int s = 0; s < 2; s++) env.sw[s].check_counters();
  endtask

  // counter moves of a QP that reaches the retry limit: every ACK_REQ and resend burst is a retry, and so
  // is the eighth expiry without an answer
  function automatic void want_retry_limit(jsl_tb_env env, int side, int resent, int ack_reqs, int bursts);
    env.sw[side].want_counter(CNT_RETX_NACK, 0);
    env.sw[side].want_counter(CNT_RETX_TIMEOUT, resent);
    env.sw[side].want_counter(CNT_ACK_REQ, ack_reqs);
    env.sw[side].want_counter(CNT_TIMEOUTS, ack_reqs + bursts + 1);
    env.sw[side].want_counter(CNT_QP_ERRORS, 1);
  endfunction

  // ACK_REQs seen on the wire after the snapshot of their counter
  function automatic int ack_reqs_since(jsl_tb_env env, int side, qp_watch watch);
    int n = 0;
    foreach (watch.t_ack_req[i]) if (watch.t_ack_req[i] > env.sw[side].cnt_snap_t[CNT_ACK_REQ]) n++;
    return n;
  endfunction

  // The last seven retries and the move to ERROR follow the doubling timeout from its initial value. A retry
  // that left at the end of a busy run of the transmit port waited behind packets queued before it, so it may
  // have been ready in any cycle of that run.
  function automatic void check_retry_times(jsl_tb_env env, string who, longint unsigned t_retry[$],
                                            longint unsigned t_from[$], longint unsigned t_error, int timeout_us);
    longint unsigned want;
    longint unsigned gap;
    longint longest;
    longint shortest;
    int base = t_retry.size() - SPEC_RETRIES;
    if (t_retry.size() < SPEC_RETRIES)
      tb_fail(who, $sformatf("%0d retries seen before ERROR, expected %0d", t_retry.size(), SPEC_RETRIES));
    for (int k = 1; k < SPEC_RETRIES; k++) begin
      gap = t_retry[base+k] - t_retry[base+k-1];
      longest = longint'(t_retry[base+k] - t_from[base+k-1]);
      shortest = longint'(t_from[base+k]) - longint'(t_retry[base+k-1]);
      want = env.model.timeout_cycles(timeout_us, k + 1, FAST_US);
      if (longest + EARLY < want || shortest > longint'(want + LATE))
        tb_fail(who, $sformatf("retry %0d came %0d cycles after retry %0d, expected %0d", k + 1, gap, k, want));
    end
    gap = t_error - t_retry[base+SPEC_RETRIES-1];
    longest = longint'(t_error - t_from[base+SPEC_RETRIES-1]);
    want = env.model.timeout_cycles(timeout_us, SPEC_RETRIES + 1, FAST_US);
    if (longest + EARLY < want || gap > want + LATE + ERROR_SLACK)
      tb_fail(who, $sformatf("ERROR CQE %0d cycles after the last retry, expected %0d", gap, want));
    $display("%s: %0d retries, ERROR %0d cycles after the last", who, t_retry.size(), gap);
  endfunction

  task automatic expect_error(jsl_tb_env env, int side, int qpn, int status);
    env.sw[side].expect_state(qpn, QPS_ERROR, 256);
    env.sw[side].expect_qp_err(qpn, status);
    env.sw[side].expect_irq_error(1);
  endtask

  // A reaches the retry limit on ACK_REQs, which B answered until then
  task automatic expect_ack_req_limit(jsl_tb_env env, qp_watch watch, longint unsigned t_error, string who);
    expect_error(env, 0, watch.qpn, ST_RETRY);
    check_retry_times(env, who, watch.t_ack_req, watch.t_ack_req_from, t_error, MIN_TIMEOUT_US);
    want_retry_limit(env, 0, 0, ack_reqs_since(env, 0, watch), 0);
  endtask

  // The timer starts with the first PSN, so the first expiry resends it alone and the later ones every packet.
  function automatic void want_resend_limit(jsl_tb_env env, int side, int packets);
    want_retry_limit(env, side, 1 + (SPEC_RETRIES - 1) * packets, 0, SPEC_RETRIES);
  endfunction

  function automatic void expect_resend_bursts(qp_watch watch, string who);
    if (watch.t_retx.size() != SPEC_RETRIES)
      tb_fail(who, $sformatf("%0d resend bursts, expected %0d", watch.t_retx.size(), SPEC_RETRIES));
  endfunction

  task automatic drain_host(jsl_tb_env env, int side);
    longint unsigned deadline = tb_cycle + 100000;
    while (env.axi[2*side].wr_outstanding > 0 || env.axi[2*side+1].wr_outstanding > 0) begin
      if (tb_cycle >= deadline) tb_fail("drain", $sformatf("host %s writes never answered", side_name(side)));
      env.cycles(64);
    end
  endtask

  // a reset of one instance alone, with an APB read and a MAC beat waiting in the first cycle after it
  task automatic reset_one(jsl_tb_env env, int side, int length, jsl_tb_frame waiting,
                           output longint unsigned frames_at_release);
    bit [31:0] value;
    env.apb[side].lock.get();
    env.apb_vif[side].rst_n <= 1'b0;
    env.cycles(1);
    env.mac[side].flush();
    env.sw[side].cq_list.delete();
    env.sw[side].hold_cq.delete();
    env.sw[side].forget_args();
    env.model.clear_side(side);
    env.cycles(length);
    if (waiting != null && env.mac[side].rx_q.size() == 0 && env.mac[side].rx_cur == null)
      env.mac[side].rx_q.push_back(waiting.copy());
    env.cycles(2);

    // frames counted from here on reach the released instance
    frames_at_release = env.mac[side].rx_frames;
    env.apb_vif[side].rst_n <= 1'b1;
    env.apb_vif[side].psel <= 1'b1;
    env.apb_vif[side].penable <= 1'b0;
    env.apb_vif[side].pwrite <= 1'b0;
    env.apb_vif[side].paddr <= R_ID;
    env.cycles(1);
    if (waiting != null && env.mac_vif[side].rx_tvalid !== 1'b1)
      tb_fail("reset", "no MAC beat waiting in the first cycle after reset");
    if (env.mac_vif[side].rx_tready !== 1'b0)
      tb_fail("reset", "rx_tready high in the first cycle after reset, before the init sweep");
    env.apb_vif[side].penable <= 1'b1;
    env.cycles(1);
    if (env.apb_vif[side].pready !== 1'b1) tb_fail("reset", "APB access after reset answered with a wait state");
    value = env.apb_vif[side].prdata;
    env.apb_vif[side].psel <= 1'b0;
    env.apb_vif[side].penable <= 1'b0;
    env.apb[side].lock.put();
    if (value != ID_VALUE)
      tb_fail("reset", $sformatf("ID read in the first cycle after reset on %s gave 0x%08x", side_name(side), value));
  endtask

  // CQ of one side moved onto one host port before any entry is written
  task automatic move_cq(jsl_tb_env env, int side, int index, int port);
    jsl_tb_cq cq = env.model.cqs[side][index];
    addr_t base = cq.base;
    base[env.cfg.steer_bit] = port[0];
    cq.base = base;
    env.model.mark_cq(side, cq);
    env.sw[side].cq_write(cq);
  endtask

  // AXI ERROR RESPONSES, one client each, on the port given by +PORT
  function automatic int port_arg();
    int port = 0;
    void'($value$plusargs("PORT=%d", port));
    return port;
  endfunction

  function automatic bit [1:0] port_resp(int port);
    return port[0] ? RESP_DECERR : RESP_SLVERR;
  endfunction

  // TESTS
  // a responder read fails after the Read was acknowledged, so the requester runs into the retry limit
  task automatic resp_read_error(jsl_tb_env env, int port, bit [1:0] resp);
    localparam int QPN = 21;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg first;
    jsl_tb_msg read;
    jsl_tb_msg m;
    jsl_tb_fault fault;
    qp_watch watch = new();
    start_fast(env);
    add_watch(env, 0, watch, QPN);
    fast_pair(env, QPN, a, b);
    env.post(first, 0, QPN, OP_WRITE, 2048);
    env.wait_done(100000);

    // the Read's source sits on the chosen port of B, whose reads are slow there, so the later Writes
    // are acknowledged before the read fails
    snapshot(env);
    watch.restart();
    env.axi[2+port].rd_extra = 2000;
    env.sw[1].align_port(port);
    env.post(read, 0, QPN, OP_READ_REQ, 4096, 0, 0, 0);
    fault = env.axi[2+port].add_fault(0, read.remote_va, read.remote_va + 4096, 0, 0, resp);
    for (int n = 0; n < 3; n++) env.post(m, 0, QPN, OP_WRITE, 1024, 0, 0, 0);
    env.ring(0, QPN);
    env.model.fail_sends(0, QPN, read.msn, ST_RETRY);
    env.sw[1].want_counter(CNT_QP_ERRORS, 1);
    env.sw[1].want_counter(CNT_RETX_TIMEOUT, 0);
    env.sw[1].want_counter(CNT_TIMEOUTS, 0);
    env.wait_done(400000);

    // B answers the ACK_REQs until its read fails, and each answer restarts the count
    if (fault.hits == 0) tb_fail("responder read", "no read of the Read's source was answered with an error");
    expect_error(env, 1, QPN, ST_LOCAL_HOST);
    expect_ack_req_limit(env, watch, read.t_cqe[0], "responder read");
    check_counters(env);
    env.finish();
  endtask

  task automatic test_fail_resp_read(jsl_tb_env env);
    resp_read_error(env, 0, RESP_SLVERR);
  endtask

  task automatic test_fail_axi_resp_read(jsl_tb_env env);
    resp_read_error(env, port_arg(), RESP_DECERR);
  endtask

  // the peer QP is destroyed while the requester waits for credit
  task automatic test_fail_peer_gone(jsl_tb_env env);
    localparam int QPN = 23;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_msg sent[$];
    jsl_tb_msg waiting[$];
    jsl_tb_cq cq;
    qp_watch watch = new();
    start_fast(env);
    add_watch(env, 0, watch, QPN);
    fast_pair(env, QPN, a, b);

    // B's receive CQ holds two entries and is never returned, so B stops retiring and A runs out of credit
    cq = env.model.cqs[1][b.recv_cq];
    cq.log2 = 1;
    env.sw[1].cq_write(cq);
    env.sw[1].hold_cq[b.recv_cq] = 1;
    for (int n = 0; n < 12; n++) begin
      env.post(m, 0, QPN, OP_WRITE_IMM, 64, 0, 0, 0);
      if (n < 2 + MSG_WIN) sent.push_back(m);
      else waiting.push_back(m);
    end
    env.ring(0, QPN);
    wait_sends(env, sent, 100000, "peer gone");
    env.cycles(20 * FAST_US);
    foreach (waiting[i])
      if (waiting[i].send_cqe_seen) tb_fail("peer gone", $sformatf("%s completed without credit", waiting[i].describe()));

    // B's held messages are abandoned with its QP
    watch.restart();
    snapshot(env);
    env.model.abandon_recvs(1, QPN);
    env.sw[1].destroy(QPN);
    env.model.qps[1].delete(QPN);
    env.model.fail_sends(0, QPN, waiting[0].msn, ST_RETRY);
    wait_sends(env, waiting, 400000, "peer gone");
    env.wait_done(10000);

    expect_ack_req_limit(env, watch, waiting[0].t_cqe[0], "peer gone");
    env.sw[1].want_counter(CNT_QP_ERRORS, 0);
    check_counters(env);
    env.finish();
  endtask

  // every packet of one QP is lost in both directions, beside two healthy QPs
  task automatic test_fail_blackhole(jsl_tb_env env);
    localparam int QPN = 25;
    localparam int MSGS = 3;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_qp healthy[$];
    jsl_tb_msg m;
    jsl_tb_msg lost[2][$];
    qp_watch watch[2];
    start_fast(env);
    for (int s = 0; s < 2; s++) begin
      watch[s] = new();
      watch[s].drop_all = 1;
      add_watch(env, s, watch[s], QPN);
    end
    fast_pair(env, QPN, a, b);
    for (int i = 0; i < 2; i++) begin
      jsl_tb_qp ha;
      jsl_tb_qp hb;
      pair(env, 27 + 2 * i, 100, ha, hb);
      env.connect(ha, hb);
      healthy.push_back(ha);
    end

    snapshot(env);
    for (int s = 0; s < 2; s++) begin
      for (int n = 0; n < MSGS; n++) begin
        env.post(m, s, QPN, OP_WRITE, 1024, 0, 0, 0);
        lost[s].push_back(m);
      end
      env.model.fail_sends(s, QPN, lost[s][0].msn, ST_RETRY);
      want_resend_limit(env, s, MSGS);
    end
    env.ring(0, QPN);
    env.ring(1, QPN);
    traffic_both_ways(env, healthy, 6, 8192);
    env.wait_done(600000);

    for (int s = 0; s < 2; s++) begin
      string who = $sformatf("black hole %s", side_name(s));
      expect_error(env, s, QPN, ST_RETRY);
      foreach (healthy[i]) env.sw[s].expect_state(healthy[i].qpn, QPS_RTS);
      expect_resend_bursts(watch[s], who);
      check_retry_times(env, who, watch[s].t_retx, watch[s].t_retx_from, lost[s][0].t_cqe[0], MIN_TIMEOUT_US);
    end
    check_counters(env);
    env.finish();
  endtask

  // the responder accepts a Read and its READ_RESP packets never arrive
  task automatic test_fail_read_unanswered(jsl_tb_env env);
    localparam int QPN = 31;
    localparam int READ_LEN = 8192;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg read;
    jsl_tb_msg m;
    qp_watch watch[2];
    int read_pkts = READ_LEN / 4096;
    start_fast(env);
    for (int s = 0; s < 2; s++) begin
      watch[s] = new();
      add_watch(env, s, watch[s], QPN);
    end
    watch[1].drop_opcode = OP_READ_RESP;
    fast_pair(env, QPN, a, b);

    snapshot(env);
    env.post(read, 0, QPN, OP_READ_REQ, READ_LEN, 0, 0, 0);
    env.post(m, 0, QPN, OP_WRITE, 1024, 0, 0, 0);
    env.ring(0, QPN);
    env.model.fail_sends(0, QPN, read.msn, ST_RETRY);
    want_resend_limit(env, 1, read_pkts);
    env.wait_done(600000);

    // B reaches its own retry limit first, because A's ACK_REQs are answered until then
    expect_error(env, 1, QPN, ST_RETRY);
    expect_resend_bursts(watch[1], "read unanswered, READ_RESP from B");
    expect_ack_req_limit(env, watch[0], read.t_cqe[0], "read unanswered");
    check_counters(env);
    env.finish();
  endtask

  // QP moved to ERROR by software while READ_RESP and WRITE bursts wait for slow write responses
  task automatic test_fail_flush_slow(jsl_tb_env env);
    localparam int QPN = 33;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_msg reads[$];
    jsl_tb_msg writes[$];
    longint unsigned deadline;
    start(env);
    pair(env, QPN, 200, a, b);
    env.connect(a, b);
    env.axi[0].wr_extra = 2000;
    env.axi[1].wr_extra = 2000;

    for (int n = 0; n < 4; n++) begin
      env.post(m, 0, QPN, OP_READ_REQ, 8192, 0, 0, 0);
      reads.push_back(m);
      env.post(m, 1, QPN, OP_WRITE, 8192, 0, 0, 0);
      writes.push_back(m);
    end
    env.model.fail_sends(0, QPN, reads[0].msn, ST_FLUSH);
    env.model.may_fail_sends(1, QPN, ST_FLUSH);
    env.ring(0, QPN);
    env.ring(1, QPN);

    // move to ERROR while READ_RESP and WRITE bursts at A wait for their write responses
    deadline = tb_cycle + 100000;
    forever begin
      bit read_open = 0;
      bit write_open = 0;
      foreach (reads[i]) if (reads[i].bytes_seen > reads[i].bytes_acked) read_open = 1;
      foreach (writes[i]) if (writes[i].bytes_seen > writes[i].bytes_acked) write_open = 1;
      if (read_open && write_open) break;
      if (tb_cycle >= deadline) tb_fail("flush slow", "READ_RESP and WRITE placement never outstanding together at A");
      env.cycles(4);
    end
    foreach (reads[i]) if (reads[i].send_cqe_seen) tb_fail("flush slow", "a Read completed before the flush");
    env.sw[0].modify_error(a);
    wait_sends(env, reads, 100000, "flush slow");
    env.sw[0].destroy(QPN);
    env.sw[1].modify_error(b);
    wait_sends(env, writes, 100000, "flush slow");
    env.sw[1].destroy(QPN);
    drain_host(env, 0);
    drain_host(env, 1);
    env.model.qps[0].delete(QPN);
    env.model.qps[1].delete(QPN);
    env.wait_done(10000);
    env.finish();
  endtask

  // 512 QPs to one peer that is reset: every QP reaches the retry limit and is flushed
  task automatic test_fail_peer_reset_512(jsl_tb_env env);
    localparam int COUNT = 512;
    jsl_tb_qp qa[$];
    longint unsigned frames_at_release;
    jsl_tb_cq scq[2];
    jsl_tb_cq rcq[2];
    jsl_tb_msg m;
    start_fast(env);
    env.sw[0].apb.write(R_RX_RESERVE, 0);
    for (int s = 0; s < 2; s++) begin
      scq[s] = env.new_cq(s);
      rcq[s] = env.new_cq(s);
      scq[s].log2 = 11;
      rcq[s].log2 = 2;
      env.model.mark_cq(s, scq[s]);
      env.sw[s].cq_write(scq[s]);
      env.sw[s].cq_write(rcq[s]);
      env.sw[s].cq_list.push_back(scq[s].index);
    end
    for (int i = 0; i < COUNT; i++) begin
      jsl_tb_qp q[2];
      pair(env, i, MIN_TIMEOUT_US, q[0], q[1]);
      for (int s = 0; s < 2; s++) begin
        q[s].send_cq = scq[s].index;
        q[s].recv_cq = rcq[s].index;
        q[s].sq_log2 = 2;
        q[s].gen = 3;  // a fresh QP is created at 1 and reaches RTS at 3
      end
      qa.push_back(q[0]);
      fork
        bring_up_qp(env, 0, q[0]);
        bring_up_qp(env, 1, q[1]);
      join
    end

    reset_one(env, 1, 16, null, frames_at_release);
    snapshot(env);
    foreach (qa[i]) begin
      jsl_tb_msg first;
      env.post(first, 0, qa[i].qpn, OP_WRITE, 256, 0, 0, 0);
      env.post(m, 0, qa[i].qpn, OP_WRITE, 256, 0, 0, 1);
      env.model.fail_sends(0, qa[i].qpn, first.msn, ST_RETRY);
    end
    env.sw[0].want_counter(CNT_QP_ERRORS, COUNT);
    env.sw[0].want_counter(CNT_RETX_NACK, 0);
    env.sw[0].want_counter(CNT_ACK_REQ, 0);
    env.wait_done(300000);

    // the error commands may still run after the flush CQEs, and QP_INFO shows each once it has run
    for (int waited = 0;; waited += 256) begin
      int moves;
      env.sw[0].counter_moves(CNT_QP_ERRORS, moves);
      if (moves >= COUNT) break;
      if (waited > 200000)
        tb_fail("peer reset", $sformatf("QP_ERRORS moved by %0d after all flush CQEs, %0d QPs failed", moves, COUNT));
      env.cycles(256);
    end
    foreach (qa[i]) env.sw[0].expect_state(qa[i].qpn, QPS_ERROR, 4);
    env.sw[0].check_counters();
    env.sw[0].expect_irq_error(1);
    env.finish();
  endtask

  // create, RTR and RTS of one QP whose CQs exist, writing only the arguments that change
  task automatic bring_up_qp(jsl_tb_env env, int s, jsl_tb_qp q);
    bit [7:0] gen;
    qp_state_e steps[3] = '{QPS_RESET, QPS_RTR, QPS_RTS};
    cmd_op_e ops[3] = '{CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_MODIFY};
    for (int k = 0; k < 3; k++) begin
      env.sw[s].qp_args(q, steps[k]);
      env.sw[s].command_lazy(ops[k], q.qpn, 13, gen);
      if (gen != 8'(k + 1))
        tb_fail(env.sw[s].who(), $sformatf("QP %0d reached generation %0d at step %0d, expected %0d", q.qpn, gen, k,
                                           k + 1));
    end
    env.model.qps[s][q.qpn] = q;
  endtask

  task automatic axi_setup(jsl_tb_env env, int qpn, output int port, output jsl_tb_qp a, output jsl_tb_qp b);
    port = port_arg();
    start(env);
    pair(env, qpn, 200, a, b);
  endtask

  // a LOCAL_HOST error at A alone: its QP reaches ERROR and B's stays in RTS
  function automatic void want_local_error(jsl_tb_env env);
    env.sw[0].want_counter(CNT_QP_ERRORS, 1);
    env.sw[1].want_counter(CNT_QP_ERRORS, 0);
  endfunction

  task automatic expect_local_error(jsl_tb_env env, int qpn, jsl_tb_fault fault, string who, string what);
    env.wait_done(200000);
    if (fault.hits == 0) tb_fail(who, $sformatf("no %s was answered with an error", what));
    expect_error(env, 0, qpn, ST_LOCAL_HOST);
    env.sw[1].expect_state(qpn, QPS_RTS);
    check_counters(env);
    env.finish();
  endtask

  // host access of A that fails once
  typedef enum {
    AXI_WQE,
    AXI_REQ_READ,
    AXI_PLACE
  } axi_client_e;

  // One failed access of the client on the port given by +PORT moves A's QP to ERROR with LOCAL_HOST, and B's
  // stays in RTS.
  task automatic fail_axi_local(jsl_tb_env env, int qpn, axi_client_e client);
    int port;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_msg first;
    jsl_tb_fault fault;
    addr_t base;
    string who;
    string what;
    axi_setup(env, qpn, port, a, b);
    case (client)
      AXI_WQE: begin
        a.sq_log2 = 6;
        base = a.sq_base;
        base[env.cfg.steer_bit] = port[0];
        a.sq_base = base;
      end
      AXI_PLACE: env.sw[0].apb.write(R_ACK_COUNT, 1);
      default: ;
    endcase
    env.connect(a, b);
    if (client == AXI_WQE) fault = env.axi[port].add_fault(0, a.sq_base, a.sq_base + 4096, 0, 1, port_resp(port));
    snapshot(env);

    case (client)
      AXI_WQE: begin
        for (int n = 0; n < 3; n++) begin
          env.post(m, 0, qpn, OP_WRITE, 1024, 0, 0, n == 2);
          m.unread = 1;
          if (n == 0) first = m;
        end
        who  = "WQE fetch error";
        what = "WQE fetch";
      end
      AXI_REQ_READ: begin
        env.sw[0].align_port(port);
        env.post(first, 0, qpn, OP_WRITE, 2048, 0, 0, 0);
        fault = env.axi[port].add_fault(0, first.local_va, first.local_va + 2048, 0, 0, port_resp(port));
        for (int n = 0; n < 2; n++) begin
          env.sw[0].align_port(1 - port);
          env.post(m, 0, qpn, OP_WRITE, 1024, 0, 0, 0);
        end
        env.ring(0, qpn);
        who  = "requester read error";
        what = "payload read";
      end
      default: begin
        env.sw[0].align_port(port);
        env.post(m, 1, qpn, OP_WRITE_IMM, 2048, 0, 0, 1);
        fault = env.axi[port].add_fault(1, m.dst_addr, m.dst_addr + 2048, 0, 0, port_resp(port));
        m.recv_status = ST_LOCAL_HOST;
        env.model.loosen(m);
        who  = "placement error";
        what = "placement write";
      end
    endcase

    // a failed requester access sends nothing of the message
    if (client != AXI_PLACE) begin
      env.model.fail_sends(0, qpn, first.msn, ST_LOCAL_HOST);
      env.sw[1].want_counter(CNT_RX_PKTS, 0);
    end
    want_local_error(env);
    expect_local_error(env, qpn, fault, who, what);
  endtask

  task automatic test_fail_axi_wqe(jsl_tb_env env);
    fail_axi_local(env, 35, AXI_WQE);
  endtask

  task automatic test_fail_axi_req_read(jsl_tb_env env);
    fail_axi_local(env, 37, AXI_REQ_READ);
  endtask

  task automatic test_fail_axi_place(jsl_tb_env env);
    fail_axi_local(env, 39, AXI_PLACE);
  endtask

  task automatic test_fail_axi_cqe(jsl_tb_env env);
    localparam int QPN = 41;
    int port;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_fault fault;
    jsl_tb_cq cq;
    axi_setup(env, QPN, port, a, b);
    env.connect(a, b);
    move_cq(env, 0, a.send_cq, port);
    cq = env.model.cqs[0][a.send_cq];
    fault = env.axi[port].add_fault(1, cq.base, cq.base + addr_t'(CQE_BYTES << cq.log2), 0, 1, port_resp(port));
    snapshot(env);
    env.post(m, 0, QPN, OP_WRITE, 1024);
    env.wait_done(200000);
    if (fault.hits == 0) tb_fail("CQE write error", "no CQE write was answered with an error");
    env.cycles(2 * env.cfg.host_lat);
    env.sw[0].expect_cqe_err(cq.index, 0);
    cq.lost[0] = 1;

    // the producer index counts the lost entry, and the QP carries on
    for (int n = 0; n < 3; n++) env.post(m, 0, QPN, OP_WRITE, 1024);
    env.wait_done(200000);
    env.sw[0].expect_state(QPN, QPS_RTS);
    env.sw[0].expect_irq_error(0);
    env.sw[0].want_counter(CNT_QP_ERRORS, 0);
    env.sw[0].want_counter(CNT_CQE_ERRORS_ID, 1);
    check_counters(env);
    env.finish();
  endtask

  // B alone is reset in mid-traffic, A's QPs run into the retry limit, then new pairs run clean
  task automatic test_fail_reset_one(jsl_tb_env env);
    jsl_tb_qp qps[$];
    jsl_tb_qp fresh[$];
    qp_watch watch = new();
    bit [31:0] value;
    longint unsigned frames_before;
    int drops;
    int failed;
    int moves;
    start_fast(env);
    for (int i = 0; i < 4; i++) begin
      jsl_tb_qp a;
      jsl_tb_qp b;
      fast_pair(env, 43 + 2 * i, a, b);
      qps.push_back(a);
    end
    add_watch(env, 0, watch, qps[0].qpn);
    random_traffic(env, 0, qps, 8, 16384);
    env.cycles(600 + rnd(400));

    snapshot(env);
    foreach (qps[i]) env.model.may_fail_sends(0, qps[i].qpn, ST_RETRY);
    reset_one(env, 1, 16, watch.last, frames_before);
    env.wait_done(600000);

    // a QP with work left at the reset reaches ERROR, the others stay in RTS
    failed = 0;
    foreach (qps[i]) begin
      if (qps[i].failed[0]) begin
        env.sw[0].expect_state(qps[i].qpn, QPS_ERROR);
        failed++;
      end else begin
        env.sw[0].expect_state(qps[i].qpn, QPS_RTS);
      end
    end
    if (failed == 0) tb_fail("reset one", "no QP of A had work left at the reset");
    env.sw[0].counter_moves(CNT_QP_ERRORS, moves);
    if (moves != failed) tb_fail("reset one", $sformatf("A counts %0d QP errors, %0d QPs failed", moves, failed));

    // every frame B took after its reset is dropped and counted once
    wait_delivered(env, 1);
    env.cycles(1000);
    drops = 0;
    for (int id = 1; id < DROP_CAUSES; id++) begin
      env.sw[1].read_counter(id, value);
      drops += int'(value);
    end
    env.sw[1].read_counter(CNT_RX_PKTS, value);
    if (value != 0) tb_fail("reset one", $sformatf("B accepted %0d packets without a QP", value));
    if (longint'(drops) != longint'(env.mac[1].rx_frames - frames_before))
      tb_fail("reset one", $sformatf("B counts %0d drops for %0d frames taken after its reset", drops,
                                     env.mac[1].rx_frames - frames_before));

    // recreated pairs run in both directions
    foreach (qps[i]) begin
      env.sw[0].destroy(qps[i].qpn);
      env.model.qps[0].delete(qps[i].qpn);
    end
    env.setup_host(1);
    fast_timers(env, 1);
    env.epoch++;
    connect_many(env, 4, 24'h000400, 0, fresh, 100);
    traffic_both_ways(env, fresh, 4, 16384);
    env.wait_done(600000);
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "fail_resp_read": test_fail_resp_read(env);
      "fail_peer_gone": test_fail_peer_gone(env);
      "fail_blackhole": test_fail_blackhole(env);
      "fail_read_unanswered": test_fail_read_unanswered(env);
      "fail_flush_slow": test_fail_flush_slow(env);
      "fail_peer_reset_512": test_fail_peer_reset_512(env);
      "fail_axi_wqe": test_fail_axi_wqe(env);
      "fail_axi_req_read": test_fail_axi_req_read(env);
      "fail_axi_resp_read": test_fail_axi_resp_read(env);
      "fail_axi_place": test_fail_axi_place(env);
      "fail_axi_cqe": test_fail_axi_cqe(env);
      "fail_reset_one": test_fail_reset_one(env);
      default: found = 0;
    endcase
  endtask

endpackage
