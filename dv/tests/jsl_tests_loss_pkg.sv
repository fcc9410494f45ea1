package jsl_tests_loss_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tests_pkg::*;

  localparam int LOSS_PPM = 10000;  // 1 % of every frame kind
  localparam int CHUNK_WAITS = 57;  // counter id, QP directions queued for a counter chunk
  localparam int US_CYCLES = 384;
  localparam int TAIL_LATE = 64 + 48 + 256;  // wheel, send path and the fabric's line model
  localparam int TAIL_FRAME = 64;  // from the MAC to the fabric's log, a 4 KB frame and the egress check
  localparam int SLOW_READ = 1500;
  localparam int FETCH_SLOW = 3000;  // cycles added to A's host reads while a flush meets its WQE fetch
  localparam int FETCH_WQES = 16;
  localparam int FETCH_RESERVE = 8;
  localparam int RETIRE_TIMEOUT_US = 50;
  localparam int MASS_TIMEOUT_US = 20;  // cycles added to the responder's host reads in read_jobs_resend
  localparam int MEASURE_US = 255;  // reorder time while the delay spread is measured
  localparam int ACK_DELAY_RESET = 768;
  localparam int NACK_LATENCY = 256;  // receive pipeline, ACK queue and the egress check
  localparam int RACE_ACK_DELAY = 128;

  // HOOKS
  // log of the data packets of one direction and of the ACKs and NACKs of the other
  class psn_log extends jsl_tb_hook;
    int qpn = -1;  // every QP when negative
    int resent[longint];  // copies with the retransmission flag, by QP and PSN
    longint unsigned sent_at[longint][$];  // every copy
    int nack_count[int];  // by NACK code
    longint nack_key[$];  // QP and PSN of every resource and RNR NACK
    longint unsigned nack_t[$];

    function longint key(int q, int psn);
      return (longint'(q) << 24) | longint'(psn);
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      longint k = key(f.dqpn, f.psn);
      int code;
      if (qpn >= 0 && f.dqpn != qpn) return;
      if (f.opcode == OP_ACK) begin
        code = f.data[f.th+TH_OFF_ACK_NACK];
        if (code == NACK_NONE) return;
        if (nack_count.exists(code)) nack_count[code]++;
        else nack_count[code] = 1;
        if (code == NACK_RESOURCE || code == NACK_RNR) begin
          nack_key.push_back(k);
          nack_t.push_back(tb_cycle);
        end
        return;
      end
      if (f.opcode > OP_READ_RESP) return;
      sent_at[k].push_back(tb_cycle);
      if (f.flags[FLAG_RETX]) resent[k] = resent.exists(k) ? resent[k] + 1 : 1;
    endfunction

    function int copies_of(longint k);
      return resent.exists(k) ? resent[k] : 0;
    endfunction

    function int nacks(int code);
      return nack_count.exists(code) ? nack_count[code] : 0;
    endfunction
  endclass

  // keeps copies of the data packets of one QP until the test sends them
  class keep_copies extends jsl_tb_hook;
    int qpn;
    bit enable = 1;
    jsl_tb_frame kept[$];

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (!enable || f.dqpn != qpn || f.opcode > OP_READ_RESP) return;
      kept.push_back(f.copy());
    endfunction

    function void release_all(jsl_tb_fabric fabric);
      foreach (kept[i]) fabric.send(kept[i], 1 + rnd(64));
    endfunction
  endclass

  // delays the ACKs of one QP
  class delay_acks extends jsl_tb_hook;
    int qpn;
    int unsigned delay;
    int delayed;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (f.dqpn != qpn || f.opcode != OP_ACK) return;
      f.extra_delay = delay;
      delayed++;
    endfunction
  endclass

  // Loses the first copy of one PSN and stops every ACK that still shows it as a hole, so the requester
  // learns of the loss only from the GAP NACK, which is dropped or delivered at a chosen cycle, and from its timer.
  class race_hook extends jsl_tb_hook;
    int qpn;
    int psn;
    int span;  // PSNs of the round
    bit open;
    bit drop_nack;
    longint offset;  // NACK arrival at the requester after the first send of psn
    longint unsigned t_send;
    int resent[];
    int nacks;
    int stopped;

    function void arm(int first_psn, int count, bit drop, longint at);
      psn = first_psn & 24'hFF_FFFF;
      span = count;
      drop_nack = drop;
      offset = at;
      resent = new[count];
      nacks = 0;
      stopped = 0;
      t_send = 0;
      open = 1;
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      int d;
      longint extra;
      if (f.dqpn != qpn || !open) return;
      if (fabric.src_side == 0) begin
        if (f.opcode > OP_READ_RESP) return;
        d = (f.psn - psn) & 24'hFF_FFFF;
        if (d >= span) return;
        if (f.flags[FLAG_RETX]) resent[d]++;
        else if (d == 0) begin
          t_send = tb_cycle;
          f.drop = 1;
        end
        return;
      end
      if (f.opcode != OP_ACK) return;
      if (f.get24(f.th + TH_OFF_ACK_PSN + 1) != psn) return;
      if (f.data[f.th+TH_OFF_ACK_NACK] == NACK_GAP && f.psn == psn && nacks == 0) begin
        nacks++;
        if (drop_nack) begin
          f.drop = 1;
          return;
        end
        extra = longint'(t_send) + offset - longint'(tb_cycle) - longint'(fabric.path_delay[f.path]);
        if (extra <= 0)
          tb_fail("race hook", $sformatf("NACK for PSN 0x%06x seen %0d cycles after the send, too late for offset %0d",
                                         psn, tb_cycle - t_send, offset));
        f.extra_delay = int'(extra);
        return;
      end
      f.drop = 1;
      stopped++;
    endfunction
  endclass

  // keeps the first copy of chosen PSNs, and the first retransmitted copy of others, until the test sends them
  class keep_psns extends jsl_tb_hook;
    bit keep_first[longint];
    bit keep_retx[longint];
    jsl_tb_frame kept[longint];
    int early_retx;  // retransmissions of a kept first copy while it is kept
    bit kept_first[longint];

    function longint key(int q, int psn);
      return (longint'(q) << 24) | longint'(psn & 24'hFF_FFFF);
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      longint k = key(f.dqpn, f.psn);
      if (f.opcode > OP_READ_RESP) return;
      if (!f.flags[FLAG_RETX] && keep_first.exists(k) && keep_first[k]) begin
        keep_first[k] = 0;
        kept[k] = f.copy();
        kept_first[k] = 1;
        f.drop = 1;
      end else if (f.flags[FLAG_RETX] && keep_retx.exists(k) && keep_retx[k]) begin
        keep_retx[k] = 0;
        kept[k] = f.copy();
        kept_first.delete(k);
        f.drop = 1;
      end else if (f.flags[FLAG_RETX] && kept_first.exists(k)) early_retx++;
    endfunction

    function void release_one(jsl_tb_fabric fabric, longint k);
      fabric.send(kept[k], 1);
      kept.delete(k);
      kept_first.delete(k);
    endfunction
  endclass

  // MANY QUEUE PAIRS
  // 256 CQs cannot give every QP its own pair, so these QPs share CQs
  function automatic jsl_tb_cq make_cq(jsl_tb_env env, int s, int log2);
    jsl_tb_cq cq = new();
    cq.side = s;
    cq.index = env.next_cq[s]++;
    cq.log2 = log2;
    cq.base = CQ_REGION + addr_t'(cq.index + 256 * env.epoch) * 64'h10_0000;
    env.model.cqs[s][cq.index] = cq;
    env.model.mark_cq(s, cq);
    return cq;
  endfunction

  // Each CQ of 128 entries fills one 4 KB page, so all its CQEs go to one host port and are written in ring order.
  class shared_cqs;
    int send_cq[2][$];
    int recv_cq[2][$];
    int next;

    function void pick(jsl_tb_qp q[2]);
      for (int s = 0; s < 2; s++) begin
        q[s].send_cq = send_cq[s][next % send_cq[s].size()];
        q[s].recv_cq = recv_cq[s][next % recv_cq[s].size()];
      end
      next++;
    endfunction
  endclass

  task automatic make_shared_cqs(jsl_tb_env env, shared_cqs cqs, int count = 32);
    jsl_tb_cq cq;
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < 2 * count; i++) begin
        cq = make_cq(env, s, 7);
        env.sw[s].cq_write(cq);
        env.sw[s].cq_list.push_back(cq.index);
        if (i % 2 == 0) cqs.send_cq[s].push_back(cq.index);
        else cqs.recv_cq[s].push_back(cq.index);
      end
    end
  endtask

  task automatic write_args(jsl_tb_env env, int s, int first, int last);
    for (int i = first; i <= last; i++) env.sw[s].apb.write(R_CMD_ARG0 + 16'(4 * i), env.sw[s].args[i]);
  endtask

  // create, RTR and RTS of one side, with rq_post receive slots posted
  task automatic bring_side(jsl_tb_env env, jsl_tb_qp q, int s, int rq_post);
    bit [7:0] gen;
    env.sw[s].qp_args(q, QPS_RESET);
    env.sw[s].command_ok(CMD_QP_CREATE, q.qpn, 13, gen);
    env.sw[s].qp_args(q, QPS_RTR);
    env.sw[s].command_ok(CMD_QP_MODIFY, q.qpn, 13, gen);
    if (rq_post > 0) env.sw[s].apb.write(R_RQ_DB, {4'd0, 12'(q.qpn), 16'(rq_post)});
    q.rq_pi = rq_post;
    env.sw[s].qp_args(q, QPS_RTS);
    env.sw[s].command_ok(CMD_QP_MODIFY, q.qpn, 13, gen);
  endtask

  // a pair on the shared CQs, both sides brought up at once
  task automatic connect_shared(jsl_tb_env env, shared_cqs cqs, jsl_tb_qp qa, jsl_tb_qp qb, int rq_post_a = 256,
                                int rq_post_b = 256);
    jsl_tb_qp q[2];
    bit [7:0] start_gen[2];
    int state;
    q[0] = qa;
    q[1] = qb;
    cqs.pick(q);
    for (int s = 0; s < 2; s++) begin
      env.sw[s].qp_query(q[s].qpn, state, start_gen[s]);
      if (state != QPS_NONE)
        tb_fail(env.sw[s].who(), $sformatf("QP %0d in state %0d before create", q[s].qpn, state));
    end
    for (int s = 0; s < 2; s++) q[s].gen = start_gen[1-s] + 8'd3;
    fork
      bring_side(env, q[0], 0, rq_post_a);
      bring_side(env, q[1], 1, rq_post_b);
    join
    for (int s = 0; s < 2; s++) begin
      q[s].gen = start_gen[s] + 8'd3;
      env.model.qps[s][q[s].qpn] = q[s];
    end
  endtask

  // pairs on QP numbers qpn_of(0) and up on the shared CQs, with random first PSNs when psn_base is negative
  task automatic connect_shared_many(jsl_tb_env env, shared_cqs cqs, int count, ref jsl_tb_qp qps[$],
                                     input int timeout_us = 0, input int psn_base = -1);
    jsl_tb_qp a;
    jsl_tb_qp b;
    for (int i = 0; i < count; i++) begin
      if (psn_base < 0) a = env.new_qp(0, qpn_of(i), qpn_of(i), 24'($urandom), 24'($urandom));
      else a = env.new_qp(0, qpn_of(i), qpn_of(i), 24'(psn_base + i), 24'(psn_base + 'h1000 + i));
      b = env.new_qp(1, qpn_of(i), qpn_of(i), a.recv_psn, a.send_psn);
      if (timeout_us > 0) begin
        a.timeout_us = timeout_us;
        b.timeout_us = timeout_us;
      end
      connect_shared(env, cqs, a, b);
      qps.push_back(a);
    end
  endtask

  // QP_CREATE alone on every QP number of one side not listed in busy, all with the same arguments
  task automatic create_idle(jsl_tb_env env, int s, bit busy[int]);
    jsl_tb_qp template_qp = env.new_qp(s, 0, 0, 24'd0, 24'd0);
    int result;
    bit [7:0] gen;
    template_qp.send_cq = 0;
    template_qp.recv_cq = 0;
    env.sw[s].qp_args(template_qp, QPS_RESET);
    for (int i = 0; i < 13; i++) env.sw[s].apb.write(R_CMD_ARG0 + 16'(4 * i), env.sw[s].args[i]);
    for (int qpn = 0; qpn < QP_NUM_P; qpn++) begin
      if (busy.exists(qpn)) continue;
      env.sw[s].command(CMD_QP_CREATE, qpn, 0, result, gen);
      if (result != 0) tb_fail(env.sw[s].who(), $sformatf("create of idle QP %0d returned result %0d", qpn, result));
    end
  endtask

  task automatic expect_no_errors(jsl_tb_env env, int side, string who);
    bit [31:0] errors;
    env.sw[side].read_counter(int'(CNT_QP_ERRORS), errors);
    if (errors != 0) tb_fail(who, $sformatf("%s moved %0d QPs to ERROR", side_name(side), errors));
  endtask

  // COUNTERS
  typedef struct {
    bit [31:0] retx_nack;
    bit [31:0] retx_timeout;
    bit [31:0] timeouts;
    bit [31:0] ack_req;
  } retx_counts_t;

  task automatic read_retx(jsl_tb_env env, int side, output retx_counts_t c);
    env.sw[side].read_counter(int'(CNT_RETX_NACK), c.retx_nack);
    env.sw[side].read_counter(int'(CNT_RETX_TIMEOUT), c.retx_timeout);
    env.sw[side].read_counter(int'(CNT_TIMEOUTS), c.timeouts);
    env.sw[side].read_counter(int'(CNT_ACK_REQ), c.ack_req);
  endtask

  function automatic retx_counts_t retx_delta(retx_counts_t from, retx_counts_t to);
    retx_counts_t d;
    d.retx_nack = to.retx_nack - from.retx_nack;
    d.retx_timeout = to.retx_timeout - from.retx_timeout;
    d.timeouts = to.timeouts - from.timeouts;
    d.ack_req = to.ack_req - from.ack_req;
    return d;
  endfunction

  function automatic string retx_text(retx_counts_t d);
    return $sformatf("RETX_NACK +%0d, RETX_TIMEOUT +%0d, TIMEOUTS +%0d, ACK_REQ +%0d", d.retx_nack, d.retx_timeout,
                     d.timeouts, d.ack_req);
  endfunction

  // TESTS
  // reorder time, timeout and path mask of a live QP on both sides
  task automatic set_reorder_time(jsl_tb_env env, jsl_tb_qp qps[$], int reorder_us);
    bit [7:0] gen;
    foreach (qps[i]) begin
      for (int s = 0; s < 2; s++) begin
        jsl_tb_qp q = env.model.qps[s][(s == 0) ? qps[i].qpn : qps[i].rqpn];
        q.reorder_us = reorder_us;
        env.sw[s].args[3] = {8'(q.recv_cq), 8'(reorder_us), 16'(MR_PD)};
        env.sw[s].args[4] = 32'(q.timeout_us);
        env.sw[s].args[5] = q.path_mask;
        write_args(env, s, 3, 5);
        env.sw[s].command_ok(CMD_QP_ATTR, q.qpn, 0, gen);
      end
    end
  endtask

  // Resend sources and the audit of every resent data packet of one round. The refusal counts are the
  // responder's drops that answer with NACK RESOURCE or RNR.
  typedef struct {
    retx_counts_t retx;
    int loss_events;
    int timeout_events;
    bit [31:0] refused[4];
    bit [31:0] ack_window;
  } source_counts_t;

  localparam drop_e REFUSALS[4] = '{DROP_BMP_POOL, DROP_MSG_WINDOW, DROP_READ_JOBS, DROP_RQ_EMPTY};

  task automatic read_sources(jsl_tb_env env, int side, output source_counts_t c);
    read_retx(env, side, c.retx);
    c.loss_events = env.rate.count(side, 1);
    c.timeout_events = env.rate.count(side, 2);
    foreach (REFUSALS[i]) env.sw[1-side].read_counter(int'(REFUSALS[i]), c.refused[i]);
    env.sw[side].read_counter(int'(DROP_ACK_WINDOW), c.ack_window);
  endtask

  function automatic void print_sources(int side, source_counts_t from, source_counts_t to);
    int refused = 0;
    foreach (REFUSALS[i]) refused += int'(to.refused[i] - from.refused[i]);
    $display("loss figure: %s resend sources: RETX_NACK %0d (loss events %0d, so %0d after refusals), RETX_TIMEOUT %0d",
             side_name(side), to.retx.retx_nack - from.retx.retx_nack, to.loss_events - from.loss_events,
             int'(to.retx.retx_nack - from.retx.retx_nack) - (to.loss_events - from.loss_events),
             to.retx.retx_timeout - from.retx.retx_timeout);
    $display("loss figure: %s timeouts %0d (timeout events %0d), ACK_REQ %0d, refusals at the peer %0d, ACK_WINDOW %0d",
             side_name(side), to.retx.timeouts - from.retx.timeouts, to.timeout_events - from.timeout_events,
             to.retx.ack_req - from.retx.ack_req, refused, to.ack_window - from.ack_window);
  endfunction

  function automatic void start_audit(jsl_tb_env env);
    for (int s = 0; s < 2; s++) begin
      env.fabric[s].clear_audit();
      env.fabric[s].back = env.fabric[1-s];
      env.fabric[s].audit = 1;
      // payload read, frame build and the wait behind frames already fetched
      env.fabric[s].audit_margin = env.cfg.host_lat + env.cfg.host_jitter + 256;
    end
  endfunction

  function automatic void print_audit(jsl_tb_env env);
    string names[4] = '{"all_lost", "acked", "unacked", "in_flight"};
    for (int s = 0; s < 2; s++) begin
      jsl_tb_fabric f = env.fabric[s];
      $display("FIGURE loss_resend_class_%s: all_lost=%0d acked=%0d unacked=%0d in_flight=%0d (margin %0d cycles)",
               side_name(s), f.resend_class[RESEND_ALL_LOST], f.resend_class[RESEND_ACKED],
               f.resend_class[RESEND_UNACKED], f.resend_class[RESEND_IN_FLIGHT], f.audit_margin);
      foreach (f.back.nacks_in[code])
        $display("loss figure: %0d NACKs of code %0d reached %s", f.back.nacks_in[code], code, side_name(s));
      for (int k = RESEND_ACKED; k <= RESEND_UNACKED; k++)
        foreach (f.resend_cases[k][i]) $display("  %s resend %s: %s", side_name(s), names[k], f.resend_cases[k][i]);
    end
  endfunction

  // The figure-1 configuration without loss, then again at 1 % loss of data packets. The reorder time of the
  // second round is taken from the one-way delays within one QP that the fabric showed in the first.
  task automatic test_loss_figure(jsl_tb_env env);
    jsl_tb_qp qps[$];
    int per_qp = 4;
    int timeout_us = 100;
    int reorder_us;
    real free_pct;
    real loss_pct;
    real ratio;
    real share;
    source_counts_t from[2];
    source_counts_t to[2];
    longint unsigned lost0;
    longint unsigned flagged0[2];
    longint unsigned lost;
    longint unsigned flagged;
    longint unsigned queued;
    int by_decision = 0;
    int by_timeout = 0;
    void'($value$plusargs("MSGS=%d", per_qp));
    void'($value$plusargs("TIMEOUT_US=%d", timeout_us));
    env.cfg.loss_data_only = !$test$plusargs("LOSS_ALL");
    figure_fabric(env);
    start(env);
    connect_many(env, 64, 24'h000100, 0, qps, timeout_us, MEASURE_US);

    // loss-free reference
    measure_delays(env);
    write_round(env, qps, per_qp, free_pct);
    $display("FIGURE loss_free_goodput_pct=%0.2f", free_pct);
    drain(env);
    reorder_us = measured_reorder_us(env, US_CYCLES, "loss figure");
    if (!$value$plusargs("REORDER_US=%d", reorder_us) && reorder_us > 255)
      tb_fail("loss figure", "a packet of one QP trails a later one by more than 254 us");
    $display("loss figure: %0d PSNs of one QP overtake an earlier one, reorder time %0d us",
             env.fabric[0].max_qp_overtake, reorder_us);
    set_reorder_time(env, qps, reorder_us);
    for (int s = 0; s < 2; s++) begin
      read_sources(env, s, from[s]);
      flagged0[s] = env.fabric[s].data_retx;
    end
    $display("loss figure: without loss A resent %0d after NACK and %0d after %0d timeouts", from[0].retx.retx_nack,
             from[0].retx.retx_timeout, from[0].retx.timeouts);
    lost0 = env.fabric[0].data_lost + env.fabric[1].data_lost;

    // the same round at 1 % loss
    env.cfg.loss_ppm = LOSS_PPM;
    $display("loss figure: 1%% loss of %s", env.cfg.loss_data_only ? "data packets" : "every frame");
    start_audit(env);
    write_round(env, qps, per_qp, loss_pct);
    drain(env);
    lost = env.fabric[0].data_lost + env.fabric[1].data_lost - lost0;
    flagged = 0;
    for (int s = 0; s < 2; s++) begin
      longint unsigned sent = env.fabric[s].data_retx - flagged0[s];
      read_sources(env, s, to[s]);
      print_sources(s, from[s], to[s]);
      queued = longint'(to[s].retx.retx_nack - from[s].retx.retx_nack) +
          longint'(to[s].retx.retx_timeout - from[s].retx.retx_timeout);
      $display("loss figure: %s queued %0d resends, %0d left flagged", side_name(s), queued, sent);
      if (queued < sent)
        tb_fail("loss figure", $sformatf("%s counts %0d queued resends, below the %0d flagged data packets it sent",
                                         side_name(s), queued, sent));
      flagged += sent;
      by_decision += to[s].loss_events - from[s].loss_events;
      by_timeout += int'(to[s].retx.retx_timeout - from[s].retx.retx_timeout);
    end
    print_audit(env);
    $display("loss figure: %0d data packets lost, %0d retransmitted", lost, flagged);
    if (lost == 0) tb_fail("loss figure", "no data packet was lost");
    ratio = real'(flagged) / real'(lost);
    share = 100.0 * loss_pct / free_pct;
    $display("FIGURE loss_retx_ratio=%0.3f", ratio);
    $display("FIGURE loss_goodput_pct=%0.2f", share);
    $display("FIGURE loss_repairs: loss_decision=%0d timeout=%0d", by_decision, by_timeout);
    if (ratio > 1.2)
      tb_fail("loss figure", $sformatf("%0d packets retransmitted for %0d lost, at most 1.2 times required", flagged,
                                       lost));
    if (share < 85.0)
      tb_fail("loss figure", $sformatf("goodput %0.2f%% of the loss-free %0.2f%%, at least 85%% required", loss_pct,
                                       free_pct));
    if (by_timeout > by_decision)
      tb_fail("loss figure", $sformatf("timeouts queued %0d resends, more than the %0d PSNs the loss decision declared lost",
                                       by_timeout, by_decision));
    env.finish();
  endtask

  // RESOURCE AND RNR NACKS
  // Every refused PSN is resent once at the next expiry of its QP's timer, so each NACK is followed by exactly one
  // resend within the initial timeout, one wheel slot and a payload read.
  task automatic check_refusals(jsl_tb_env env, psn_log data_log, psn_log nack_log, drop_e cause, int code,
                                int timeout_us, string who, output int refused);
    bit [31:0] drops;
    int per_psn[longint];
    longint unsigned limit = longint'(timeout_us + 1) * 384 + 2 * env.cfg.host_lat + 1024;
    foreach (nack_log.nack_key[i]) begin
      longint k = nack_log.nack_key[i];
      per_psn[k] = per_psn.exists(k) ? per_psn[k] + 1 : 1;
      if (!data_log.sent_at.exists(k)) tb_fail(who, $sformatf("NACK for PSN 0x%06x, which was never sent", k & 24'hFF_FFFF));
      begin
        longint unsigned t = 0;
        foreach (data_log.sent_at[k][j])
          if (data_log.sent_at[k][j] > nack_log.nack_t[i] && (t == 0 || data_log.sent_at[k][j] < t)) t = data_log.sent_at[k][j];
        if (t == 0)
          tb_fail(who, $sformatf("QP %0d PSN 0x%06x refused at cycle %0d and never sent again", k >> 24,
                                 k & 24'hFF_FFFF, nack_log.nack_t[i]));
        if (t - nack_log.nack_t[i] > limit)
          tb_fail(who, $sformatf("QP %0d PSN 0x%06x refused at cycle %0d and resent %0d cycles later, limit %0d",
                                 k >> 24, k & 24'hFF_FFFF, nack_log.nack_t[i], t - nack_log.nack_t[i], limit));
      end
    end
    foreach (per_psn[k])
      if (data_log.copies_of(k) != per_psn[k])
        tb_fail(who, $sformatf("QP %0d PSN 0x%06x refused %0d times and resent %0d times", k >> 24, k & 24'hFF_FFFF,
                               per_psn[k], data_log.copies_of(k)));
    env.sw[1].read_counter(int'(cause), drops);
    if (drops != nack_log.nacks(code))
      tb_fail(who, $sformatf("B counts %0d drops of %s, it sent %0d NACKs with code %0d", drops, cause.name(),
                             nack_log.nacks(code), code));
    refused = per_psn.size();
    $display("%s: %0d refusals of %0d PSNs", who, drops, refused);
  endtask

  task automatic expect_no_retry(jsl_tb_env env, retx_counts_t c0, retx_counts_t c1, int resends, string who);
    retx_counts_t d = retx_delta(c0, c1);
    $display("%s: A queued %0d resends by loss decision and refusal, %0d after %0d timeouts, %0d ACK_REQ", who,
             d.retx_nack, d.retx_timeout, d.timeouts, d.ack_req);
    if (d.timeouts != 0 || d.retx_timeout != 0)
      tb_fail(who, $sformatf("refusals counted %0d timeouts and %0d timeout resends", d.timeouts, d.retx_timeout));
    if (resends >= 0 && d.retx_nack != resends)
      tb_fail(who, $sformatf("RETX_NACK moved by %0d for %0d resent refused PSNs", d.retx_nack, resends));
  endtask

  // data packets from A and the NACKs from B, of one QP or of every QP when qpn is negative
  function automatic void log_refusals(jsl_tb_env env, psn_log data_log, psn_log nack_log, int qpn);
    data_log.qpn = qpn;
    nack_log.qpn = qpn;
    env.fabric[0].hooks.push_back(data_log);
    env.fabric[1].hooks.push_back(nack_log);
  endfunction

  // every refusal answered by one resend at an expiry that is not a retry, and no QP of A in ERROR
  task automatic check_refusal_round(jsl_tb_env env, psn_log data_log, psn_log nack_log, drop_e cause, int code,
                                     int timeout_us, retx_counts_t first, string who, output int refused);
    retx_counts_t second;
    read_retx(env, 0, second);
    check_refusals(env, data_log, nack_log, cause, code, timeout_us, who, refused);
    expect_no_retry(env, first, second, nack_log.nacks(code), who);
    expect_no_errors(env, 0, who);
  endtask

  // SENDs to an empty receive ring, posted only after ten initial timeouts
  task automatic test_rnr_resend(jsl_tb_env env);
    shared_cqs cqs = new();
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    psn_log data_log = new();
    psn_log nack_log = new();
    retx_counts_t first;
    int refused;
    start(env);
    log_refusals(env, data_log, nack_log, 23);
    make_shared_cqs(env, cqs);
    a = new_pair(env, 23, 24'h001200, 24'h001300, 20, -1, b);
    connect_shared(env, cqs, a, b, 256, 0);
    read_retx(env, 0, first);
    for (int n = 0; n < 4; n++) env.post(m, 0, 23, OP_SEND, 1000 + 500 * n, 0, 0, n == 3);
    env.cycles(10 * a.timeout_us * 384);
    env.sw[1].apb.write(R_RQ_DB, {4'd0, 12'(23), 16'(256)});
    b.rq_pi = 256;
    env.wait_done(800000);
    drain(env);
    check_refusal_round(env, data_log, nack_log, DROP_RQ_EMPTY, NACK_RNR, a.timeout_us, first, "rnr_resend", refused);
    if (refused != 4) tb_fail("rnr_resend", $sformatf("%0d of the 4 SENDs were refused", refused));
    env.sw[0].expect_state(23, QPS_RTS);
    env.sw[1].expect_state(23, QPS_RTS);
    env.finish();
  endtask

  // More Reads in flight than the responder has read job records. The responder's payload reads are slow, so
  // the later READ_REQs of every QP arrive while its first max_rd Reads still wait for their responses, and the
  // first round alone holds more records than the pool.
  task automatic test_read_jobs_resend(jsl_tb_env env);
    shared_cqs cqs = new();
    jsl_tb_qp qps[$];
    jsl_tb_msg m;
    psn_log data_log = new();
    psn_log nack_log = new();
    retx_counts_t first;
    int refused;
    int count = 160;
    int per_qp = RD_HELD;
    start(env);
    for (int p = 2; p < 4; p++) env.axi[p].rd_extra = SLOW_READ;
    log_refusals(env, data_log, nack_log, -1);
    make_shared_cqs(env, cqs);
    connect_shared_many(env, cqs, count, qps, 0, 'h2000);
    read_retx(env, 0, first);
    for (int n = 0; n < per_qp; n++) foreach (qps[i]) env.post(m, 0, qps[i].qpn, OP_READ_REQ, 4096, 0, 0, 0);
    foreach (qps[i]) env.ring(0, qps[i].qpn);
    env.wait_done();
    drain(env);
    check_refusal_round(env, data_log, nack_log, DROP_READ_JOBS, NACK_RESOURCE, qps[0].timeout_us, first,
                        "read_jobs_resend", refused);
    if (refused == 0) tb_fail("read_jobs_resend", "no READ_REQ was refused");
    env.finish();
  endtask

  // Reads that retire at the requester while the ACKs of their responses are still in the fabric
  task automatic test_read_retire_ack(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    delay_acks hook = new();
    psn_log nack_log = new();
    bit [31:0] jobs_drops;
    start(env);
    hook.qpn = 25;
    hook.delay = 3000;
    nack_log.qpn = 25;
    env.fabric[0].hooks.push_back(hook);
    env.fabric[1].hooks.push_back(nack_log);
    a = new_pair(env, 25, 24'h004000, 24'h005000, 50, -1, b);
    a.max_rd = 1;
    b.max_rd = 1;
    env.connect(a, b);
    for (int n = 0; n < 8; n++) env.post(m, 0, 25, OP_READ_REQ, 1 + rnd(4096), rnd(64), rnd(64), n == 7);
    env.wait_done(800000);
    if (hook.delayed == 0) tb_fail("read_retire_ack", "no ACK of A was delayed");
    env.sw[1].read_counter(int'(DROP_READ_JOBS), jobs_drops);
    if (jobs_drops != 0 || nack_log.nacks(NACK_RESOURCE) != 0)
      tb_fail("read_retire_ack", $sformatf("B refused %0d READ_REQs for want of a read job and sent %0d resource NACKs",
                                           jobs_drops, nack_log.nacks(NACK_RESOURCE)));
    env.finish();
  endtask

  // GAP NACK AGAINST THE TIMEOUT
  // One round: the first of three packets is lost, the NACK is dropped or delivered at t_send + offset, and the
  // TIMEOUTS counter is polled to find the expiry.
  task automatic race_round(jsl_tb_env env, race_hook hook, jsl_tb_qp a, int first_psn, bit drop, longint offset,
                            output longint t_timeout, output retx_counts_t delta);
    jsl_tb_msg m;
    retx_counts_t c0;
    retx_counts_t c1;
    bit [31:0] value;
    longint unsigned t_start = tb_cycle;
    read_retx(env, 0, c0);
    hook.arm(first_psn, 3, drop, offset);
    while (tb_cycle % 384 != 0) env.cycles(1);
    env.post(m, 0, hook.qpn, OP_WRITE, 3 * 4096, 0, 0);
    t_timeout = -1;
    while (env.model.pending_cqes > 0 || env.model.unplaced() > 0) begin
      env.sw[0].read_counter(int'(CNT_TIMEOUTS), value);
      if (t_timeout < 0 && value != c0.timeouts) t_timeout = longint'(tb_cycle) - longint'(hook.t_send);
      if (tb_cycle - t_start > 400000) tb_fail("race round", "round still open after 400,000 cycles");
    end
    drain(env);
    hook.open = 0;
    read_retx(env, 0, c1);
    delta = retx_delta(c0, c1);
  endtask

  function automatic string round_text(race_hook hook, retx_counts_t d, longint t_timeout);
    return $sformatf("PSN 0x%06x NACK at %0d: resent %0d/%0d/%0d, RETX_NACK +%0d, RETX_TIMEOUT +%0d, TIMEOUTS +%0d at %0d",
                     hook.psn, hook.drop_nack ? -1 : hook.offset, hook.resent[0], hook.resent[1], hook.resent[2],
                     d.retx_nack, d.retx_timeout, d.timeouts, t_timeout);
  endfunction

  task automatic race_setup(jsl_tb_env env, race_hook hook, output jsl_tb_qp a);
    jsl_tb_qp b;
    env.cfg.reorder_depth = 1;
    env.cfg.path_jitter = 0;
    env.cfg.host_jitter = 0;
    start(env);
    // The hole's last packets arrive together, so only the ACK timer sees its age. A short ACK_DELAY brings its
    // GAP NACK well ahead of the 4 us timeout.
    for (int s = 0; s < 2; s++) env.sw[s].apb.write(R_ACK_DELAY, RACE_ACK_DELAY);
    hook.qpn = 27;
    hook_both(env, hook);
    a = new_pair(env, 27, 24'h006000, 24'h007000, 4, 1, b);
    env.connect(a, b);
  endtask

  // the NACK is lost, so the timeout resends the hole alone, the one PSN outstanding when the timer started
  task automatic test_nack_lost_timeout(jsl_tb_env env);
    race_hook hook = new();
    jsl_tb_qp a;
    retx_counts_t d;
    longint t_timeout;
    race_setup(env, hook, a);
    for (int k = 0; k < 4; k++) begin
      race_round(env, hook, a, int'(a.send_psn) + 3 * k, 1, 0, t_timeout, d);
      $display("nack_lost_timeout: %s", round_text(hook, d, t_timeout));
      if (hook.nacks != 1) tb_fail("nack_lost_timeout", $sformatf("%0d GAP NACKs for the hole", hook.nacks));
      if (d.timeouts != 1 || d.retx_timeout != 1 || d.retx_nack != 0 || hook.resent[0] != 1 || hook.resent[1] != 0 ||
          hook.resent[2] != 0)
        tb_fail("nack_lost_timeout", $sformatf("expected one timeout resending the hole alone: %s",
                                               round_text(hook, d, t_timeout)));
    end
    env.sw[0].expect_state(27, QPS_RTS);
    env.finish();
  endtask

  // the NACK reaches the requester at every cycle from 64 before to 16 after the expiry seen in a first round
  task automatic test_nack_at_timeout(jsl_tb_env env);
    race_hook hook = new();
    jsl_tb_qp a;
    retx_counts_t d;
    longint t_ref;
    longint t_timeout;
    int psn;
    int early = 64;
    string text;
    void'($value$plusargs("EARLY=%d", early));
    race_setup(env, hook, a);
    psn = int'(a.send_psn);
    race_round(env, hook, a, psn, 1, 0, t_ref, d);
    $display("nack_at_timeout: reference %s", round_text(hook, d, t_ref));
    if (t_ref < 0) tb_fail("nack_at_timeout", "no timeout in the reference round");
    for (longint offset = t_ref - early; offset <= t_ref + 16; offset++) begin
      psn += 3;
      race_round(env, hook, a, psn, 0, offset, t_timeout, d);
      text = round_text(hook, d, t_timeout);
      $display("nack_at_timeout: %s", text);
      if (hook.nacks != 1) tb_fail("nack_at_timeout", $sformatf("%0d GAP NACKs for the hole: %s", hook.nacks, text));
      if (hook.resent[0] != 1) tb_fail("nack_at_timeout", $sformatf("the hole must leave once more: %s", text));
      if (d.timeouts == 1) begin
        if (d.retx_timeout != 1 || d.retx_nack != 0 || hook.resent[1] != 0 || hook.resent[2] != 0)
          tb_fail("nack_at_timeout", $sformatf("expiry first, it resends the hole alone and nothing else: %s", text));
        if (t_timeout < t_ref - 384 || t_timeout > t_ref + 384)
          tb_fail("nack_at_timeout", $sformatf("expiry at %0d, the initial timeout expired at %0d: %s", t_timeout,
                                               t_ref, text));
      end else if (d.timeouts == 0) begin
        if (d.retx_timeout != 0 || d.retx_nack != 1 || hook.resent[1] != 0 || hook.resent[2] != 0)
          tb_fail("nack_at_timeout", $sformatf("NACK first, it resends the hole alone and the expiry is dropped: %s",
                                               text));
      end else tb_fail("nack_at_timeout", $sformatf("more than one expiry: %s", text));
      if (offset < t_ref - early + 16 && d.timeouts != 0)
        tb_fail("nack_at_timeout", $sformatf("NACK well ahead of the expiry, yet the expiry was taken: %s", text));
      if (offset > t_ref && d.timeouts != 1)
        tb_fail("nack_at_timeout", $sformatf("NACK after the expiry was counted, yet no expiry was taken: %s", text));
    end
    env.sw[0].expect_state(27, QPS_RTS);
    env.finish();
  endtask

  // COUNTER CHUNKS
  // The pool may run short on either side of a QP: a send window waits in the scheduler, a receive window is
  // refused with a resource NACK and its peer resends. Either is allowed, so the test asks only that the pool
  // was short (some join was counted), that every refusal on the wire was counted, that each refused QP joined
  // a waiter queue, and that no QP failed. Every message completing shows that no QP direction was refused for
  // ever.
  task automatic check_chunk_refusals(jsl_tb_env env, psn_log nack_log[2], string who);
    bit [31:0] drops[2];
    bit [31:0] bitmap_drops[2];
    bit [31:0] waits[2];
    bit [31:0] errors[2];
    int refused_qps[2];
    int most = 0;
    int per_qp[int];
    for (int s = 0; s < 2; s++) begin
      bit seen[int];
      env.sw[s].read_counter(int'(DROP_MSG_WINDOW), drops[s]);
      env.sw[s].read_counter(int'(DROP_BMP_POOL), bitmap_drops[s]);
      env.sw[s].read_counter(CHUNK_WAITS, waits[s]);
      env.sw[s].read_counter(int'(CNT_QP_ERRORS), errors[s]);
      foreach (nack_log[s].nack_key[i]) begin
        int q = int'(nack_log[s].nack_key[i] >> 24);
        per_qp[q] = per_qp.exists(q) ? per_qp[q] + 1 : 1;
        seen[q] = 1;
      end
      refused_qps[s] = seen.size();
      $display("%s: %s counts %0d MSG_WINDOW and %0d BMP_POOL drops, %0d chunk waits, sent %0d resource NACKs to %0d QPs",
               who, side_name(s), drops[s], bitmap_drops[s], waits[s], nack_log[s].nacks(NACK_RESOURCE),
               refused_qps[s]);
    end
    foreach (per_qp[q]) if (per_qp[q] > most) most = per_qp[q];
    $display("%s: one QP refused at most %0d times", who, most);
    for (int s = 0; s < 2; s++) begin
      if (drops[s] + bitmap_drops[s] != nack_log[s].nacks(NACK_RESOURCE))
        tb_fail(who, $sformatf("%s counts %0d MSG_WINDOW and %0d BMP_POOL drops, it sent %0d resource NACKs",
                               side_name(s), drops[s], bitmap_drops[s], nack_log[s].nacks(NACK_RESOURCE)));
      if (errors[s] != 0) tb_fail(who, $sformatf("%s moved %0d QPs to ERROR", side_name(s), errors[s]));

      // a QP refused only for want of a bitmap need not join a chunk queue
      if (bitmap_drops[s] == 0 && waits[s] < refused_qps[s])
        tb_fail(who, $sformatf("%s counts %0d chunk waits, %0d QPs were refused a receive chunk", side_name(s),
                               waits[s], refused_qps[s]));
    end
    if (waits[0] + waits[1] == 0)
      tb_fail(who, $sformatf("%0d refusals and no chunk wait, the pool was never short", drops[0] + drops[1]));
  endtask

  // Messages of one opcode both ways on count QPs, then the refusal checks. With idle_rest every other QP number
  // is created as well.
  task automatic chunk_traffic(jsl_tb_env env, string who, opcode_e op, int count, bit idle_rest);
    shared_cqs cqs = new();
    jsl_tb_qp qps[$];
    jsl_tb_msg m;
    psn_log nack_log[2];
    bit busy[int];
    int per_qp = 2;
    int len = 8192;
    void'($value$plusargs("MSGS=%d", per_qp));
    void'($value$plusargs("LEN=%d", len));
    start(env);
    for (int s = 0; s < 2; s++) begin
      nack_log[s] = new();
      env.fabric[s].hooks.push_back(nack_log[s]);
    end
    make_shared_cqs(env, cqs);
    if (idle_rest) begin
      for (int i = 0; i < count; i++) busy[qpn_of(i)] = 1;
      fork
        create_idle(env, 0, busy);
        create_idle(env, 1, busy);
      join
      $display("%s: %0d idle QPs created at cycle %0d", who, QP_NUM_P - count, tb_cycle);
    end
    connect_shared_many(env, cqs, count, qps);
    $display("%s: %0d busy QPs up at cycle %0d", who, count, tb_cycle);
    for (int n = 0; n < per_qp; n++)
      foreach (qps[i]) for (int s = 0; s < 2; s++) env.post(m, s, qps[i].qpn, op, len, 0, 0, 0);
    foreach (qps[i]) for (int s = 0; s < 2; s++) env.ring(s, qps[i].qpn);
    env.wait_done();
    drain(env);
    check_chunk_refusals(env, nack_log, who);
    env.finish();
  endtask

  // more busy QPs than the send share of the pool, Writes both ways, among 4,096 created QPs
  task automatic test_chunk_fair_writes(jsl_tb_env env);
    int count = 600;
    void'($value$plusargs("BUSY=%d", count));
    chunk_traffic(env, "chunk_fair_writes", OP_WRITE, count, 1);
  endtask

  // SENDs both ways on 512 QPs, which only the receive reserve keeps from a deadlock
  task automatic test_chunk_reserve_sends(jsl_tb_env env);
    chunk_traffic(env, "chunk_reserve_sends", OP_SEND, 512, 0);
  endtask

  // BITMAP REUSE
  // A late copy of a repaired PSN arrives after its bitmap went to another QP. The whole pool of B is taken
  // first: one gap by a READ_RESP of a Read that B sent, and 511 gaps by Writes of A, which keeps no receive
  // reserve so that its sends can take all but one chunk.
  task automatic test_bitmap_reuse(jsl_tb_env env);
    shared_cqs cqs = new();
    jsl_tb_qp qps[$];
    jsl_tb_qp x;
    jsl_tb_qp r;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    keep_psns hook = new();
    longint late;
    longint keys[$];
    bit [31:0] pool_drops;
    bit [31:0] dup0;
    bit [31:0] dup1;
    bit [31:0] errors;
    int writers = BMP_NUM_P - 1;
    longint unsigned sent;
    start(env);
    env.fabric[0].hooks.push_back(hook);
    env.sw[0].apb.write(R_RX_RESERVE, 0);
    make_shared_cqs(env, cqs);
    x = new_pair(env, qpn_of(0), 24'h008000, 24'h009000, 20, 1, b);
    connect_shared(env, cqs, x, b);
    for (int i = 1; i <= writers + 1; i++) begin
      // the longest reorder time keeps every gap un-NACKed while the pool fills
      a = new_pair(env, qpn_of(i), 24'h00A000 + 24'(i), 24'h00B000, 1000, 255, b);
      connect_shared(env, cqs, a, b);
      if (i == 1) r = a;
      else qps.push_back(a);
    end
    $display("bitmap_reuse: %0d QPs up at cycle %0d", writers + 2, tb_cycle);

    // the hole of X is repaired by a later copy while the first retransmitted copy is kept
    late = hook.key(x.qpn, x.send_psn);
    hook.keep_first[late] = 1;
    hook.keep_retx[late] = 1;
    env.post(m, 0, x.qpn, OP_WRITE, 3 * 4096, 0, 0);
    env.wait_done(400000);
    drain(env);
    if (!hook.kept.exists(late)) tb_fail("bitmap_reuse", "X was repaired without a kept retransmission");
    $display("bitmap_reuse: X repaired at cycle %0d", tb_cycle);

    // every other QP opens a gap at B, the first by a READ_RESP
    hook.keep_first[hook.key(r.qpn, r.send_psn)] = 1;
    env.post(m, 1, r.qpn, OP_READ_REQ, 2 * 4096, 0, 0);
    while (hook.kept.size() < 2) env.cycles(64);
    drain(env);
    foreach (qps[i]) hook.keep_first[hook.key(qps[i].qpn, qps[i].send_psn)] = 1;
    sent = env.fabric[0].data_frames;
    foreach (qps[i]) env.post(m, 0, qps[i].qpn, OP_WRITE, 2 * 4096, 0, 0);
    while (env.fabric[0].data_frames < sent + 2 * writers) env.cycles(64);
    drain(env);
    if (hook.kept.size() != writers + 2)
      tb_fail("bitmap_reuse", $sformatf("%0d packets kept, expected %0d", hook.kept.size(), writers + 2));
    $display("bitmap_reuse: %0d gaps open at cycle %0d", writers + 1, tb_cycle);
    env.sw[1].read_counter(int'(DROP_MSG_WINDOW), pool_drops);
    if (pool_drops != 0)
      tb_fail("bitmap_reuse", $sformatf({"B refused %0d receive messages a counter chunk with %0d receive windows and one ",
                                         "send window open in its pool of %0d"}, pool_drops, writers, CHUNK_NUM_P));
    if (hook.early_retx != 0) env.dump_counters();
    if (hook.early_retx != 0)
      tb_fail("bitmap_reuse", $sformatf("%0d kept packets were resent before every gap was open", hook.early_retx));
    env.sw[1].read_counter(int'(DROP_BMP_POOL), pool_drops);
    if (pool_drops != 0)
      tb_fail("bitmap_reuse", $sformatf("%0d gaps opened with X's bitmap freed, B refused %0d for want of a bitmap",
                                        writers + 1, pool_drops));

    // the late copy of X is a duplicate
    env.sw[1].read_counter(int'(DROP_DUPLICATE), dup0);
    hook.release_one(env.fabric[0], late);
    drain(env);
    env.sw[1].read_counter(int'(DROP_DUPLICATE), dup1);
    if (dup1 - dup0 != 1)
      tb_fail("bitmap_reuse", $sformatf("late copy of X moved the DUPLICATE counter by %0d", dup1 - dup0));

    foreach (hook.kept[k]) keys.push_back(k);
    foreach (keys[i]) hook.release_one(env.fabric[0], keys[i]);
    env.wait_done();
    drain(env);
    $display("bitmap_reuse: every message done at cycle %0d", tb_cycle);
    env.dump_counters();
    env.sw[1].read_counter(int'(DROP_BMP_POOL), pool_drops);
    env.sw[0].read_counter(int'(CNT_QP_ERRORS), errors);
    if (pool_drops != 0 || errors != 0)
      tb_fail("bitmap_reuse", $sformatf("%0d BMP_POOL drops at B, %0d QPs in ERROR at A", pool_drops, errors));
    env.finish();
  endtask

  // TAIL LOSS
  // Loses the first copy of the last packet of one message of one QP, logs every copy sent after it, and the
  // first cycle at which each cumulative PSN of the QP's ACKs passed the fabric.
  class tail_hook extends jsl_tb_hook;
    int qpn;
    int msn = -1;  // message whose last packet is lost, none while negative
    int psn;
    int path;
    longint unsigned t_drop;
    longint unsigned t_resend;
    int resend_path;
    int resent;  // copies of the lost PSN with the retransmission flag
    int others;  // other data packets of the QP with the flag
    longint unsigned first_ack[int];

    function void arm(int m);
      msn = m;
      psn = -1;
      resent = 0;
      others = 0;
      t_resend = 0;
      first_ack.delete();
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      int cum;
      if (f.dqpn != qpn || msn < 0) return;
      if (fabric.src_side == 1) begin
        if (f.opcode != OP_ACK) return;
        cum = f.get24(f.th + TH_OFF_ACK_PSN + 1);
        if (!first_ack.exists(cum)) first_ack[cum] = tb_cycle;
        return;
      end
      if (f.opcode > OP_READ_RESP) return;
      if (f.flags[FLAG_RETX]) begin
        if (f.psn != psn) others++;
        else if (resent++ == 0) begin
          t_resend = tb_cycle;
          resend_path = f.path;
        end
      end else if (psn < 0 && f.msn == msn && f.flags[FLAG_LAST]) begin
        psn = f.psn;
        path = f.path;
        t_drop = tb_cycle;
        f.drop = 1;
      end
    endfunction
  endclass

  // One round: messages of the given lengths from A, the last packet of the last one lost. Nothing follows it,
  // so no SACK or GAP NACK shows the hole, and the QP's timer alone repairs it with one retry.
  task automatic tail_round(jsl_tb_env env, tail_hook hook, jsl_tb_qp a, opcode_e ops[$], int lens[$]);
    jsl_tb_msg m;
    retx_counts_t c0;
    retx_counts_t c1;
    retx_counts_t d;
    int events0 = env.rate.count(0, 2, a.qpn);
    longint unsigned t0 = env.model.timeout_cycles(a.timeout_us, 1, US_CYCLES);
    longint unsigned t_ref;
    longint unsigned early;
    longint unsigned late;
    int delay = 0;
    jsl_tb_rate_event e;
    string text;
    read_retx(env, 0, c0);
    foreach (ops[i]) begin
      env.post(m, 0, a.qpn, ops[i], lens[i], 0, 0, 0);
      if (i == ops.size() - 1) hook.arm(m.msn);
    end
    env.ring(0, a.qpn);
    env.wait_done(20 * t0);
    drain(env);
    read_retx(env, 0, c1);
    d = retx_delta(c0, c1);
    hook.msn = -1;
    text = $sformatf("QP %0d PSN 0x%06x lost on path %0d at %0d, resent %0d times on path %0d at %0d", a.qpn,
                     hook.psn, hook.path, hook.t_drop, hook.resent, hook.resend_path, hook.t_resend);
    $display("tail_loss: %s, %s", text, retx_text(d));
    if (hook.psn < 0) tb_fail("tail_loss", "the last packet was never sent");
    if (hook.resent != 1 || hook.others != 0)
      tb_fail("tail_loss", $sformatf("%s, and %0d other PSNs resent; the lost PSN alone must leave once more", text,
                                     hook.others));
    if (d.timeouts != 1 || d.retx_timeout != 1 || d.retx_nack != 0 || d.ack_req != 0)
      tb_fail("tail_loss", $sformatf("%s, expected one timeout resending one PSN and nothing else", text));
    if (hook.resend_path != path_of(hook.psn, a.qpn, a.path_mask, 1))
      tb_fail("tail_loss", $sformatf("%s, a resend goes on path %0d", text, path_of(hook.psn, a.qpn, a.path_mask,
                                                                                     1)));

    // The timer was last restarted when una reached the lost PSN, or started when it was sent if una was there
    // already. Cycles are taken at the fabric, so the send is seen a frame later and the ACK a path earlier.
    foreach (env.fabric[1].path_delay[p]) if (env.fabric[1].path_delay[p] > delay) delay = env.fabric[1].path_delay[p];
    t_ref = hook.first_ack.exists(hook.psn) ? hook.first_ack[hook.psn] : hook.t_drop - TAIL_FRAME;
    early = t_ref + t0 - US_CYCLES;
    late = t_ref + longint'(delay) + TAIL_FRAME + t0 + TAIL_LATE + 2 * env.cfg.host_lat;
    if (hook.t_resend < early || hook.t_resend > late)
      tb_fail("tail_loss", $sformatf("%s, the timer was restarted at %0d, so the resend was due in [%0d, %0d]", text,
                                     t_ref, early, late));

    // one TIMEOUT event, charged to the path of una
    if (env.rate.count(0, 2, a.qpn) != events0 + 1)
      tb_fail("tail_loss", $sformatf("%s, %0d TIMEOUT events on the rate hook", text,
                                     env.rate.count(0, 2, a.qpn) - events0));
    foreach (env.rate.events[0][i])
      if (env.rate.events[0][i].kind == 2 && env.rate.events[0][i].qpn == a.qpn) e = env.rate.events[0][i];
    if (e.path != hook.path) tb_fail("tail_loss", $sformatf("%s, TIMEOUT event on path %0d", text, e.path));
  endtask

  // the last packet of a QP's sequence lost, for tails of one, three and five packets and behind other messages
  task automatic test_tail_loss(jsl_tb_env env);
    tail_hook hook = new();
    jsl_tb_qp a;
    jsl_tb_qp b;
    env.cfg.reorder_depth = 1;
    env.cfg.path_jitter = 0;
    env.cfg.host_jitter = 0;
    start(env);
    hook.qpn = 29;
    hook_both(env, hook);
    a = new_pair(env, 29, 24'h00D000, 24'h00E000, 20, -1, b);
    env.connect(a, b);
    tail_round(env, hook, a, '{OP_WRITE}, '{1024});
    tail_round(env, hook, a, '{OP_WRITE_IMM}, '{3 * 4096});
    tail_round(env, hook, a, '{OP_SEND}, '{4 * 4096 + 100});
    tail_round(env, hook, a, '{OP_WRITE, OP_SEND, OP_WRITE_IMM}, '{8192, 300, 2 * 4096 + 1});
    tail_round(env, hook, a, '{OP_WRITE_IMM, OP_WRITE}, '{64, 0});
    env.sw[0].expect_state(29, QPS_RTS);
    env.sw[1].expect_state(29, QPS_RTS);
    expect_no_errors(env, 0, "tail_loss");
    env.finish();
  endtask

  // FLUSH WHILE FETCHING
  // delays every ACK of every QP by a fixed time while enabled
  class hold_acks extends jsl_tb_hook;
    bit enable;
    int unsigned delay;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (enable && f.opcode == OP_ACK) f.extra_delay = delay;
    endfunction
  endclass

  // counts the frames that one side sends to one QP number
  class qp_frames extends jsl_tb_hook;
    int qpn = -1;
    int count;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (f.dqpn == qpn) count++;
    endfunction
  endclass

  localparam int ROUND_ERROR = 0;
  localparam int ROUND_DESTROY = 1;
  localparam int ROUND_RESET = 2;

  // A QP of A is moved to ERROR, destroyed, or moved to ERROR and at once to RESET, while the WQE fetch of its
  // sixteen posted WQEs waits on slow host reads. After a move to ERROR the fetch goes on and every WQE completes
  // with FLUSH, in order. A destroy or a RESET stops the fetch, so FLUSH CQEs may stop at any WQE, and none may
  // follow a gap. B receives no packet of the QP.
  task automatic flush_fetch_round(jsl_tb_env env, shared_cqs cqs, int qpn, int kind, string name);
    qp_frames sent = new();
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_msg list[$];
    bit [31:0] rx0;
    bit [31:0] rx1;
    bit [7:0] gen;
    int seen = 0;
    string what = "reset";
    a = env.new_qp(0, qpn, qpn, 24'h00F100 + 24'(qpn), 24'h00F200 + 24'(qpn));
    b = env.new_qp(1, qpn, qpn, a.recv_psn, a.send_psn);
    connect_shared(env, cqs, a, b);
    // ACKs of the last round may still be on their way to B
    drain(env);
    env.sw[1].read_counter(int'(CNT_RX_PKTS), rx0);
    sent.qpn = qpn;
    env.fabric[0].hooks.push_back(sent);
    for (int p = 0; p < 2; p++) env.axi[p].rd_extra = FETCH_SLOW;
    for (int n = 0; n < FETCH_WQES; n++) begin
      env.post(m, 0, qpn, OP_WRITE, 1024, 0, 0, 0);
      list.push_back(m);
    end
    env.model.fail_sends(0, qpn, list[0].msn, ST_FLUSH);
    env.ring(0, qpn);
    env.cycles(64);
    if (kind == ROUND_ERROR) begin
      env.sw[0].modify_error(a);
      wait_sends(env, list, 100000, name);
      $display("%s: QP %0d moved to ERROR while fetching, every WQE flushed", name, qpn);
      env.sw[0].destroy(qpn);
    end else begin
      if (kind == ROUND_DESTROY) begin
        what = "destroyed";
        if (a.wire_gen < 0) a.wire_gen = a.gen;
        a.gen = a.gen + 8'd1;
        env.sw[0].destroy(qpn);
      end else begin
        // FLUSH CQEs carry the generation of the ERROR
        env.sw[0].modify_error(a);
        env.sw[0].qp_args(a, QPS_RESET);
        env.sw[0].command_ok(CMD_QP_MODIFY, qpn, 13, gen);
        if (gen != a.gen + 8'd1)
          tb_fail(name, $sformatf("QP_MODIFY to RESET of QP %0d gave generation %0d, expected %0d", qpn, gen,
                                  a.gen + 8'd1));
      end
      env.cycles(FETCH_SLOW + 4 * env.cfg.host_lat + 2000);
      foreach (list[i]) begin
        if (list[i].send_cqe_seen && seen != i)
          tb_fail(name, $sformatf("QP %0d: FLUSH CQE of WQE %0d after a WQE without one", qpn, i));
        if (list[i].send_cqe_seen) seen++;
      end
      $display("%s: QP %0d %s while fetching, %0d of %0d WQEs flushed", name, qpn, what, seen, FETCH_WQES);
      env.model.pending_cqes -= a.exp_send.size();
      a.exp_send.delete();
      if (kind == ROUND_RESET) env.sw[0].destroy(qpn);
    end
    for (int p = 0; p < 2; p++) env.axi[p].rd_extra = 0;
    env.sw[1].destroy(qpn);
    drain(env);
    env.sw[1].read_counter(int'(CNT_RX_PKTS), rx1);
    if (sent.count != 0) tb_fail(name, $sformatf("A sent %0d packets to QP %0d", sent.count, qpn));
    if (rx1 != rx0) tb_fail(name, $sformatf("B accepted %0d packets of QP %0d", rx1 - rx0, qpn));
    sent.qpn = -1;
    env.model.qps[0].delete(qpn);
    env.model.qps[1].delete(qpn);

    // the same number again, used at once
    a = env.new_qp(0, qpn, qpn, 24'h00F300 + 24'(qpn), 24'h00F400 + 24'(qpn));
    b = env.new_qp(1, qpn, qpn, a.recv_psn, a.send_psn);
    connect_shared(env, cqs, a, b);
    for (int n = 0; n < 4; n++) env.post(m, n % 2, qpn, n < 2 ? OP_WRITE : OP_SEND, 2048 + 100 * n, 0, 0);
    env.wait_done(200000);
  endtask

  // One Write on each of more QPs than A's send share of the pool less a chunk, with every ACK held so that all
  // their windows are open at once. A chunk lost by a flush makes one of them wait.
  task automatic every_chunk_round(jsl_tb_env env, shared_cqs cqs, hold_acks hold, string name);
    jsl_tb_qp qps[$];
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    bit [31:0] waits0;
    bit [31:0] waits1;
    int count = CHUNK_NUM_P - FETCH_RESERVE - 1;
    for (int i = 0; i < count; i++) begin
      a = env.new_qp(0, qpn_of(i), qpn_of(i), 24'($urandom), 24'($urandom));
      b = env.new_qp(1, qpn_of(i), qpn_of(i), a.recv_psn, a.send_psn);
      if (i < 4) begin
        env.sw[0].destroy(qpn_of(i));
        env.sw[1].destroy(qpn_of(i));
        env.model.qps[0].delete(qpn_of(i));
        env.model.qps[1].delete(qpn_of(i));
      end
      connect_shared(env, cqs, a, b);
      qps.push_back(a);
    end
    $display("%s: %0d QPs up at cycle %0d", name, count, tb_cycle);
    env.sw[0].read_counter(CHUNK_WAITS, waits0);
    hold.delay = 6000;
    hold.enable = 1;
    foreach (qps[i]) env.post(m, 0, qps[i].qpn, OP_WRITE, 1024, 0, 0, 0);
    foreach (qps[i]) env.ring(0, qps[i].qpn);
    env.wait_done();
    hold.enable = 0;
    drain(env);
    env.sw[0].read_counter(CHUNK_WAITS, waits1);
    if (waits1 != waits0)
      tb_fail(name, $sformatf("%0d send windows open at once with a receive reserve of %0d, A counts %0d chunk waits",
                              count, FETCH_RESERVE, waits1 - waits0));
    expect_no_errors(env, 0, name);
  endtask

  // one flush round of each kind given on its own QP number, then every chunk in use at once
  task automatic fetch_rounds(jsl_tb_env env, int kinds[4], string name);
    shared_cqs cqs = new();
    hold_acks hold = new();
    start(env);
    env.fabric[1].hooks.push_back(hold);
    make_shared_cqs(env, cqs);
    env.sw[0].apb.write(R_RX_RESERVE, FETCH_RESERVE);
    foreach (kinds[i]) flush_fetch_round(env, cqs, qpn_of(i), kinds[i], name);
    every_chunk_round(env, cqs, hold, name);
    env.finish();
  endtask

  task automatic test_flush_fetching(jsl_tb_env env);
    fetch_rounds(env, '{ROUND_ERROR, ROUND_DESTROY, ROUND_ERROR, ROUND_DESTROY}, "flush_fetching");
  endtask

  // RESET right behind ERROR while the fetch is out, so the burst returns after the RESET
  task automatic test_reset_fetching(jsl_tb_env env);
    fetch_rounds(env, '{ROUND_RESET, ROUND_RESET, ROUND_RESET, ROUND_RESET}, "reset_fetching");
  endtask

  // READS RETIRED AT FULL RATE
  // one-beat Reads on many QPs, so the requester retires them faster than one every few cycles; no timer may fire
  // during the traffic or in the three timeouts after it
  task automatic test_read_retire_many(jsl_tb_env env);
    shared_cqs cqs = new();
    jsl_tb_qp qps[$];
    jsl_tb_msg m;
    retx_counts_t first[2];
    retx_counts_t second[2];
    retx_counts_t d;
    int count = 512;
    start(env);
    make_shared_cqs(env, cqs);
    connect_shared_many(env, cqs, count, qps, RETIRE_TIMEOUT_US);
    $display("read_retire_many: %0d QPs up at cycle %0d", count, tb_cycle);
    for (int s = 0; s < 2; s++) read_retx(env, s, first[s]);
    for (int n = 0; n < 2; n++) foreach (qps[i]) env.post(m, 0, qps[i].qpn, OP_READ_REQ, 1 + rnd(AXI_SW), rnd(64), rnd(64), 0);
    foreach (qps[i]) env.ring(0, qps[i].qpn);
    env.wait_done();
    $display("read_retire_many: %0d Reads done at cycle %0d", 2 * count, tb_cycle);
    env.cycles(3 * RETIRE_TIMEOUT_US * US_CYCLES);
    for (int s = 0; s < 2; s++) begin
      read_retx(env, s, second[s]);
      d = retx_delta(first[s], second[s]);
      $display("read_retire_many: %s resent %0d and %0d, %0d timeouts, %0d ACK_REQ", side_name(s), d.retx_nack,
               d.retx_timeout, d.timeouts, d.ack_req);
      if (d.retx_nack != 0 || d.retx_timeout != 0 || d.timeouts != 0 || d.ack_req != 0)
        tb_fail("read_retire_many", $sformatf("%s counted a resend, timeout or ACK_REQ", side_name(s)));
      expect_no_errors(env, s, "read_retire_many");
    end
    env.finish();
  endtask

  // MANY TIMEOUTS AT ONCE
  // drops every ACK of the chosen QPs until the QP has sent its first retransmission, and counts those
  class ack_hole extends jsl_tb_hook;
    bit chosen[int];
    int resent[int];
    int dropped;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (!chosen.exists(f.dqpn)) return;
      if (fabric.src_side == 0) begin
        if (f.opcode <= OP_READ_RESP && f.flags[FLAG_RETX]) resent[f.dqpn] = resent.exists(f.dqpn) ? resent[f.dqpn] + 1 : 1;
      end else if (f.opcode == OP_ACK && !resent.exists(f.dqpn)) begin
        f.drop = 1;
        dropped++;
      end
    endfunction
  endclass

  // One one-packet Write on each of 1,024 QPs whose ACKs are lost until its timeout, beside random traffic both
  // ways on eight other pairs. Each of the 1,024 resends its PSN exactly once, after one timeout.
  task automatic test_mass_timeout(jsl_tb_env env);
    shared_cqs cqs = new();
    ack_hole hole = new();
    jsl_tb_qp busy[$];
    jsl_tb_qp mass[$];
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    retx_counts_t first;
    retx_counts_t second;
    retx_counts_t d;
    int count = 1024;
    int twice = 0;
    start(env);
    hook_both(env, hole);
    make_shared_cqs(env, cqs);
    connect_many(env, 8, 24'h000000, 0, busy);
    for (int i = 8; i < 8 + count; i++) begin
      a = env.new_qp(0, qpn_of(i), qpn_of(i), 24'($urandom), 24'($urandom));
      b = env.new_qp(1, qpn_of(i), qpn_of(i), a.recv_psn, a.send_psn);
      a.timeout_us = MASS_TIMEOUT_US;
      b.timeout_us = MASS_TIMEOUT_US;
      connect_shared(env, cqs, a, b);
      mass.push_back(a);
      hole.chosen[a.qpn] = 1;
    end
    $display("mass_timeout: %0d QPs up at cycle %0d", count + 8, tb_cycle);
    read_retx(env, 0, first);
    fork
      traffic_both_ways(env, busy, 16, 20000);
      begin
        foreach (mass[i]) env.post(m, 0, mass[i].qpn, OP_WRITE, 1 + rnd(4096), 0, 0, 0);
        foreach (mass[i]) env.ring(0, mass[i].qpn);
      end
    join
    env.wait_done();
    drain(env);
    read_retx(env, 0, second);
    d = retx_delta(first, second);
    foreach (mass[i]) begin
      int n = hole.resent.exists(mass[i].qpn) ? hole.resent[mass[i].qpn] : 0;
      if (n != 1) begin
        twice++;
        if (twice <= 8) $display("mass_timeout: QP %0d resent its Write %0d times", mass[i].qpn, n);
      end
    end
    $display("mass_timeout: %0d ACKs dropped, A resent %0d after %0d timeouts with %0d ACK_REQ, %0d by refusal",
             hole.dropped, d.retx_timeout, d.timeouts, d.ack_req, d.retx_nack);
    if (twice != 0) tb_fail("mass_timeout", $sformatf("%0d of %0d QPs did not resend their Write exactly once", twice,
                                                      count));
    if (d.retx_timeout != count || d.timeouts != count + d.ack_req)
      tb_fail("mass_timeout", $sformatf("%0d timeouts with %0d ACK_REQ resent %0d PSNs, expected %0d timeout resends",
                                        d.timeouts, d.ack_req, d.retx_timeout, count));
    expect_no_errors(env, 0, "mass_timeout");
    env.finish();
  endtask

  // GAP NACK ON TIME
  // Drops or holds the first copy of chosen PSNs of one QP and logs, by PSN, when the hole opened at the
  // responder (arrival of the next PSN), each GAP NACK naming it and each resent copy.
  class gap_hook extends jsl_tb_hook;
    int qpn;
    bit drop_first[int];
    bit hold_first[int];  // kept until a GAP NACK names the PSN
    int retx_delay;  // cycles added to every resent copy
    jsl_tb_frame held[int];
    int first_path[int];
    longint unsigned t_arrive[int];  // first arrival of each PSN at the responder
    longint unsigned t_nack[int][$];
    longint unsigned t_resend[int][$];
    int resend_path[int][$];
    int other_nacks;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      int code;
      if (f.dqpn != qpn) return;
      if (fabric.src_side == 1) begin
        if (f.opcode != OP_ACK) return;
        code = f.data[f.th+TH_OFF_ACK_NACK];
        if (code == NACK_NONE) return;
        if (code != NACK_GAP) begin
          other_nacks++;
          return;
        end
        t_nack[f.psn].push_back(tb_cycle);
        if (held.exists(f.psn)) begin
          fabric.back.send(held[f.psn], 1);
          held.delete(f.psn);
        end
        return;
      end
      if (f.opcode > OP_READ_RESP) return;
      if (f.flags[FLAG_RETX]) begin
        t_resend[f.psn].push_back(tb_cycle);
        resend_path[f.psn].push_back(f.path);
        if (retx_delay > 0) f.extra_delay = retx_delay;
        return;
      end
      first_path[f.psn] = f.path;
      if (drop_first.exists(f.psn)) f.drop = 1;
      if (hold_first.exists(f.psn)) begin
        held[f.psn] = f.copy();
        f.drop = 1;
      end
    endfunction

    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 0 || f.dqpn != qpn || f.opcode > OP_READ_RESP) return;
      if (!t_arrive.exists(f.psn)) t_arrive[f.psn] = tb_cycle;
    endfunction

    function int nacks(int psn);
      return t_nack.exists(psn) ? t_nack[psn].size() : 0;
    endfunction

    function int resends(int psn);
      return t_resend.exists(psn) ? t_resend[psn].size() : 0;
    endfunction
  endclass

  // one QP on an ordered fabric with fixed path delays, and the resend counters and LOSS events of A before traffic
  task automatic gap_setup(jsl_tb_env env, gap_hook hook, int qpn, int reorder_us, int timeout_us, output jsl_tb_qp a,
                           output retx_counts_t c0, output int events0);
    jsl_tb_qp b;
    env.cfg.reorder_depth = 1;
    env.cfg.path_jitter = 0;
    env.cfg.host_jitter = 0;
    start(env);
    for (int s = 0; s < 2; s++) env.fabric[s].back = env.fabric[1-s];
    hook_both(env, hook);
    hook.qpn = qpn;
    a = new_pair(env, qpn, 24'h00C000, 24'h00C800, timeout_us, reorder_us, b);
    env.connect(a, b);
    read_retx(env, 0, c0);
    events0 = env.rate.count(0, 1, a.qpn);
  endtask

  // The hole at psn opened when the next PSN arrived. Its GAP NACK is due after at least reorder_us and at most
  // R + 1 ticks, one ACK_DELAY and the latency of the pipeline, the ACK queue and the egress check.
  function automatic string check_gap_nack(gap_hook hook, int psn, int reorder_us, string who);
    int next = (psn + 1) & 24'hFF_FFFF;
    longint unsigned t_open;
    longint unsigned early;
    longint unsigned late;
    string text;
    if (!hook.t_arrive.exists(next)) tb_fail(who, $sformatf("PSN 0x%06x after the hole never arrived", next));
    t_open = hook.t_arrive[next];
    early = t_open + longint'(reorder_us) * US_CYCLES;
    late = t_open + longint'(reorder_us + 1) * US_CYCLES + ACK_DELAY_RESET + NACK_LATENCY;
    if (hook.nacks(psn) != 1) tb_fail(who, $sformatf("%0d GAP NACKs name PSN 0x%06x, expected one", hook.nacks(psn), psn));
    text = $sformatf("PSN 0x%06x: hole open at %0d, GAP NACK at %0d (due in [%0d, %0d])", psn, t_open,
                     hook.t_nack[psn][0], early, late);
    if (hook.t_nack[psn][0] < early || hook.t_nack[psn][0] > late) tb_fail(who, text);
    return text;
  endfunction

  // The NACK resends the PSN once on the next usable path, counted in RETX_NACK with one LOSS event on the path
  // of its first copy, and no timeout takes part.
  task automatic check_nack_repairs(jsl_tb_env env, gap_hook hook, jsl_tb_qp a, int psns[$], retx_counts_t c0,
                                    int events0, string who);
    retx_counts_t c1;
    retx_counts_t d;
    read_retx(env, 0, c1);
    d = retx_delta(c0, c1);
    $display("%s: %s, LOSS events +%0d", who, retx_text(d), env.rate.count(0, 1, a.qpn) - events0);
    if (d.retx_nack != psns.size() || d.retx_timeout != 0 || d.timeouts != 0)
      tb_fail(who, $sformatf("expected %0d resends by GAP NACK and no timeout", psns.size()));
    if (env.rate.count(0, 1, a.qpn) - events0 != psns.size())
      tb_fail(who, $sformatf("%0d LOSS events, expected %0d", env.rate.count(0, 1, a.qpn) - events0, psns.size()));
    if (env.rate.count(0, 2, a.qpn) != 0) tb_fail(who, "TIMEOUT event on the rate hook");
    if (hook.other_nacks != 0) tb_fail(who, $sformatf("%0d NACKs other than GAP", hook.other_nacks));
    foreach (psns[i]) begin
      int p = psns[i];
      int want = path_of(p, a.qpn, a.path_mask, 1);
      bit found = 0;
      if (hook.resends(p) != 1) tb_fail(who, $sformatf("PSN 0x%06x resent %0d times", p, hook.resends(p)));
      if (hook.resend_path[p][0] != want)
        tb_fail(who, $sformatf("PSN 0x%06x resent on path %0d, expected %0d", p, hook.resend_path[p][0], want));
      if (hook.t_resend[p][0] < hook.t_nack[p][0])
        tb_fail(who, $sformatf("PSN 0x%06x resent at %0d, before its GAP NACK at %0d", p, hook.t_resend[p][0],
                               hook.t_nack[p][0]));
      foreach (env.rate.events[0][k]) begin
        jsl_tb_rate_event e = env.rate.events[0][k];
        if (e.kind == 1 && e.qpn == a.qpn && e.path == hook.first_path[p] && e.t >= hook.t_nack[p][0] &&
            e.t <= hook.t_resend[p][0])
          found = 1;
      end
      if (!found)
        tb_fail(who, $sformatf("no LOSS event on path %0d of PSN 0x%06x between its NACK and its resend",
                               hook.first_path[p], p));
    end
    foreach (hook.t_resend[p]) begin
      bit listed = 0;
      foreach (psns[i]) if (psns[i] == p) listed = 1;
      if (!listed) tb_fail(who, $sformatf("PSN 0x%06x was resent and never lost", p));
    end
  endtask

  // The third of five packets is lost and nothing follows the fifth, so only the ACK timer can see the hole age.
  task automatic test_gap_nack_tail(jsl_tb_env env);
    gap_hook hook = new();
    jsl_tb_qp a;
    jsl_tb_msg m;
    retx_counts_t c0;
    int lost[$];
    int reorder_us = 4;
    int events0;
    gap_setup(env, hook, 31, reorder_us, 100, a, c0, events0);
    for (int round = 0; round < 3; round++) begin
      int psn = (int'(a.send_psn) + 5 * round + 2) & 24'hFF_FFFF;
      hook.drop_first[psn] = 1;
      lost.push_back(psn);
      env.post(m, 0, a.qpn, OP_WRITE, 5 * 4096, 0, 0);
      env.wait_done(40 * US_CYCLES * (reorder_us + 4));
      drain(env);
      $display("gap_nack_tail: %s", check_gap_nack(hook, psn, reorder_us, "gap_nack_tail"));
    end
    check_nack_repairs(env, hook, a, lost, c0, events0, "gap_nack_tail");
    env.sw[0].expect_state(a.qpn, QPS_RTS);
    env.finish();
  endtask

  // One-packet Writes with a reorder time of 20 us, far more than the 8 messages that can pass a hole on the
  // message credit. Every lost PSN is still repaired by its GAP NACK well ahead of the 200 us timeout.
  task automatic test_gap_nack_single(jsl_tb_env env);
    gap_hook hook = new();
    jsl_tb_qp a;
    jsl_tb_msg m;
    retx_counts_t c0;
    int lost[$];
    int reorder_us = 20;
    int events0;
    int count = 48;
    gap_setup(env, hook, 33, reorder_us, 200, a, c0, events0);
    for (int i = 5; i < count - 4; i += 9) begin
      int psn = (int'(a.send_psn) + i) & 24'hFF_FFFF;
      hook.drop_first[psn] = 1;
      lost.push_back(psn);
    end
    for (int i = 0; i < count; i++) env.post(m, 0, a.qpn, (i % 3 == 2) ? OP_SEND : OP_WRITE, 1 + rnd(4096), rnd(64), 0);
    env.wait_done(longint'(lost.size() + 2) * US_CYCLES * (reorder_us + 8));
    drain(env);
    foreach (lost[i]) $display("gap_nack_single: %s", check_gap_nack(hook, lost[i], reorder_us, "gap_nack_single"));
    check_nack_repairs(env, hook, a, lost, c0, events0, "gap_nack_single");
    env.sw[0].expect_state(a.qpn, QPS_RTS);
    env.finish();
  endtask

  // The first copy of a PSN is held past a reorder time of 1 us and let go when the GAP NACK for it passes, while
  // the resend is slowed, so the original arrives first and the resend is a duplicate.
  task automatic test_gap_nack_late(jsl_tb_env env);
    gap_hook hook = new();
    jsl_tb_qp a;
    jsl_tb_msg m;
    retx_counts_t c0;
    int late[$];
    int events0;
    bit [31:0] dup0;
    bit [31:0] dup1;
    hook.retx_delay = 2000;
    gap_setup(env, hook, 35, 1, 100, a, c0, events0);
    env.sw[1].read_counter(int'(DROP_DUPLICATE), dup0);
    for (int round = 0; round < 3; round++) begin
      int psn = (int'(a.send_psn) + 4 * round + 1) & 24'hFF_FFFF;
      hook.hold_first[psn] = 1;
      late.push_back(psn);
      env.post(m, 0, a.qpn, (round == 1) ? OP_WRITE_IMM : OP_WRITE, 4 * 4096 - 7 * round, round, 0);
      env.wait_done(40 * US_CYCLES * 8);
      drain(env);
      $display("gap_nack_late: %s", check_gap_nack(hook, psn, 1, "gap_nack_late"));
      if (hook.held.size() != 0) tb_fail("gap_nack_late", "a held original was never let go");
    end
    check_nack_repairs(env, hook, a, late, c0, events0, "gap_nack_late");
    env.sw[1].read_counter(int'(DROP_DUPLICATE), dup1);
    if (dup1 - dup0 != late.size())
      tb_fail("gap_nack_late", $sformatf("DUPLICATE moved by %0d, expected one per late original", dup1 - dup0));
    env.sw[0].expect_state(a.qpn, QPS_RTS);
    env.sw[1].expect_state(a.qpn, QPS_RTS);
    env.finish();
  endtask

  // CORNER-CASE TESTS UNDER RANDOM LOSS
  task automatic expect_loss(jsl_tb_env env, string who);
    if (env.fabric[0].lost + env.fabric[1].lost == 0) tb_fail(who, "no frame was lost");
    $display("%s: %0d and %0d frames lost, %0d and %0d of them data", who, env.fabric[0].lost, env.fabric[1].lost,
             env.fabric[0].data_lost, env.fabric[1].data_lost);
  endtask

  // Five times the figure's loss rate, because at 1 % the 440 frames of this
  // test can pass with none lost.
  task automatic test_psn_wrap_loss(jsl_tb_env env);
    jsl_tb_qp qps[$];
    env.cfg.loss_ppm = 5 * LOSS_PPM;
    start(env);
    wrap_pairs(env, qps, 50, 8);
    traffic_both_ways(env, qps, 12, 20000);
    env.wait_done();
    expect_loss(env, "psn_wrap_loss");
    env.finish();
  endtask

  // holds as hold_all_but_last does and drops the n-th held frame, so a loss happens at every seed
  class drop_held extends hold_all_but_last;
    int nth;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      int previous = held;
      super.on_frame(fabric, f);
      if (held != previous && held == nth) f.drop = 1'b1;
    endfunction
  endclass

  // last packets first, with the held packets exposed to loss as well
  task automatic test_last_first_loss(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    drop_held hook = new();
    env.cfg.loss_ppm = 50000;
    start(env);
    hook.qpn = 5;
    hook.delay = 4000;
    hook.nth = 3;
    env.fabric[0].hooks.push_back(hook);
    a = new_pair(env, 5, 24'h00F000, 24'h000F00, 50, -1, b);
    env.connect(a, b);
    for (int n = 0; n < 4; n++) begin
      env.post(m, 0, 5, OP_WRITE_IMM, 16384, 7, 9);
      env.post(m, 0, 5, OP_SEND, 12288 + 100, 0, 0);
      env.post(m, 0, 5, OP_WRITE, 3 * 4096, 5, 0);
    end
    env.wait_done();
    if (env.fabric[0].data_lost == 0) tb_fail("last_first_loss", "no data packet was lost");
    expect_loss(env, "last_first_loss");
    env.finish();
  endtask

  // drops at B of packets for an old incarnation
  task automatic old_drops(jsl_tb_env env, output bit [31:0] gen_drops, output bit [31:0] state_drops);
    env.sw[1].read_counter(int'(DROP_GEN), gen_drops);
    env.sw[1].read_counter(int'(DROP_QP_STATE), state_drops);
  endtask

  // the copies of the old incarnation are kept by the test and sent only after the QP is created again
  task automatic test_recreate_loss(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    keep_copies hook = new();
    bit [7:0] gen;
    bit [31:0] gen_drops;
    bit [31:0] state_drops;
    env.cfg.loss_ppm = 50000;
    start(env);
    hook.qpn = 19;
    env.fabric[0].hooks.push_back(hook);
    a = new_pair(env, 19, 24'h000B00, 24'h000C00, 50, -1, b);
    env.connect(a, b);
    for (int n = 0; n < 16; n++) env.post(m, 0, 19, pick_op(), pick_len(12000), rnd(256), rnd(256));
    env.wait_done();
    drain(env);
    hook.enable = 0;
    if (hook.kept.size() == 0) tb_fail("recreate_loss", "no packet was copied");
    expect_loss(env, "recreate_loss");

    for (int s = 0; s < 2; s++) begin
      env.sw[s].command_ok(CMD_QP_DESTROY, 19, 0, gen);
      env.model.qps[s].delete(19);
    end
    old_drops(env, gen_drops, state_drops);
    if (gen_drops + state_drops != 0)
      tb_fail("recreate_loss", $sformatf("B counts %0d GEN and %0d QP_STATE drops before any old copy was sent",
                                         gen_drops, state_drops));
    env.connect_pair(19, 24'h000B00, 24'h000C00, a, b);
    hook.release_all(env.fabric[0]);
    for (int n = 0; n < 12; n++) env.post(m, 0, 19, pick_op(), pick_len(12000), rnd(256), rnd(256));
    env.wait_done();
    drain(env);
    old_drops(env, gen_drops, state_drops);
    if (gen_drops + state_drops != hook.kept.size())
      tb_fail("recreate_loss", $sformatf("%0d old packets sent, B counts %0d GEN and %0d QP_STATE drops",
                                         hook.kept.size(), gen_drops, state_drops));
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "loss_figure": test_loss_figure(env);
      "rnr_resend": test_rnr_resend(env);
      "read_jobs_resend": test_read_jobs_resend(env);
      "read_retire_ack": test_read_retire_ack(env);
      "nack_lost_timeout": test_nack_lost_timeout(env);
      "nack_at_timeout": test_nack_at_timeout(env);
      "tail_loss": test_tail_loss(env);
      "flush_fetching": test_flush_fetching(env);
      "reset_fetching": test_reset_fetching(env);
      "read_retire_many": test_read_retire_many(env);
      "mass_timeout": test_mass_timeout(env);
      "chunk_fair_writes": test_chunk_fair_writes(env);
      "chunk_reserve_sends": test_chunk_reserve_sends(env);
      "bitmap_reuse": test_bitmap_reuse(env);
      "psn_wrap_loss": test_psn_wrap_loss(env);
      "last_first_loss": test_last_first_loss(env);
      "recreate_loss": test_recreate_loss(env);
      "gap_nack_tail": test_gap_nack_tail(env);
      "gap_nack_single": test_gap_nack_single(env);
      "gap_nack_late": test_gap_nack_late(env);
      default: found = 0;
    endcase
  endtask

endpackage
