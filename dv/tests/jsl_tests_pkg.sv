package jsl_tests_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tb_hostile_pkg::*;

  localparam int SIZES[6] = '{0, 1, 127, 4096, 4097, 65536};
  localparam int OFFSETS[4] = '{0, 1, 63, 4095};

  // HOOKS
  // holds every packet of one QP and direction except the last of each message
  class hold_all_but_last extends jsl_tb_hook;
    int qpn;
    int unsigned delay;
    int held;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (f.dqpn != qpn || f.opcode > OP_READ_RESP || f.flags[FLAG_LAST]) return;
      f.extra_delay = delay;
      held++;
    endfunction
  endclass

  // holds the last packet of the first message of one opcode on one QP
  class hold_last_of_first extends jsl_tb_hook;
    int qpn;
    int opcode;
    int unsigned delay;
    int held;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (held > 0 || f.dqpn != qpn || f.opcode != opcode || !f.flags[FLAG_LAST]) return;
      f.extra_delay = delay;
      held++;
    endfunction
  endclass

  // raises the length of every READ_REQ of one QP and restores its CRC
  class grow_read_req extends jsl_tb_hook;
    int qpn;
    int unsigned grow;
    int changed;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (f.dqpn != qpn || f.opcode != OP_READ_REQ) return;
      f.put32(f.th + TH_OFF_MLEN, f.mlen + grow);
      f.fix_crc();
      void'(f.parse());
      changed++;
    endfunction
  endclass

  // sends a second copy of every data packet of one QP long after the first
  class copy_data extends jsl_tb_hook;
    int qpn;
    int opcode = -1;  // when set, first sends of this opcode only
    int unsigned delay;
    bit enable = 1;
    int copies;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (!enable || f.dqpn != qpn || f.opcode > OP_READ_RESP) return;
      if (opcode >= 0 && (f.opcode != opcode || f.flags[FLAG_RETX])) return;
      fabric.send(f.copy(), delay);
      copies++;
    endfunction
  endclass

  // adds a damaged copy of some IPv4 data frames, one defect each, and counts the causes
  class inject_defects extends jsl_tb_hook;
    int unsigned pct = 5;
    int counts[int];
    int unsigned spare_qpn = 4000;  // never created

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      jsl_tb_frame bad;
      drop_e cause;
      bit [7:0] grown[];
      if (f.opcode > OP_READ_RESP || f.ipv6 || f.vlan || !chance(pct)) return;
      bad = f.copy();
      case (rnd(17))
        0: begin
          bad.mac_err = 1;
          cause = DROP_MAC_ERR;
        end
        1: begin
          bad.data = new[30] (bad.data);
          cause = DROP_RUNT;
        end
        2: begin
          bad.put16(12, 16'h88B5);
          cause = DROP_ETHERTYPE;
        end
        3: begin
          grown = new[bad.data.size() + 8];
          for (int i = 0; i < 12; i++) grown[i] = bad.data[i];
          for (int k = 0; k < 2; k++) begin
            grown[12+4*k] = 8'h81;
            grown[13+4*k] = 8'h00;
            grown[14+4*k] = 8'h00;
            grown[15+4*k] = 8'h64;
          end
          for (int i = 12; i < bad.data.size(); i++) grown[i+8] = bad.data[i];
          bad.data = grown;
          cause = DROP_VLAN;
        end
        4: begin
          bad.data[5] ^= 8'h80;
          cause = DROP_DST_ADDR;
        end
        5: begin
          bad.data[bad.l3+10] ^= 8'h01;
          cause = DROP_IP4_CSUM;
        end
        6: begin
          bad.data[bad.l3+6] |= 8'h20;
          bad.fix_ip4_csum();
          cause = DROP_IP_HDR;
        end
        7: begin
          bad.put16(bad.l3 + 2, bad.get16(bad.l3 + 2) + 4);
          bad.fix_ip4_csum();
          cause = DROP_IP_LEN;
        end
        8: begin
          bad.put16(bad.l4 + 4, bad.get16(bad.l4 + 4) - 2);
          cause = DROP_UDP_LEN;
        end
        9: begin
          bad.put16(bad.l4 + 2, bad.get16(bad.l4 + 2) + 1);
          cause = DROP_UDP_PORT;
        end
        10: begin
          bad.data[bad.th+TH_OFF_VER] = 8'd2;
          bad.fix_crc();
          cause = DROP_TH_HDR;
        end
        11: begin
          int last = bad.data.size() - 1;
          bad.data[last] = bad.data[last] ^ 8'h01;
          cause = DROP_CRC;
        end
        12: begin
          bad.data[bad.th+TH_OFF_DQPN+1] = 8'h10;
          bad.data[bad.th+TH_OFF_DQPN+2] = 8'h00;
          bad.fix_crc();
          cause = DROP_QPN_RANGE;
        end
        13: begin
          bad.data[bad.th+TH_OFF_DQPN+1] = 8'(spare_qpn >> 8);
          bad.data[bad.th+TH_OFF_DQPN+2] = 8'(spare_qpn);
          bad.fix_crc();
          cause = DROP_QP_STATE;
        end
        14: begin
          bad.data[bad.th+TH_OFF_DGEN] += 8'd1;
          bad.fix_crc();
          cause = DROP_GEN;
        end
        15: begin
          bad.data[bad.l3+15] ^= 8'h40;
          bad.fix_ip4_csum();
          cause = DROP_SRC;
        end
        default: begin
          bad.data[bad.th+TH_OFF_PSN] ^= 8'h40;
          bad.fix_crc();
          cause = DROP_PSN_WINDOW;
        end
      endcase
      if (counts.exists(int'(cause))) counts[int'(cause)]++;
      else counts[int'(cause)] = 1;
      fabric.send(bad, 1 + rnd(64));
    endfunction
  endclass

  // COMMON STEPS
  task automatic start(jsl_tb_env env);
    env.start();
    env.bring_up();
  endtask

  function automatic int qpn_of(int i);
    return (1 + 37 * i) & (QP_NUM_P - 1);
  endfunction

  function automatic int pick_len(int max_len);
    case (rnd(8))
      0: return 0;
      1: return 1 + rnd(128);
      2: return 4096;
      3: return 4096 + 1 + rnd(64);
      default: return rnd(max_len + 1);
    endcase
  endfunction

  function automatic opcode_e pick_op();
    case (rnd(4))
      0: return OP_WRITE;
      1: return OP_WRITE_IMM;
      2: return OP_SEND;
      default: return OP_READ_REQ;
    endcase
  endfunction

  // a pair on one QP number with the given timeout, and reorder time unless it is negative, not yet connected
  function automatic jsl_tb_qp new_pair(jsl_tb_env env, int qpn, bit [23:0] psn_ab, bit [23:0] psn_ba, int timeout_us,
                                        int reorder_us, output jsl_tb_qp b);
    jsl_tb_qp a = env.new_qp(0, qpn, qpn, psn_ab, psn_ba);
    b = env.new_qp(1, qpn, qpn, psn_ba, psn_ab);
    a.timeout_us = timeout_us;
    b.timeout_us = timeout_us;
    if (reorder_us >= 0) begin
      a.reorder_us = reorder_us;
      b.reorder_us = reorder_us;
    end
    return a;
  endfunction

  function automatic void hook_both(jsl_tb_env env, jsl_tb_hook hook);
    for (int s = 0; s < 2; s++) env.fabric[s].hooks.push_back(hook);
  endfunction

  // one pair behind a hook on the fabric out of one side
  task automatic hooked_pair(jsl_tb_env env, int side, jsl_tb_hook hook, int qpn, bit [23:0] psn_ab, bit [23:0] psn_ba,
                             output jsl_tb_qp a, output jsl_tb_qp b);
    start(env);
    env.fabric[side].hooks.push_back(hook);
    env.connect_pair(qpn, psn_ab, psn_ba, a, b);
  endtask

  task automatic connect_many(jsl_tb_env env, int count, bit [23:0] psn_base, bit same_psn, ref jsl_tb_qp qa[$],
                              input int timeout_us = 200, input int reorder_us = 16, input bit mixed_peers = 0);
    jsl_tb_qp a;
    jsl_tb_qp b;
    bit [23:0] psn_ab;
    bit [23:0] psn_ba;
    for (int i = 0; i < count; i++) begin
      psn_ab = same_psn ? psn_base : psn_base + 24'($urandom);
      psn_ba = same_psn ? psn_base : psn_base + 24'($urandom);
      a = new_pair(env, qpn_of(i), psn_ab, psn_ba, timeout_us, reorder_us, b);
      a.peer = mixed_peers ? i % 2 : 0;
      b.peer = a.peer;
      env.connect(a, b);
      qa.push_back(a);
    end
  endtask

  task automatic random_traffic(jsl_tb_env env, int side, jsl_tb_qp qps[$], int per_qp, int max_len);
    jsl_tb_msg m;
    for (int n = 0; n < per_qp; n++) begin
      foreach (qps[i]) begin
        env.post(m, side, qps[i].qpn, pick_op(), pick_len(max_len), rnd(4096), rnd(4096), chance(50) || n == per_qp - 1);
      end
    end
    foreach (qps[i]) env.ring(side, qps[i].qpn);
  endtask

  task automatic traffic_both_ways(jsl_tb_env env, jsl_tb_qp qps[$], int per_qp, int max_len);
    fork
      random_traffic(env, 0, qps, per_qp, max_len);
      random_traffic(env, 1, qps, per_qp, max_len);
    join
  endtask

  // four pairs whose first PSNs sit just below the wrap
  task automatic wrap_pairs(jsl_tb_env env, ref jsl_tb_qp qps[$], input int timeout_us = 200,
                            input int reorder_us = 16);
    jsl_tb_qp a;
    jsl_tb_qp b;
    bit [23:0] near[4] = '{24'hFFFFFF, 24'hFFFFFD, 24'hFFFFF8, 24'hFFFF40};
    for (int i = 0; i < 4; i++) begin
      a = new_pair(env, qpn_of(i), near[i], near[3-i], timeout_us, reorder_us, b);
      env.connect(a, b);
      qps.push_back(a);
    end
  endtask

  // pairs with random traffic from both sides, up to 20,000 bytes a message
  task automatic pairs_both_ways(jsl_tb_env env, int count, int per_qp, ref jsl_tb_qp qps[$], input int timeout_us = 200,
                                 input int reorder_us = 16, input bit mixed_peers = 0);
    connect_many(env, count, 24'h000000, 0, qps, timeout_us, reorder_us, mixed_peers);
    traffic_both_ways(env, qps, per_qp, 20000);
  endtask

  task automatic drain(jsl_tb_env env, int settle = 1000);
    while (env.fabric[0].in_flight() > 0 || env.fabric[1].in_flight() > 0) env.cycles(64);
    env.cycles(settle);
  endtask

  // frames of one fabric, and the settling time behind them
  task automatic drain_fabric(jsl_tb_env env, int from_side, int settle);
    while (env.fabric[from_side].in_flight() > 0) env.cycles(64);
    env.cycles(settle);
  endtask

  // every frame to one side taken by its MAC
  task automatic wait_delivered(jsl_tb_env env, int side);
    while (env.fabric[1-side].in_flight() > 0 || env.mac[side].rx_q.size() > 0 || env.mac[side].rx_cur != null)
      env.cycles(64);
  endtask

  task automatic wait_sends(jsl_tb_env env, jsl_tb_msg list[$], longint unsigned limit, string who);
    longint unsigned deadline = tb_cycle + limit;
    foreach (list[i]) begin
      while (!list[i].send_cqe_seen) begin
        if (tb_cycle >= deadline) begin
          env.model.report_open(16);
          env.dump_counters();
          tb_fail(who, $sformatf("no send CQE for %s", list[i].describe()));
        end
        env.cycles(64);
      end
    end
  endtask

  // PATH OF A PSN, from the specification's path selection
  function automatic int path_of(int psn, int qpn, bit [31:0] usable, bit retx);
    bit [9:0] key;
    int list[$];
    int index;
    for (int i = 0; i < 10; i++) key[i] = psn[9-i];
    key ^= 10'(((qpn * 1673) % 4096) >> 2);
    for (int p = 0; p < PATH_NUM; p++) if (usable[p]) list.push_back(p);
    if (list.size() == 0) return 0;
    index = (int'(key) * list.size()) >> 10;
    if (retx) index = (index + 1) % list.size();
    return list[index];
  endfunction

  // REORDER TIME FROM A LOSS-FREE ROUND
  // The spread of one QP's one-way delays (largest minus smallest) in whole microseconds rounded up, plus 1 us.
  // The lateness, the most by which a packet trails a later one of its QP, is printed beside it, because the
  // spread also holds queueing that every packet of the moment shares.
  function automatic void measure_delays(jsl_tb_env env);
    for (int s = 0; s < 2; s++) begin
      env.fabric[s].clear_delays();
      env.fabric[s].keep_delays = 1;
    end
  endfunction

  function automatic int measured_reorder_us(jsl_tb_env env, int us_cycles, string who);
    longint unsigned spread = 0;
    longint unsigned late = 0;
    for (int s = 0; s < 2; s++) begin
      longint unsigned l = env.fabric[s].max_qp_lateness();
      if (env.fabric[s].max_qp_spread > spread) spread = env.fabric[s].max_qp_spread;
      if (l > late) late = l;
      env.fabric[s].keep_delays = 0;
    end
    $display("%s: one-way delays of one QP spread over up to %0d cycles, a packet trails a later one by up to %0d",
             who, spread, late);
    return int'((spread + longint'(us_cycles) - 1) / longint'(us_cycles)) + 1;
  endfunction

  // FIGURE-1 CONFIGURATION
  // reordering up to 128 packets deep and 1 us host latency
  function automatic void figure_fabric(jsl_tb_env env);
    env.cfg.reorder_depth = 128;
    env.cfg.reorder_hold = 4096;
    env.cfg.host_lat = 384;
  endfunction

  // 64 KB Writes from A on every pair, with the goodput of the middle 80 % of the bytes at B
  task automatic write_round(jsl_tb_env env, jsl_tb_qp qps[$], int per_qp, output real pct);
    jsl_tb_msg m;
    env.model.trace_side = 1;
    env.model.trace_total = longint'(qps.size() * per_qp) * 65536;
    env.model.seen_bytes[1] = 0;
    env.model.t_lo = 0;
    env.model.t_hi = 0;
    for (int n = 0; n < per_qp; n++) foreach (qps[i]) env.post(m, 0, qps[i].qpn, OP_WRITE, 65536, 0, 0, 0);
    foreach (qps[i]) env.ring(0, qps[i].qpn);
    env.wait_done();
    if (env.model.t_hi <= env.model.t_lo) tb_fail("write round", "no goodput window was traced");
    pct = 100.0 * real'(env.model.trace_total - 2 * (env.model.trace_total / 10)) /
        (real'(env.model.t_hi - env.model.t_lo) * real'(LINE_MILLIBYTES) / 1000.0);
  endtask

  // TESTS
  task automatic test_write_single(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    start(env);
    env.connect_pair(1, 24'h000100, 24'h000200, a, b);
    env.post(m, 0, 1, OP_WRITE, 64);
    env.wait_done(200000);
    env.finish();
  endtask

  task automatic test_sizes(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    opcode_e ops[4] = '{OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ};
    start(env);
    env.connect_pair(3, 24'h001000, 24'h00A000, a, b);
    foreach (ops[o]) begin
      foreach (SIZES[z]) begin
        foreach (OFFSETS[k]) begin
          env.post(m, o % 2, 3, ops[o], SIZES[z], OFFSETS[k], OFFSETS[3-k]);
        end
      end
      env.wait_done(2000000);
    end
    env.finish();
  endtask

  task automatic test_last_first(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    hold_all_but_last hook = new();
    hook.qpn = 5;
    hook.delay = 4000;
    hooked_pair(env, 0, hook, 5, 24'h00F000, 24'h000F00, a, b);
    env.post(m, 0, 5, OP_WRITE_IMM, 16384, 7, 9);
    env.post(m, 0, 5, OP_SEND, 12288 + 100, 0, 0);
    env.post(m, 0, 5, OP_WRITE, 3 * 4096, 5, 0);
    env.wait_done(400000);
    if (hook.held == 0) tb_fail("last_first", "no packet was held behind the last of its message");
    env.finish();
  endtask

  task automatic test_psn_wrap(jsl_tb_env env);
    jsl_tb_qp qps[$];
    start(env);
    wrap_pairs(env, qps);
    traffic_both_ways(env, qps, 12, 20000);
    env.wait_done(3000000);
    env.finish();
  endtask

  task automatic test_random_mix(jsl_tb_env env);
    jsl_tb_qp qps[$];
    int per_qp = 10;
    void'($value$plusargs("MSGS=%d", per_qp));
    env.cfg.backpressure(70);
    start(env);
    pairs_both_ways(env, 16, per_qp, qps, 200, 32, 1);
    env.wait_done();
    env.finish();
  endtask

  // The figures' fabric and 64 QPs, with the Writes per QP given by +MSGS.
  task automatic figure_setup(jsl_tb_env env, bit same_psn, int timeout_us, int reorder_us, ref jsl_tb_qp qps[$],
                              output int per_qp);
    per_qp = 4;
    void'($value$plusargs("MSGS=%d", per_qp));
    figure_fabric(env);
    start(env);
    connect_many(env, 64, 24'h000100, same_psn, qps, timeout_us, reorder_us);
  endtask

  task automatic goodput(jsl_tb_env env, bit same_psn);
    jsl_tb_qp qps[$];
    int per_qp;
    real pct;
    figure_setup(env, same_psn, 1000, 64, qps, per_qp);
    write_round(env, qps, per_qp, pct);
    $display("FIGURE goodput_pct=%0.2f", pct);
    if (pct < 93.0) tb_fail("goodput", $sformatf("%0.2f%% of 400 Gb/s, at least 93%% required", pct));
    env.finish();
  endtask

  task automatic test_goodput(jsl_tb_env env);
    goodput(env, 0);
  endtask

  // the path function ignores the QP, tried with every QP at the same first PSN
  task automatic test_goodput_same_psn(jsl_tb_env env);
    goodput(env, 1);
  endtask

  task automatic cqe_latency(jsl_tb_env env, bit storm);
    jsl_tb_qp qps[$];
    jsl_tb_qp storm_qps[$];
    jsl_tb_msg m;
    start(env);
    connect_many(env, storm ? 40 : 8, 24'h000400, 0, qps);
    for (int i = 8; i < qps.size(); i++) storm_qps.push_back(qps[i]);
    fork
      for (int n = 0; n < 16; n++) begin
        for (int i = 0; i < 8; i++)
          env.post(m, 0, qps[i].qpn, chance(50) ? OP_WRITE_IMM : OP_SEND, 1 + rnd(16384), rnd(256), rnd(256));
      end
      if (storm) begin
        for (int n = 0; n < 48; n++) begin
          foreach (storm_qps[i]) env.post(m, 0, storm_qps[i].qpn, OP_WRITE, 1 + rnd(AXI_SW), rnd(AXI_SW), rnd(AXI_SW), 0);
          foreach (storm_qps[i]) env.ring(0, storm_qps[i].qpn);
        end
      end
    join
    env.wait_done();
    $display("FIGURE cqe_latency_max=%0d", env.model.cqe_lat_max);
    if (env.model.cqe_lat_count == 0) tb_fail("cqe latency", "no receive CQE was measured");
    if (env.model.cqe_lat_max > 48)
      tb_fail("cqe latency", $sformatf("%0d cycles from the last write response, at most 48 required",
                                       env.model.cqe_lat_max));
    env.finish();
  endtask

  // CQE latency against in-order posting
  task automatic test_cqe_latency(jsl_tb_env env);
    cqe_latency(env, 0);
  endtask

  // CQE latency beside a storm of one-beat plain Writes
  task automatic test_cqe_latency_storm(jsl_tb_env env);
    cqe_latency(env, 1);
  endtask

  task automatic expect_counter_at_least(jsl_tb_env env, int side, drop_e cause, int least);
    bit [31:0] value;
    env.sw[side].read_counter(int'(cause), value);
    if (value < least)
      tb_fail("counters", $sformatf("%s counts %0d drops of %s, expected at least %0d", side_name(side), value,
                                    cause.name(), least));
  endtask

  // A Write behind a message that overran its region is flushed, and both sides end in ERROR.
  task automatic flush_after_overrun(jsl_tb_env env, int qpn, int side, drop_e cause);
    jsl_tb_msg later;
    env.post(later, 0, qpn, OP_WRITE, 4096, 0, 0, 1, 0, PREDICT_ALLOW);
    later.send_status = ST_FLUSH;
    env.wait_done(400000);
    env.sw[0].expect_state(qpn, QPS_ERROR);
    env.sw[1].expect_state(qpn, QPS_ERROR);
    expect_counter_at_least(env, side, cause, 1);
  endtask

  // SEND bounded by the region, not by its receive slot
  task automatic test_send_overrun(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg bad;
    start(env);
    a = env.new_qp(0, 9, 9, 24'h000010, 24'h000020);
    b = env.new_qp(1, 9, 9, 24'h000020, 24'h000010);
    b.rq_slot_log2 = 12;
    env.connect(a, b);
    env.post(bad, 0, 9, OP_SEND, 8192, 0, 0, 1, 0, PREDICT_NONE);
    bad.send_status = ST_REMOTE_INV;
    bad.recv_cqe = 0;
    void'(b.exp_recv.pop_back());
    env.model.pending_cqes--;
    flush_after_overrun(env, 9, 1, DROP_RQ_OVERRUN);
    env.finish();
  endtask

  // READ_RESP bounded by the region, not by its Read
  task automatic test_read_resp_overrun(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg bad;
    grow_read_req hook = new();
    hook.qpn = 11;
    hook.grow = 4096;
    hooked_pair(env, 0, hook, 11, 24'h000300, 24'h000400, a, b);
    env.post(bad, 0, 11, OP_READ_REQ, 4096, 0, 0, 1, 0, PREDICT_NONE);
    bad.send_status = ST_LOCAL_PROT;
    bad.loose = 1;
    flush_after_overrun(env, 11, 0, DROP_READ_LEN);
    if (hook.changed == 0) tb_fail("read_resp_overrun", "no READ_REQ crossed the fabric");
    env.finish();
  endtask

  // Reads in both directions deadlock through the send window
  task automatic test_read_both_ways(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    start(env);
    env.connect_pair(13, 24'h000500, 24'h000600, a, b);
    for (int side = 0; side < 2; side++) begin
      for (int n = 0; n < 32; n++) env.post(m, side, 13, (n % 8 == 0) ? OP_READ_REQ : OP_WRITE, 16384, 0, 0, 0);
    end
    env.ring(0, 13);
    env.ring(1, 13);
    env.wait_done(2000000);
    env.finish();
  endtask

  // a Read overtakes an earlier Write to the same address
  task automatic test_read_after_write(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg write;
    jsl_tb_msg read;
    hold_last_of_first hook = new();
    hook.qpn = 15;
    hook.opcode = OP_WRITE;
    hook.delay = 6000;
    hooked_pair(env, 0, hook, 15, 24'h000700, 24'h000800, a, b);
    env.post(write, 0, 15, OP_WRITE, 16384, 0, 32, 0);
    env.post(read, 0, 15, OP_READ_REQ, 16384, 64, 0, 1, write.dst_addr);
    env.wait_done(400000);
    if (hook.held == 0) tb_fail("read_after_write", "the Write's last packet was never held");
    env.finish();
  endtask

  task automatic test_reset(jsl_tb_env env);
    jsl_tb_qp qps[$];
    env.cfg.backpressure(80);
    start(env);
    pairs_both_ways(env, 8, 6, qps);
    env.cycles(1500 + rnd(1500));
    env.reset_both(16);
    env.release_with_access();
    env.bring_up();
    qps.delete();
    pairs_both_ways(env, 8, 6, qps);
    env.wait_done();
    env.finish();
  endtask

  function automatic void stop_copies(copy_data hook, string who);
    hook.enable = 0;
    if (hook.copies == 0) tb_fail(who, "no packet was copied");
  endfunction

  // late duplicate after completion of a Read is dropped as a duplicate
  task automatic test_late_duplicate(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    bit [31:0] dup_before;
    bit [31:0] dup_after;
    copy_data hook = new();
    hook.qpn = 17;
    hook.opcode = OP_READ_RESP;
    hook.delay = 20000;
    hooked_pair(env, 1, hook, 17, 24'h000900, 24'h000A00, a, b);
    env.sw[0].read_counter(int'(DROP_DUPLICATE), dup_before);
    env.post(m, 0, 17, OP_READ_REQ, 8192, 0, 0);
    env.wait_done(100000);
    stop_copies(hook, "late duplicate");

    // a new Read can take the same counter while the copies are still in the fabric
    env.post(m, 0, 17, OP_READ_REQ, 8192, 0, 0);
    env.post(m, 0, 17, OP_WRITE, 4096, 0, 0);
    env.wait_done(100000);
    drain_fabric(env, 1, 2000);
    env.post(m, 0, 17, OP_WRITE, 1024, 0, 0);
    env.wait_done(100000);
    env.sw[0].expect_state(17, QPS_RTS);
    env.sw[0].read_counter(int'(DROP_DUPLICATE), dup_after);
    if (dup_after - dup_before < hook.copies)
      tb_fail("late duplicate", $sformatf("%0d copies sent after completion, duplicate counter moved by %0d",
                                          hook.copies, dup_after - dup_before));
    env.finish();
  endtask

  task automatic damaged_fabric(jsl_tb_env env, bit corrupt);
    jsl_tb_qp qps[$];
    bit [31:0] crc_drops;
    if (corrupt) env.cfg.corrupt_ppm = 10000;
    else env.cfg.loss_ppm = 10000;
    start(env);
    pairs_both_ways(env, 8, 8, qps, 20, 16, 1);
    env.wait_done();
    $display("fabric: %0d and %0d frames, %0d and %0d lost, %0d and %0d corrupted", env.fabric[0].frames,
             env.fabric[1].frames, env.fabric[0].lost, env.fabric[1].lost, env.fabric[0].corrupted,
             env.fabric[1].corrupted);
    if (corrupt) begin
      for (int s = 0; s < 2; s++) begin
        env.sw[s].read_counter(int'(DROP_CRC), crc_drops);
        if (crc_drops != env.fabric[1-s].crc_damaged)
          tb_fail("corrupt", $sformatf("%s counts %0d CRC drops, the fabric damaged %0d frames", side_name(s),
                                       crc_drops, env.fabric[1-s].crc_damaged));
      end
    end
    env.finish();
  endtask

  task automatic test_loss(jsl_tb_env env);
    damaged_fabric(env, 0);
  endtask

  task automatic test_corrupt(jsl_tb_env env);
    damaged_fabric(env, 1);
  endtask

  // drops of injected bad packets are counted under their own cause, and traffic is unharmed
  task automatic test_defects(jsl_tb_env env);
    jsl_tb_qp qps[$];
    inject_defects hook[2];
    bit [31:0] value;
    int total = 0;
    start(env);
    for (int s = 0; s < 2; s++) begin
      hook[s] = new();
      env.fabric[s].hooks.push_back(hook[s]);
    end
    pairs_both_ways(env, 8, 8, qps);
    env.wait_done();
    drain(env);
    for (int s = 0; s < 2; s++) begin
      for (int cause = 1; cause <= int'(DROP_PSN_WINDOW); cause++) begin
        drop_e name = drop_e'(cause);
        int want = hook[1-s].counts.exists(cause) ? hook[1-s].counts[cause] : 0;
        total += want;
        if (cause == int'(DROP_NO_BUF)) continue;
        env.sw[s].read_counter(cause, value);
        if (value != want)
          tb_fail("defects", $sformatf("%s counts %0d drops of %s, %0d such frames were injected", side_name(s),
                                       value, name.name(), want));
      end
    end
    $display("defects: %0d damaged frames injected", total);
    if (total == 0) tb_fail("defects", "no damaged frame was injected");
    env.finish();
  endtask

  // a QP recreated under the same number while old packets are still in the fabric
  task automatic test_recreate(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    copy_data hook = new();
    bit [7:0] gen;
    bit [31:0] gen_drops;
    bit [31:0] state_drops;
    hook.qpn = 19;
    hook.delay = 100000;
    hooked_pair(env, 0, hook, 19, 24'h000B00, 24'h000C00, a, b);
    for (int n = 0; n < 6; n++) env.post(m, 0, 19, pick_op(), pick_len(12000), rnd(256), rnd(256));
    env.wait_done(400000);
    stop_copies(hook, "recreate");

    for (int s = 0; s < 2; s++) begin
      env.sw[s].command_ok(CMD_QP_DESTROY, 19, 0, gen);
      env.model.qps[s].delete(19);
    end
    env.connect_pair(19, 24'h000B00, 24'h000C00, a, b);
    for (int n = 0; n < 6; n++) env.post(m, 0, 19, pick_op(), pick_len(12000), rnd(256), rnd(256));
    env.wait_done(400000);
    drain_fabric(env, 0, 1000);
    env.sw[1].read_counter(int'(DROP_GEN), gen_drops);
    env.sw[1].read_counter(int'(DROP_QP_STATE), state_drops);
    if (gen_drops + state_drops != hook.copies)
      tb_fail("recreate", $sformatf("%0d old packets arrived, B counts %0d GEN and %0d QP_STATE drops", hook.copies,
                                    gen_drops, state_drops));
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "write_single": test_write_single(env);
      "sizes": test_sizes(env);
      "last_first": test_last_first(env);
      "psn_wrap": test_psn_wrap(env);
      "random_mix": test_random_mix(env);
      "goodput": test_goodput(env);
      "goodput_same_psn": test_goodput_same_psn(env);
      "cqe_latency": test_cqe_latency(env);
      "cqe_latency_storm": test_cqe_latency_storm(env);
      "send_overrun": test_send_overrun(env);
      "read_resp_overrun": test_read_resp_overrun(env);
      "read_both_ways": test_read_both_ways(env);
      "read_after_write": test_read_after_write(env);
      "reset": test_reset(env);
      "late_duplicate": test_late_duplicate(env);
      "loss": test_loss(env);
      "corrupt": test_corrupt(env);
      "defects": test_defects(env);
      "recreate": test_recreate(env);
      "hostile": test_hostile(env);
      default: found = 0;
    endcase
  endtask

endpackage
