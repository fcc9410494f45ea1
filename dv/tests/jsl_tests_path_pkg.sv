package jsl_tests_path_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_hostile_pkg::*;
  import jsl_tests_pkg::*;

  localparam bit [15:0] R_US_CYCLES = 16'h0040;
  localparam bit [15:0] R_STRIKE_LIMIT = 16'h0048;
  localparam bit [15:0] R_PROBE_US = 16'h004C;
  localparam int US_CYCLES = 384;
  localparam int SCAN_CYCLES = 4096;  // one probe scan over every QP
  localparam int SLOT_PACKETS = 64;  // packets holding a TX buffer slot when a path is excluded
  localparam int ECHO_QUEUE = 16;  // rate hook queue
  localparam int CNT_DISABLED = 36;
  localparam int CNT_RATE_DROP = 58;
  localparam int DROP_IDS = 37;  // drop causes 1 to 36
  localparam int BLACK_HOLE = 1_000_000;

  // Round trip of a probe and its reply, plus the wait for a PSN that maps to the path.
  localparam int PROBE_MARGIN = 8000;

  // TEST SETTINGS
  localparam int HOLE = 5;  // black-holed path of path_exclude
  localparam int FIGURE_HOLE = 7;
  localparam int FIGURE_REORDER_US = 24;  // above the 21 us delay spread of one QP that loss_figure measures
  localparam int EXCLUDE_PROBE_US = 100;
  localparam int MEASURE_US = 255;  // reorder time while the delay spread is measured
  localparam int MEASURE_MSGS = 8;
  localparam int DOWN_MSGS = 16;
  localparam int DOWN_INTERVALS = 8;  // longest outage while the QPs have not all excluded the path
  localparam int HEALED_MSGS = 8;
  localparam int EXCLUDE_LEN = 65536;
  localparam int OUTAGE = 40000;  // cycles with every path of a QP down
  localparam int ECN_PATHS[4] = '{2, 9, 12, 14};
  localparam int STRIDES[4] = '{1, 32, 33, 64};
  localparam int STRIDE_BASES[4] = '{1, 2, 3, 5};
  localparam int STRIDE_PACKETS = 8;  // n of the specification's bound

  function automatic int popcount(bit [31:0] mask);
    int n = 0;
    foreach (mask[p]) n += int'(mask[p]);
    return n;
  endfunction

  // ONE FRAME AS THE FABRIC SAW IT
  class path_record;
    int side;
    int qpn;
    int path;
    int opcode;
    int flags;
    int ecn_path;
    int psn;
    longint unsigned t;
  endclass

  class path_log extends jsl_tb_hook;
    path_record records[$];

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      path_record r = new();
      r.side = fabric.src_side;
      r.qpn = f.dqpn;
      r.path = f.path;
      r.opcode = f.opcode;
      r.flags = f.flags;
      r.ecn_path = (f.opcode == OP_ACK) ? int'(f.data[f.th+TH_OFF_ACK_ECN_PATH]) : -1;
      r.psn = f.psn;
      r.t = tb_cycle;
      records.push_back(r);
    endfunction

    function bit is_data(path_record r);
      return r.opcode <= OP_READ_RESP;
    endfunction

    function int count(int side, int opcode, int qpn, int path, longint unsigned from, longint unsigned to,
                       bit data = 0, bit first_only = 0);
      int n = 0;
      foreach (records[i]) begin
        path_record r = records[i];
        if (r.side != side || r.t < from || r.t >= to) continue;
        if (data ? !is_data(r) : r.opcode != opcode) continue;
        if ((qpn >= 0 && r.qpn != qpn) || (path >= 0 && r.path != path)) continue;
        if (first_only && r.flags[FLAG_RETX]) continue;
        n++;
      end
      return n;
    endfunction

    function void data_of(int side, int qpn, longint unsigned from, longint unsigned to, ref path_record list[$]);
      list.delete();
      foreach (records[i]) begin
        path_record r = records[i];
        if (r.side == side && r.qpn == qpn && is_data(r) && r.t >= from && r.t < to) list.push_back(r);
      end
    endfunction
  endclass

  // ACKS IN ARRIVAL ORDER
  // An ACK that arrives behind one with a higher cumulative PSN finds it below una and is dropped (ACK_WINDOW).
  class ack_order;
    bit [23:0] una[2][int];
    int stale_count[2];
    int events[longint];  // ECN events due at A, by QP and path

    function bit stale(jsl_tb_env env, int side, jsl_tb_frame f);
      bit [23:0] cum;
      longint key;
      if (f.opcode != OP_ACK || !env.model.qps[side].exists(f.dqpn)) return 0;
      cum = 24'(f.get24(f.th + TH_OFF_ACK_PSN + 1));
      // an echo is reported also when the rest of its ACK fails the window check
      if (side == 0 && f.flags[FLAG_ECN_ECHO]) begin
        key = (longint'(f.dqpn) << 8) | longint'(f.data[f.th+TH_OFF_ACK_ECN_PATH]);
        if (!events.exists(key)) events[key] = 0;
        events[key]++;
      end
      if (!una[side].exists(f.dqpn)) una[side][f.dqpn] = env.model.qps[side][f.dqpn].send_psn;
      if (cum - una[side][f.dqpn] >= 24'h80_0000) begin
        stale_count[side]++;
        return 1;
      end
      una[side][f.dqpn] = cum;
      return 0;
    endfunction

    task watch(jsl_tb_env env);
      jsl_tb_frame last[2];
      forever begin
        env.cycles(1);
        for (int s = 0; s < 2; s++) begin
          jsl_tb_frame f = env.mac[s].rx_cur;
          if (f == null || f == last[s]) continue;
          last[s] = f;
          void'(stale(env, s, f));
        end
      end
    endtask
  endclass

  // COMMON STEPS
  function automatic jsl_tb_path_fault add_fault(jsl_tb_env env, int side, int path, int unsigned drop_ppm,
                                            int unsigned ecn_ppm, bit data_only);
    jsl_tb_path_fault fault = new();
    fault.path = path;
    fault.drop_ppm = drop_ppm;
    fault.ecn_ppm = ecn_ppm;
    fault.data_only = data_only;
    fault.t_start = tb_cycle;
    env.fabric[side].faults.push_back(fault);
    return fault;
  endfunction

  function automatic void black_hole(jsl_tb_env env, int path, output jsl_tb_path_fault holes[2]);
    for (int s = 0; s < 2; s++) holes[s] = add_fault(env, s, path, BLACK_HOLE, 0, 0);
  endfunction

  // one observer of both fabrics and every host port
  function automatic jsl_tb_tap attach_tap(jsl_tb_env env);
    jsl_tb_tap tap = new(env.model);
    for (int s = 0; s < 2; s++) env.fabric[s].obs = tap;
    for (int p = 0; p < 4; p++) env.axi[p].obs = tap;
    return tap;
  endfunction

  // drop counters that moved, as " id xcount" for each
  function automatic string drops_counted(bit [31:0] first[CNT_IDS], bit [31:0] last[CNT_IDS]);
    string counted = "";
    for (int id = 1; id < DROP_IDS; id++) begin
      if (last[id] != first[id]) counted = {counted, $sformatf(" %0d x%0d", id, last[id] - first[id])};
    end
    return counted;
  endfunction

  task automatic finish_findings(jsl_tb_env env, string what, int findings);
    if (findings > 0) tb_fail(what, $sformatf("%0d findings, listed above", findings));
    env.finish();
  endtask

  task automatic write_both(jsl_tb_env env, bit [15:0] addr, bit [31:0] value);
    for (int s = 0; s < 2; s++) env.sw[s].apb.write(addr, value);
  endtask

  task automatic connect_masked(jsl_tb_env env, int qpn, bit [31:0] mask, int timeout_us, int reorder_us,
                                bit [23:0] psn, output jsl_tb_qp qa);
    jsl_tb_qp qb;
    qa = new_pair(env, qpn, psn, psn + 24'h100, timeout_us, reorder_us, qb);
    qa.path_mask = mask;
    qb.path_mask = mask;
    env.connect(qa, qb);
  endtask

  task automatic post_writes(jsl_tb_env env, int side, jsl_tb_qp qps[$], int per_qp, int len);
    jsl_tb_msg m;
    for (int n = 0; n < per_qp; n++) foreach (qps[i]) env.post(m, side, qps[i].qpn, OP_WRITE, len, 0, 0, 0);
    foreach (qps[i]) env.ring(side, qps[i].qpn);
  endtask

  task automatic strikes_of(jsl_tb_env env, int qpn, int path, longint unsigned to, ref longint unsigned times[$],
                            input longint unsigned from = 0);
    times.delete();
    for (int k = 0; k < env.rate.events[0].size(); k++) begin
      jsl_tb_rate_event e = env.rate.events[0][k];
      if (e.qpn == qpn && e.path == path && e.t >= from && e.t < to) times.push_back(e.t);
    end
  endtask

  // paths of a QP that reached the strike limit within one probe interval, so between two scans
  function automatic bit [31:0] struck_paths(jsl_tb_env env, int qpn, int span, longint unsigned interval,
                                             longint unsigned from, longint unsigned to);
    bit [31:0] struck = 0;
    longint unsigned strikes[$];
    for (int p = 0; p < PATH_NUM; p++) begin
      strikes.delete();
      for (int k = 0; k < env.rate.events[0].size(); k++) begin
        jsl_tb_rate_event e = env.rate.events[0][k];
        if (e.qpn == qpn && e.path == p && e.t >= from && e.t < to) strikes.push_back(e.t);
      end
      for (int k = span - 1; k < strikes.size(); k++) if (strikes[k] - strikes[k-span+1] < interval) struck[p] = 1;
    end
    return struck;
  endfunction

  // cycle of the strike that gave a path the strike limit within one probe interval, 0 if none did
  function automatic longint unsigned excluded_at(jsl_tb_env env, int qpn, int path, int span,
                                                  longint unsigned interval, longint unsigned from);
    longint unsigned strikes[$];
    for (int k = 0; k < env.rate.events[0].size(); k++) begin
      jsl_tb_rate_event e = env.rate.events[0][k];
      if (e.qpn == qpn && e.path == path && e.t >= from) strikes.push_back(e.t);
    end
    for (int k = span - 1; k < strikes.size(); k++) if (strikes[k] - strikes[k-span+1] < interval) return strikes[k];
    return 0;
  endfunction

  // EXCLUSION OF A BLACK-HOLED PATH AND ITS RETURN
  task automatic test_path_exclude(jsl_tb_env env);
    jsl_tb_qp qps[$];
    jsl_tb_path_fault holes[2];
    path_log log = new();
    bit [31:0] full = 32'h0000_FFFF;
    bit [31:0] limit;
    int span;
    longint unsigned interval = longint'(EXCLUDE_PROBE_US) * US_CYCLES;
    longint unsigned t_start;
    longint unsigned t_heal;
    longint unsigned t_probe;
    longint unsigned t_last;
    int reorder_us;
    int findings = 0;
    start(env);
    hook_both(env, log);
    write_both(env, R_PROBE_US, EXCLUDE_PROBE_US);
    env.sw[0].apb.read(R_STRIKE_LIMIT, limit);
    span = int'(limit);
    connect_many(env, 4, 24'h000100, 0, qps, 50, MEASURE_US);

    // LOSS-FREE ROUND
    // The reorder time is then set from the one-way delays within one QP, as software must.
    measure_delays(env);
    post_writes(env, 0, qps, MEASURE_MSGS, EXCLUDE_LEN);
    env.wait_done();
    drain(env);
    reorder_us = measured_reorder_us(env, US_CYCLES, "path_exclude");
    if (reorder_us > 255) tb_fail("path_exclude", "a packet of one QP trails a later one by more than 254 us");
    $display("path_exclude: reorder time %0d us", reorder_us);
    if (env.rate.events[0].size() != 0) begin
      $display("path_exclude: %0d rate hook events in the loss-free round", env.rate.events[0].size());
      findings++;
    end
    jsl_tests_loss_pkg::set_reorder_time(env, qps, reorder_us);
    // A hole timer armed in the loss-free round stays due by the measuring reorder time, and until then the last
    // holes of a round wait for the sender's timeout. The path goes down once every such timer is due.
    env.cycles((MEASURE_US + 2) * US_CYCLES);
    black_hole(env, HOLE, holes);
    t_start = tb_cycle;

    // PATH DOWN
    // Traffic goes on until every QP has excluded the path and a whole probe interval and scan have passed, so
    // that each QP probes the dead path.
    do begin
      longint unsigned t_excluded = 0;
      bit all = 1;
      foreach (qps[i]) begin
        longint unsigned t = excluded_at(env, qps[i].qpn, HOLE, span, interval, t_start);
        if (t == 0) all = 0;
        else if (t > t_excluded) t_excluded = t;
      end
      if (all && tb_cycle >= t_excluded + interval + SCAN_CYCLES) break;
      if (tb_cycle - t_start > DOWN_INTERVALS * interval) break;
      post_writes(env, 0, qps, DOWN_MSGS, EXCLUDE_LEN);
      env.wait_done();
    end while (1);
    t_heal = tb_cycle;
    for (int s = 0; s < 2; s++) holes[s].t_end = t_heal;
    $display("path_exclude: path %0d down for %0d cycles, %0d and %0d frames lost", HOLE, t_heal - t_start,
             holes[0].dropped, holes[1].dropped);

    // PATH HEALED
    // Traffic goes on until every QP has passed its probe bound, which grows with its excluded paths.
    do begin
      int most = 0;
      foreach (qps[i]) begin
        int n = popcount(struck_paths(env, qps[i].qpn, span, interval, t_start, tb_cycle));
        if (n > most) most = n;
      end
      t_last = t_heal + longint'(most) * interval + SCAN_CYCLES + PROBE_MARGIN;
      if (tb_cycle >= t_last) break;
      post_writes(env, 0, qps, HEALED_MSGS, EXCLUDE_LEN);
      env.wait_done();
    end while (1);
    $display("path_exclude: up to %0d PSNs of one QP overtook an earlier one over the whole run",
             env.fabric[0].max_qp_overtake);

    foreach (qps[i]) begin
      int qpn = qps[i].qpn;
      longint unsigned strikes[$];
      longint unsigned t_sure = 0;
      longint unsigned t_back = 0;
      longint unsigned bound;
      bit [31:0] struck;
      int excluded;
      path_record list[$];
      int tail_start;

      struck = struck_paths(env, qpn, span, interval, t_start, tb_cycle);
      excluded = popcount(struck);
      if (!struck[HOLE]) begin
        $display("path_exclude: QP %0d never had %0d strikes on path %0d within a probe interval", qpn, limit, HOLE);
        findings++;
        continue;
      end

      // excluded at the latest when 2 * limit - 1 strikes fall within one probe interval
      strikes_of(env, qpn, HOLE, t_heal, strikes, t_start);
      for (int k = 2 * span - 2; k < strikes.size() && t_sure == 0; k++)
        if (strikes[k] - strikes[k-2*span+2] < interval) t_sure = strikes[k];
      log.data_of(0, qpn, t_sure, t_heal, list);
      if (t_sure != 0) begin
        for (int k = SLOT_PACKETS; k < list.size(); k++) begin
          if (list[k].path == HOLE) begin
            $display("path_exclude: QP %0d sent PSN 0x%06x on path %0d as packet %0d after its exclusion at cycle %0d",
                     qpn, list[k].psn, HOLE, k, t_sure);
            findings++;
            break;
          end
        end
      end

      // the last packets before the repair avoid the path
      log.data_of(0, qpn, t_start, t_heal, list);
      tail_start = list.size() - SLOT_PACKETS - 32;
      if (tail_start < 0) begin
        $display("path_exclude: QP %0d sent only %0d data packets while the path was down", qpn, list.size());
        findings++;
      end
      for (int k = (tail_start < 0) ? 0 : tail_start; k < list.size(); k++) begin
        if (list[k].path == HOLE) begin
          $display("path_exclude: QP %0d still sent PSN 0x%06x on path %0d at cycle %0d", qpn, list[k].psn, HOLE,
                   list[k].t);
          findings++;
          break;
        end
      end

      // every data packet on its path under some usable set reachable by the strikes
      log.data_of(0, qpn, t_start, tb_cycle, list);
      if (excluded > 4) begin
        $display("path_exclude: QP %0d struck %0d paths, too many usable sets to check", qpn, excluded);
        findings++;
      end else begin
        int bad = 0;
        foreach (list[k]) begin
          bit found = 0;
          for (int subset = 0; subset < (1 << excluded) && !found; subset++) begin
            bit [31:0] usable = full;
            int bit_index = 0;
            for (int p = 0; p < PATH_NUM; p++) begin
              if (struck[p]) begin
                if (subset[bit_index]) usable[p] = 0;
                bit_index++;
              end
            end
            if (usable == 0) usable = full;
            if (list[k].path == path_of(list[k].psn, qpn, usable, list[k].flags[FLAG_RETX])) found = 1;
          end
          if (!found) begin
            if (bad == 0)
              $display("path_exclude: QP %0d PSN 0x%06x%s on path %0d, which no usable set gives", qpn, list[k].psn,
                       list[k].flags[FLAG_RETX] ? " (resent)" : "", list[k].path);
            bad++;
          end
        end
        if (bad > 0) begin
          $display("path_exclude: QP %0d has %0d data packets off their path", qpn, bad);
          findings++;
        end
      end

      // probes while the path was down, and return within the probe bound
      if (log.count(0, OP_PROBE, qpn, HOLE, t_start, t_heal) == 0) begin
        $display("path_exclude: QP %0d sent no PROBE on path %0d while it was down", qpn, HOLE);
        findings++;
      end
      bound = t_heal + longint'(excluded) * interval + SCAN_CYCLES + PROBE_MARGIN;
      if (tb_cycle < bound) begin
        $display("path_exclude: QP %0d has %0d struck paths, traffic after the repair ended before the bound", qpn,
                 excluded);
        findings++;
        continue;
      end
      log.data_of(0, qpn, t_heal, tb_cycle, list);
      foreach (list[k]) begin
        if (list[k].path == HOLE) begin
          t_back = list[k].t;
          break;
        end
      end
      if (t_back == 0 || t_back >= bound) begin
        $display("path_exclude: QP %0d sent no data on path %0d within %0d cycles of the repair", qpn, HOLE,
                 bound - t_heal);
        findings++;
      end else begin
        $display("path_exclude: QP %0d back on path %0d %0d cycles after the repair", qpn, HOLE, t_back - t_heal);
      end
    end

    // the first probe after the repair is answered on its own path
    t_probe = 0;
    foreach (log.records[k]) begin
      path_record r = log.records[k];
      if (r.side == 0 && r.opcode == OP_PROBE && r.path == HOLE && r.t >= t_heal) begin
        t_probe = r.t;
        break;
      end
    end
    if (t_probe == 0) begin
      $display("path_exclude: no PROBE on path %0d after the repair", HOLE);
      findings++;
    end else if (log.count(1, OP_PROBE_REPLY, -1, HOLE, t_probe, tb_cycle) == 0) begin
      $display("path_exclude: no PROBE_REPLY on path %0d after the PROBE at cycle %0d", HOLE, t_probe);
      findings++;
    end
    finish_findings(env, "path_exclude", findings);
  endtask

  // EVERY PATH OF A QP DOWN FOR A WHILE
  task automatic test_path_all_down(jsl_tb_env env);
    jsl_tb_qp cut[$];
    jsl_tb_qp spared[$];
    jsl_tb_qp qp;
    jsl_tb_path_fault holes[$];
    path_log log = new();
    longint unsigned t_down;
    longint unsigned t_heal;
    int findings = 0;
    start(env);
    env.fabric[0].hooks.push_back(log);
    write_both(env, R_PROBE_US, EXCLUDE_PROBE_US);
    for (int i = 0; i < 4; i++) begin
      connect_masked(env, qpn_of(i), (i < 2) ? 32'h3 : 32'hC, 20, 8, 24'h000200 + 24'(i * 24'h1000), qp);
      if (i < 2) cut.push_back(qp);
      else spared.push_back(qp);
    end
    for (int s = 0; s < 2; s++) for (int p = 0; p < 2; p++) holes.push_back(add_fault(env, s, p, BLACK_HOLE, 0, 0));
    t_down = tb_cycle;
    t_heal = tb_cycle + OUTAGE;
    foreach (holes[i]) holes[i].t_end = t_heal;

    post_writes(env, 0, cut, 16, 8192);
    post_writes(env, 0, spared, 16, 8192);
    post_writes(env, 1, spared, 4, 8192);
    while (tb_cycle < t_heal) env.cycles(64);
    foreach (env.model.msgs[i]) begin
      jsl_tb_msg m = env.model.msgs[i];
      if ((m.qpn == spared[0].qpn || m.qpn == spared[1].qpn) && !m.send_cqe_seen) begin
        $display("path_all_down: %s on untouched paths still open when the outage ended", m.describe());
        findings++;
      end
    end

    // a QP with every path excluded keeps sending on its enabled paths
    foreach (cut[i]) begin
      if (log.count(0, 0, cut[i].qpn, -1, t_down + OUTAGE / 2, t_heal, 1) == 0) begin
        $display("path_all_down: QP %0d sent no data in the second half of the outage", cut[i].qpn);
        findings++;
      end
    end
    env.wait_done(600000);
    foreach (cut[i]) for (int s = 0; s < 2; s++) env.sw[s].expect_state(cut[i].qpn, QPS_RTS);
    $display("path_all_down: %0d and %0d frames lost in the outage", holes[0].dropped + holes[1].dropped,
             holes[2].dropped + holes[3].dropped);
    finish_findings(env, "path_all_down", findings);
  endtask

  // ECN MARKS ECHOED AND REPORTED AT THE RATE HOOK
  function automatic longint key_of(int qpn, int path);
    return (longint'(qpn) << 8) | longint'(path);
  endfunction

  function automatic void tally_echoes(path_log log, longint unsigned from, longint unsigned to, ref int acks[longint],
                                       output int total);
    total = 0;
    acks.delete();
    foreach (log.records[i]) begin
      path_record r = log.records[i];
      if (r.side != 1 || r.opcode != OP_ACK || !r.flags[FLAG_ECN_ECHO] || r.t < from || r.t >= to) continue;
      if (!acks.exists(key_of(r.qpn, r.ecn_path))) acks[key_of(r.qpn, r.ecn_path)] = 0;
      acks[key_of(r.qpn, r.ecn_path)]++;
      total++;
    end
  endfunction

  function automatic int check_echoes(jsl_tb_env env, path_log log, ack_order order, jsl_tb_path_fault marks[$],
                                      int from_event, longint unsigned from, string what);
    int want[longint];
    int seen[longint];
    int acks[longint];
    int total;
    int findings = 0;
    foreach (marks[i]) begin
      foreach (marks[i].marks[key]) begin
        if (!want.exists(key)) want[key] = 0;
        want[key] += marks[i].marks[key];
      end
    end
    for (int k = from_event; k < env.rate.events[0].size(); k++) begin
      jsl_tb_rate_event e = env.rate.events[0][k];
      if (e.kind != RATE_ECN) continue;
      if (!seen.exists(key_of(e.qpn, e.path))) seen[key_of(e.qpn, e.path)] = 0;
      seen[key_of(e.qpn, e.path)]++;
    end

    // one echo per mark, sent by B
    tally_echoes(log, from, tb_cycle, acks, total);
    foreach (want[key]) begin
      int echoed = acks.exists(key) ? acks[key] : 0;
      if (echoed != want[key]) begin
        $display("%s: QP %0d path %0d marked %0d times, %0d ACKs with the echo", what, key >> 8, key & 8'hFF,
                 want[key], echoed);
        findings++;
      end
    end
    foreach (acks[key]) begin
      if (!want.exists(key)) begin
        $display("%s: %0d echoes for QP %0d path %0d, which was never marked", what, acks[key], key >> 8,
                 key & 8'hFF);
        findings++;
      end
    end

    // one event per echo that reaches A
    foreach (order.events[key]) begin
      int got = seen.exists(key) ? seen[key] : 0;
      if (got != order.events[key]) begin
        $display("%s: QP %0d path %0d, %0d echoes reached A, %0d rate events", what, key >> 8,
                 key & 8'hFF, order.events[key], got);
        findings++;
      end
    end
    foreach (seen[key]) begin
      if (!order.events.exists(key)) begin
        $display("%s: %0d ECN events for QP %0d path %0d without an echo", what, seen[key], key >> 8, key & 8'hFF);
        findings++;
      end
    end
    if (env.rate.count(1, RATE_ECN) != 0) begin
      $display("%s: B reported %0d ECN events, no packet to A was marked", what, env.rate.count(1, RATE_ECN));
      findings++;
    end
    return findings;
  endfunction

  task automatic ecn_marks(jsl_tb_env env, bit hold);
    jsl_tb_qp qps[$];
    jsl_tb_path_fault marks[$];
    path_log log = new();
    int marked = 0;
    int findings = 0;
    int from_event;
    longint unsigned from;
    string what = hold ? "ecn_rate_hold" : "ecn_echo";
    ack_order order = new();
    // The delay spread within a QP stays below the reorder time, so no PSN is declared lost and no marked packet
    // is a duplicate.
    env.cfg.reorder_depth = 8;
    start(env);
    fork
      order.watch(env);
    join_none
    hook_both(env, log);
    // a high strike limit keeps the marked paths in use
    write_both(env, R_STRIKE_LIMIT, 15);
    connect_many(env, 4, 24'h000300, 0, qps, 100, 16);
    if (hold) begin
      env.rate.hold_start[0] = tb_cycle;
      env.rate.hold_end[0] = 64'hFFFF_FFFF_FFFF_FFFF;
    end
    foreach (ECN_PATHS[i]) marks.push_back(add_fault(env, 0, ECN_PATHS[i], 0, 500000, 1));
    post_writes(env, 0, qps, 32, 16384);
    env.wait_done();
    env.cycles(4000);
    foreach (marks[i]) marked += int'(marks[i].marked);
    $display("%s: %0d data packets marked CE", what, marked);
    if (marked == 0) tb_fail(what, "no packet was marked");

    if (!hold) begin
      findings += check_echoes(env, log, order, marks, 0, 0, what);
    end else begin
      // the queue keeps 16 events, counts the rest and the transport goes on
      int acks[longint];
      int echoes = 0;
      bit [31:0] dropped;
      acks = order.events;
      foreach (acks[key]) echoes += acks[key];
      env.sw[0].read_counter(CNT_RATE_DROP, dropped);
      $display("%s: %0d echoes reached A, %0d events counted as dropped", what, echoes, dropped);
      if (env.rate.events[0].size() != 0) tb_fail(what, "an event was taken while rate_ready was low");
      if (echoes <= ECHO_QUEUE) tb_fail(what, $sformatf("only %0d echoes, the queue was never full", echoes));
      if (!env.rate.waiting[0]) tb_fail(what, "rate_valid is low after marked traffic with rate_ready held low");
      if (env.rate.count(0, RATE_LOSS) + env.rate.count(0, RATE_TIMEOUT) == 0 && dropped != 32'(echoes - ECHO_QUEUE))
      begin
        $display("%s: RATE_DROP counts %0d, %0d echoes reached a queue of %0d", what, dropped, echoes, ECHO_QUEUE);
        findings++;
      end
      env.rate.hold_end[0] = tb_cycle;
      env.cycles(200);
      if (env.rate.events[0].size() != ECHO_QUEUE) begin
        $display("%s: %0d events after rate_ready rose, the queue held %0d", what, env.rate.events[0].size(),
                 ECHO_QUEUE);
        findings++;
      end
      for (int k = 0; k < env.rate.events[0].size(); k++) begin
        jsl_tb_rate_event e = env.rate.events[0][k];
        if (e.kind != RATE_ECN || !acks.exists(key_of(e.qpn, e.path)) || acks[key_of(e.qpn, e.path)] == 0) begin
          $display("%s: held event QP %0d path %0d kind %0d matches no echo", what, e.qpn, e.path, e.kind);
          findings++;
        end else begin
          acks[key_of(e.qpn, e.path)]--;
        end
      end

      // later marks reach the hook again, one event each
      foreach (marks[i]) marks[i].marks.delete();
      order.events.delete();
      from_event = env.rate.events[0].size();
      from = tb_cycle;
      post_writes(env, 0, qps, 16, 16384);
      env.wait_done();
      env.cycles(4000);
      findings += check_echoes(env, log, order, marks, from_event, from, what);
    end
    finish_findings(env, what, findings);
  endtask

  task automatic test_ecn_echo(jsl_tb_env env);
    ecn_marks(env, 0);
  endtask

  task automatic test_ecn_rate_hold(jsl_tb_env env);
    ecn_marks(env, 1);
  endtask

  // GOODPUT WITH ONE OF 16 PATHS BLACK-HOLED
  task automatic test_goodput_black_hole(jsl_tb_env env);
    jsl_tb_qp qps[$];
    jsl_tb_path_fault holes[2];
    int per_qp;
    real pct;
    figure_setup(env, 0, 100, FIGURE_REORDER_US, qps, per_qp);
    black_hole(env, FIGURE_HOLE, holes);
    write_round(env, qps, per_qp, pct);
    $display("goodput_black_hole: %0d and %0d frames lost on path %0d", holes[0].dropped, holes[1].dropped,
             FIGURE_HOLE);
    if (holes[0].dropped == 0) tb_fail("goodput_black_hole", "no frame was lost on the black-holed path");
    $display("FIGURE goodput_black_hole_pct=%0.2f", pct);
    env.finish();
  endtask

  // 64 QPS NUMBERED AT STRIDES OF 1, 32, 33 AND 64
  // The CQs are shared, so the four sets fit the CQ table.
  task automatic connect_shared(jsl_tb_env env, int qpn, bit [23:0] psn, bit [31:0] mask, int cqs[2][2],
                                output jsl_tb_qp qa);
    jsl_tb_qp q[2];
    bit [7:0] start_gen[2];
    bit [7:0] gen;
    int state;
    for (int s = 0; s < 2; s++) begin
      q[s] = env.new_qp(s, qpn, qpn, psn, psn);
      q[s].path_mask = mask;
      q[s].send_cq = cqs[s][0];
      q[s].recv_cq = cqs[s][1];
      env.sw[s].qp_query(qpn, state, start_gen[s]);
    end
    for (int s = 0; s < 2; s++) q[s].gen = start_gen[1-s] + 8'd3;
    for (int s = 0; s < 2; s++) begin
      env.sw[s].qp_args(q[s], QPS_RESET);
      env.sw[s].command_ok(CMD_QP_CREATE, qpn, 13, gen);
      env.sw[s].qp_args(q[s], QPS_RTR);
      env.sw[s].command_ok(CMD_QP_MODIFY, qpn, 13, gen);
      env.sw[s].apb.write(R_RQ_DB, {4'd0, 12'(qpn), 16'(1 << q[s].rq_log2)});
      q[s].rq_pi = 1 << q[s].rq_log2;
      env.sw[s].qp_args(q[s], QPS_RTS);
      env.sw[s].command_ok(CMD_QP_MODIFY, qpn, 13, gen);
    end
    for (int s = 0; s < 2; s++) begin
      q[s].gen = start_gen[s] + 8'd3;
      env.model.qps[s][qpn] = q[s];
    end
    qa = q[0];
  endtask

  function automatic int check_paths(path_log log, int side, longint unsigned from, longint unsigned to,
                                     bit [31:0] usable, int least, int most, string what);
    int counts[PATH_NUM];
    int findings = 0;
    int bad = 0;
    foreach (counts[p]) counts[p] = 0;
    foreach (log.records[i]) begin
      path_record r = log.records[i];
      if (r.side != side || !log.is_data(r) || r.t < from || r.t >= to) continue;
      if (r.flags[FLAG_RETX]) continue;
      counts[r.path]++;
    end
    foreach (counts[p]) begin
      if (!usable[p] && counts[p] > 0) begin
        $display("%s: path %0d outside the mask carried %0d packets", what, p, counts[p]);
        bad++;
      end
      if (usable[p] && (counts[p] < least || counts[p] > most)) begin
        $display("%s: path %0d carried %0d packets, the bound is %0d to %0d", what, p, counts[p], least, most);
        bad++;
      end
    end
    return bad;
  endfunction

  task automatic test_path_stride(jsl_tb_env env);
    jsl_tb_qp qps[$];
    jsl_tb_qp qp;
    path_log log = new();
    jsl_tb_cq cq;
    int cqs[2][2];
    bit [7:0] gen;
    longint unsigned from;
    int findings = 0;
    int off_path = 0;
    bit [31:0] mask;
    string what;
    start(env);
    env.fabric[0].hooks.push_back(log);
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 2; k++) begin
        cq = env.new_cq(s);
        env.sw[s].cq_write(cq);
        env.sw[s].cq_list.push_back(cq.index);
        cqs[s][k] = cq.index;
      end
    end
    foreach (STRIDES[g]) begin
      qps.delete();
      for (int k = 0; k < 64; k++) begin
        connect_shared(env, STRIDE_BASES[g] + k * STRIDES[g], 24'h000500, 32'hFFFF_FFFF, cqs, qp);
        qps.push_back(qp);
      end

      // 32 usable paths, then 16 from the same next PSN
      for (int half = 0; half < 2; half++) begin
        what = $sformatf("path_stride %0d over %0d paths", STRIDES[g], half ? 16 : 32);
        mask = half ? 32'h0000_FFFF : 32'hFFFF_FFFF;
        if (half) begin
          foreach (qps[i]) begin
            for (int s = 0; s < 2; s++) begin
              jsl_tb_qp q = env.model.qps[s][qps[i].qpn];
              q.path_mask = mask;
              env.sw[s].qp_args(q, QPS_RTS);
              env.sw[s].command_ok(CMD_QP_ATTR, q.qpn, 13, gen);
            end
          end
        end
        from = tb_cycle;
        post_writes(env, 0, qps, 1, STRIDE_PACKETS * 4096);
        env.wait_done();
        if (half)
          findings += check_paths(log, 0, from, tb_cycle, mask, 2 * STRIDE_PACKETS, 5 * STRIDE_PACKETS, what);
        else
          findings += check_paths(log, 0, from, tb_cycle, mask, STRIDE_PACKETS, 3 * STRIDE_PACKETS, what);
        foreach (log.records[i]) begin
          path_record r = log.records[i];
          if (r.side != 0 || !log.is_data(r) || r.t < from) continue;
          if (r.path != path_of(r.psn, r.qpn, mask, r.flags[FLAG_RETX])) begin
            if (off_path == 0)
              $display("%s: QP %0d PSN 0x%06x on path %0d, the selection rule gives %0d", what, r.qpn, r.psn, r.path,
                       path_of(r.psn, r.qpn, mask, r.flags[FLAG_RETX]));
            off_path++;
          end
        end
      end

      foreach (qps[i]) begin
        for (int s = 0; s < 2; s++) begin
          env.sw[s].command_ok(CMD_QP_DESTROY, qps[i].qpn, 0, gen);
          env.model.qps[s].delete(qps[i].qpn);
        end
      end
    end
    if (off_path > 0) begin
      $display("path_stride: %0d data packets off the path of the selection rule", off_path);
      findings++;
    end
    finish_findings(env, "path_stride", findings);
  endtask

  // TRAFFIC WHILE CTRL.ENABLE IS CLEAR
  task automatic test_enable_off(jsl_tb_env env);
    jsl_tb_qp qa;
    jsl_tb_qp qb;
    jsl_tb_msg m;
    jsl_tb_tap tap;
    bit [31:0] count_before[CNT_IDS];
    bit [31:0] count_after[CNT_IDS];
    longint unsigned delivered;
    longint unsigned sent;
    longint unsigned beats;
    string counted;
    int findings = 0;
    env.start();
    tap = attach_tap(env);
    env.bring_up();
    env.connect_pair(21, 24'h000600, 24'h000700, qa, qb);

    // RECEIVER DISABLED
    env.sw[1].apb.write(R_CTRL, 0);
    env.cycles(64);
    read_counters(env, 1, count_before);
    delivered = env.mac[1].rx_frames;
    sent = env.mac[1].tx_frames;
    beats = tap.beats[1];
    for (int n = 0; n < 4; n++) env.post(m, 0, 21, OP_WRITE, 8192, 0, 0, n == 3);
    env.cycles(20000);
    wait_delivered(env, 1);
    env.cycles(500);
    delivered = env.mac[1].rx_frames - delivered;
    read_counters(env, 1, count_after);
    if (delivered == 0) tb_fail("enable_off", "no frame reached the disabled receiver");
    counted = drops_counted(count_before, count_after);
    if (counted != $sformatf(" %0d x%0d", CNT_DISABLED, delivered)) begin
      $display("enable_off: disabled B should count its %0d frames under cause %0d alone, counted%s", delivered,
               CNT_DISABLED, (counted == "") ? " nothing" : counted);
      findings++;
    end
    if (count_after[CNT_RX_PKTS] != count_before[CNT_RX_PKTS]) begin
      $display("enable_off: disabled B accepted %0d packets", count_after[CNT_RX_PKTS] - count_before[CNT_RX_PKTS]);
      findings++;
    end
    if (env.mac[1].tx_frames != sent) begin
      $display("enable_off: disabled B sent %0d frames", env.mac[1].tx_frames - sent);
      findings++;
    end
    if (tap.beats[1] != beats) begin
      $display("enable_off: disabled B wrote %0d beats to its host", tap.beats[1] - beats);
      findings++;
    end
    env.sw[1].apb.write(R_CTRL, 1);
    env.wait_done(1000000);

    // SENDER DISABLED, its packets wait and leave once enabled
    env.sw[0].apb.write(R_CTRL, 0);
    env.cycles(64);
    sent = env.mac[0].tx_frames;
    for (int n = 0; n < 4; n++) env.post(m, 0, 21, OP_WRITE, 8192, 0, 0, n == 3);
    env.cycles(20000);
    if (env.mac[0].tx_frames != sent) begin
      $display("enable_off: disabled A sent %0d frames", env.mac[0].tx_frames - sent);
      findings++;
    end
    env.sw[0].apb.write(R_CTRL, 1);
    env.wait_done(1000000);
    finish_findings(env, "enable_off", findings);
  endtask

  // SHORT FRAMES OF FOREIGN ETHERTYPES AND TAGS
  task automatic short_frame(jsl_tb_env env, int length, bit [15:0] first, bit [15:0] second, drop_e want,
                             inout int findings);
    jsl_tb_frame f = new();
    bit [31:0] count_before[CNT_IDS];
    bit [31:0] count_after[CNT_IDS];
    string counted;
    f.data = new[length];
    for (int i = 0; i < length; i++) f.data[i] = 8'(i);
    for (int i = 0; i < 6 && i < length; i++) f.data[i] = env.sw[1].mac[47-8*i-:8];
    for (int i = 0; i < 6 && 6 + i < length; i++) f.data[6+i] = env.sw[0].mac[47-8*i-:8];
    if (length >= 14) begin
      f.data[12] = first[15:8];
      f.data[13] = first[7:0];
    end
    if (length >= 18) begin
      f.data[14] = 8'h00;
      f.data[15] = 8'h64;
      f.data[16] = second[15:8];
      f.data[17] = second[7:0];
    end
    read_counters(env, 1, count_before);
    env.mac[1].rx_q.push_back(f);
    while (env.mac[1].rx_q.size() > 0 || env.mac[1].rx_cur != null) env.cycles(1);
    env.cycles(FRAME_GAP);
    read_counters(env, 1, count_after);
    counted = drops_counted(count_before, count_after);
    if (counted != $sformatf(" %0d x1", want)) begin
      $display("short_ethertype: %0d-byte frame of EtherType 0x%04x then 0x%04x should count %s (%0d), counted%s",
               length, first, second, want.name(), want, (counted == "") ? " nothing" : counted);
      findings++;
    end
  endtask

  task automatic test_short_ethertype(jsl_tb_env env);
    bit [15:0] foreign[3] = '{16'h0806, 16'h88CC, 16'h8847};
    int lengths[6] = '{14, 15, 20, 42, 60, 64};
    int findings = 0;
    start(env);
    foreach (foreign[t]) begin
      foreach (lengths[l]) short_frame(env, lengths[l], foreign[t], foreign[t], DROP_ETHERTYPE, findings);
    end
    foreach (lengths[l]) if (lengths[l] >= 18) short_frame(env, lengths[l], 16'h8100, 16'h8100, DROP_VLAN, findings);
    short_frame(env, 18, 16'h88A8, 16'h8100, DROP_VLAN, findings);
    short_frame(env, 18, 16'h8100, 16'h0806, DROP_ETHERTYPE, findings);
    short_frame(env, 40, 16'h88A8, 16'h88B5, DROP_ETHERTYPE, findings);
    short_frame(env, 16, 16'h8100, 16'h0000, DROP_RUNT, findings);
    short_frame(env, 13, 16'h0806, 16'h0000, DROP_RUNT, findings);
    short_frame(env, 1, 16'h0806, 16'h0000, DROP_RUNT, findings);
    short_frame(env, 20, 16'h0800, 16'h0000, DROP_RUNT, findings);
    short_frame(env, 30, 16'h86DD, 16'h0000, DROP_RUNT, findings);
    finish_findings(env, "short_ethertype", findings);
  endtask

  // CORRUPTED INGRESS, 10 % OF THE FRAMES OF BOTH INSTANCES
  localparam int DEFECT_EVERY = 8;  // one defect after every 8 frames, a ninth of the ingress
  localparam int VICTIMS = 3;  // QPs per fatal class on each instance, one defect each
  localparam int VICTIM_BASE = 3200;
  localparam int VICTIM_RQPN = 4096;  // peers beyond the QP count, so their NACKs drop as QPN_RANGE
  localparam int DEAD_QPN = 3100;  // created and destroyed
  localparam int UNKNOWN_QPN = 3150;  // never created
  localparam int MR_REVOKED = 3;
  localparam int MR_NO_WRITE = 4;
  localparam int MR_OTHER_PD = 6;
  localparam bit [23:0] VICTIM_PSN = 24'h00_4000;
  localparam int unsigned INJECTED = 32'hFFFF_FFFF;  // frame id of a defect

  typedef enum int {
    FATAL_KEY_TAG,
    FATAL_KEY_REVOKED,
    FATAL_ACCESS,
    FATAL_PD,
    FATAL_BOUNDS,
    FATAL_READ_TAG,
    FATAL_CLASSES
  } fatal_e;

  class ingress_defects extends jsl_tb_hook;
    jsl_tb_case outer[2][$];  // frames made for each receiving instance
    jsl_tb_qp victims[2][FATAL_CLASSES][$];
    jsl_tb_qp rnr[2];
    int live[int];
    int tally[2][int];  // by receiving instance and cause
    int classes[string];
    longint unsigned frames[2];
    longint unsigned defects[2];
    int fatal[2];
    int nacks_seen[2];  // frames to victim peers, by sending instance
    bit enable = 1;
    ack_order acks = new();

    function void delivered(jsl_tb_env env, int side, jsl_tb_frame f);
      if (f.id == INJECTED || !live.exists(f.dqpn) || !acks.stale(env, side, f)) return;
      if (!tally[side].exists(int'(DROP_ACK_WINDOW))) tally[side][int'(DROP_ACK_WINDOW)] = 0;
      tally[side][int'(DROP_ACK_WINDOW)]++;
    endfunction

    function void count(int side, drop_e cause, string name);
      if (!tally[side].exists(int'(cause))) tally[side][int'(cause)] = 0;
      tally[side][int'(cause)]++;
      if (!classes.exists(name)) classes[name] = 0;
      classes[name]++;
    endfunction

    // transport header and payload over the outer header of a live frame
    function jsl_tb_frame forge(jsl_tb_frame outer, bit [7:0] th[], int pay);
      jsl_tb_frame f = new();
      int total = outer.th + th.size() + pay + 4;
      f.data = new[total];
      for (int i = 0; i < outer.th; i++) f.data[i] = outer.data[i];
      foreach (th[i]) f.data[outer.th+i] = th[i];
      for (int i = 0; i < pay; i++) f.data[outer.th+th.size()+i] = 8'(i * 29 + 3);
      f.src_side = outer.src_side;
      void'(f.parse());
      f.put16(f.l3 + 2, total - f.l3);
      f.put16(f.l4 + 4, total - f.l4);
      f.fix_ip4_csum();
      f.fix_crc();
      void'(f.parse());
      f.path = outer.path;
      return f;
    endfunction

    function void put(ref bit [7:0] th[], input int off, input longint unsigned value, input int bytes);
      for (int i = 0; i < bytes; i++) th[off+i] = 8'(value >> (8 * (bytes - 1 - i)));
    endfunction

    function jsl_tb_frame forge_to(jsl_tb_frame outer, jsl_tb_qp qp, opcode_e op, addr_t va, bit [31:0] rkey,
                                   int pay);
      bit [7:0] th[] = new[th_bytes(op, 1'b0)];
      foreach (th[i]) th[i] = 0;
      th[TH_OFF_VER] = TH_VERSION;
      th[TH_OFF_OPCODE] = 8'(op);
      th[TH_OFF_FLAGS] = 8'h01;
      put(th, TH_OFF_DQPN, qp.qpn, 3);
      th[TH_OFF_DGEN] = qp.gen;
      put(th, TH_OFF_PSN, qp.recv_psn, 3);
      put(th, TH_OFF_MLEN, pay, 4);
      case (op)
        OP_WRITE: begin
          put(th, TH_OFF_VA, va, 8);
          put(th, TH_OFF_RKEY, rkey, 4);
        end
        OP_READ_RESP: put(th, TH_OFF_RRESP_TAG + 1, 24'h0A5A5A, 3);
        default: ;
      endcase
      return forge(outer, th, pay);
    endfunction

    function jsl_tb_frame fatal_defect(jsl_tb_frame f, int side, output drop_e cause, output string name);
      jsl_tb_qp qp;
      for (int k = 0; k < FATAL_CLASSES; k++) begin
        int c = (fatal[side] + k) % FATAL_CLASSES;
        if (victims[side][c].size() == 0) continue;
        qp = victims[side][c].pop_front();
        fatal[side]++;
        case (fatal_e'(c))
          FATAL_KEY_TAG: begin
            cause = DROP_KEY;
            name = "bad rkey";
            return forge_to(f, qp, OP_WRITE, DATA_REGION + 64'h100, {18'd7, 14'(MR_DATA)}, 64);
          end
          FATAL_KEY_REVOKED: begin
            cause = DROP_KEY;
            name = "revoked rkey";
            return forge_to(f, qp, OP_WRITE, DATA_REGION + 64'h100, {18'(MR_REVOKED), 14'(MR_REVOKED)}, 64);
          end
          FATAL_ACCESS: begin
            cause = DROP_ACCESS;
            name = "missing access right";
            return forge_to(f, qp, OP_WRITE, DATA_REGION + 64'h100, {18'(MR_NO_WRITE), 14'(MR_NO_WRITE)}, 64);
          end
          FATAL_PD: begin
            cause = DROP_PD;
            name = "other protection domain";
            return forge_to(f, qp, OP_WRITE, DATA_REGION + 64'h100, {18'(MR_OTHER_PD), 14'(MR_OTHER_PD)}, 64);
          end
          FATAL_BOUNDS: begin
            cause = DROP_BOUNDS;
            name = "offset past the region";
            return forge_to(f, qp, OP_WRITE, DATA_REGION + REGION_LEN - 64'h20, {18'(MR_DATA), 14'(MR_DATA)}, 64);
          end
          default: begin
            cause = DROP_READ_TAG;
            name = "READ_RESP with no live Read";
            return forge_to(f, qp, OP_READ_RESP, 0, 0, 64);
          end
        endcase
      end
      return null;
    endfunction

    function jsl_tb_frame outer_defect(jsl_tb_frame f, int side, output drop_e cause, output string name);
      jsl_tb_frame bad;
      jsl_tb_case c = outer[side][rnd(outer[side].size())];
      bad = new();
      bad.data = c.data;
      bad.mac_err = c.tuser;
      bad.src_side = f.src_side;
      bad.path = f.path;
      cause = drop_e'(c.cause);
      name = {"generated ", c.cause_name};
      return bad;
    endfunction

    // damage to a copy of a live frame
    function jsl_tb_frame copy_defect(jsl_tb_frame f, output drop_e cause, output string name);
      jsl_tb_frame bad = f.copy();
      bit [7:0] grown[];
      int kinds[$] = '{0, 1, 5, 6, 7, 8, 9, 10, 12};
      // length defects only where the datagram stays longer than its headers
      if (f.opcode <= OP_READ_RESP) kinds.push_back(11);
      if (f.opcode <= OP_READ_RESP && f.pay_len() >= 8) kinds = {kinds, 2, 3, 4};
      bad.path = f.path;
      case (kinds[rnd(kinds.size())])
        0: begin
          bad.data[bad.data.size()-1-rnd(4)] ^= 8'(1 << rnd(8));
          cause = DROP_CRC;
          name = "bad CRC-32C";
        end
        1: begin
          bad.data[bad.l3+10+rnd(2)] ^= 8'(1 << rnd(8));
          cause = DROP_IP4_CSUM;
          name = "bad IPv4 checksum";
        end
        2: begin
          bad.data = new[bad.l4 + 8 + rnd(TH_BASE_BYTES)] (bad.data);
          cause = DROP_RUNT;
          name = "truncated frame";
        end
        3: begin
          bad.put16(bad.l3 + 2, bad.get16(bad.l3 + 2) + 2 + rnd(6));
          bad.fix_ip4_csum();
          cause = DROP_IP_LEN;
          name = "IP length mismatch";
        end
        4: begin
          bad.put16(bad.l4 + 4, bad.get16(bad.l4 + 4) - 1 - rnd(4));
          cause = DROP_UDP_LEN;
          name = "UDP length mismatch";
        end
        5: begin
          bad.put16(12, chance(50) ? 16'h88B5 : 16'h0806);
          cause = DROP_ETHERTYPE;
          name = "unknown EtherType";
        end
        6: begin
          bad.put16(bad.l4 + 2, 4791 + 1 + rnd(100));
          cause = DROP_UDP_PORT;
          name = "unknown UDP port";
        end
        7: begin
          grown = new[bad.data.size() + 8];
          for (int i = 0; i < 12; i++) grown[i] = bad.data[i];
          for (int k = 0; k < 2; k++) begin
            grown[12+4*k] = 8'h81;
            grown[13+4*k] = 8'h00;
            grown[14+4*k] = 8'h00;
            grown[15+4*k] = 8'(10 + k);
          end
          for (int i = 12; i < bad.data.size(); i++) grown[i+8] = bad.data[i];
          bad.data = grown;
          cause = DROP_VLAN;
          name = "two VLAN tags";
        end
        8: begin
          bad.data[bad.th+TH_OFF_DGEN] += 8'(1 + rnd(255));
          bad.fix_crc();
          cause = DROP_GEN;
          name = "stale generation";
        end
        9: begin
          int qpn = chance(50) ? DEAD_QPN : UNKNOWN_QPN;
          bad.data[bad.th+TH_OFF_DQPN] = 0;
          bad.data[bad.th+TH_OFF_DQPN+1] = 8'(qpn >> 8);
          bad.data[bad.th+TH_OFF_DQPN+2] = 8'(qpn);
          bad.fix_crc();
          cause = DROP_QP_STATE;
          name = (qpn == DEAD_QPN) ? "destroyed QP" : "unknown QP";
        end
        10: begin
          bad.data[bad.th+TH_OFF_DQPN] = 8'(1 + rnd(255));
          bad.fix_crc();
          cause = DROP_QPN_RANGE;
          name = "QPN beyond the QP count";
        end
        11: begin
          bad.data[bad.th+TH_OFF_PSN] ^= 8'h40 | 8'(rnd(64) << 1);
          bad.fix_crc();
          cause = DROP_PSN_WINDOW;
          name = "PSN far outside the window";
        end
        12: begin
          bad.data[bad.th+TH_OFF_VER] = 8'(2 + rnd(200));
          bad.fix_crc();
          cause = DROP_TH_HDR;
          name = "transport version";
        end
        default: tb_fail("corrupt_ingress", "defect kind out of range");
      endcase
      return bad;
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      int side = 1 - fabric.src_side;
      jsl_tb_frame bad = null;
      drop_e cause;
      string name;
      if (f.dqpn >= VICTIM_RQPN) nacks_seen[fabric.src_side]++;
      frames[side]++;
      if (!enable || frames[side] % DEFECT_EVERY != 0) return;
      if (f.ipv6 || f.vlan || !live.exists(f.dqpn) || f.opcode > OP_ACK) begin
        bad = outer_defect(f, side, cause, name);
      end else begin
        case (rnd(8))
          0, 1: bad = outer_defect(f, side, cause, name);
          2: begin
            bad = fatal_defect(f, side, cause, name);
            if (bad == null) bad = copy_defect(f, cause, name);
          end
          3: begin
            bad = forge_to(f, rnr[side], OP_SEND, 0, 0, 64);
            cause = DROP_RQ_EMPTY;
            name = "SEND beyond the posted receive";
          end
          default: bad = copy_defect(f, cause, name);
        endcase
      end
      count(side, cause, name);
      defects[side]++;
      bad.id = INJECTED;
      fabric.send(bad, 1 + rnd(64));
    endfunction
  endclass

  // every frame in the order the MAC models present it
  task automatic watch_delivery(jsl_tb_env env, ingress_defects hook);
    jsl_tb_frame last[2];
    forever begin
      env.cycles(1);
      for (int s = 0; s < 2; s++) begin
        jsl_tb_frame f = env.mac[s].rx_cur;
        if (f == null || f == last[s]) continue;
        last[s] = f;
        hook.delivered(env, s, f);
      end
    end
  endtask

  task automatic mr_invalid(jsl_tb_env env, int side, int index);
    bit [7:0] gen;
    env.sw[side].args[0] = 0;
    for (int i = 1; i < 7; i++) env.sw[side].args[i] = 0;
    env.sw[side].command_ok(CMD_MR_WRITE, index, 7, gen);
  endtask

  // QP on one instance only, in RTS with a peer QPN that the other instance cannot have
  task automatic victim_qp(jsl_tb_env env, int side, int qpn, jsl_tb_cq cqs[2], output jsl_tb_qp qp);
    jsl_tb_sw sw = env.sw[side];
    bit [7:0] gen;
    qp = env.new_qp(side, qpn, VICTIM_RQPN + qpn, VICTIM_PSN, VICTIM_PSN);
    qp.send_cq = cqs[0].index;
    qp.recv_cq = cqs[1].index;
    qp.gen = 8'd0;
    sw.qp_args(qp, QPS_RESET);
    sw.command_ok(CMD_QP_CREATE, qpn, 13, gen);
    sw.qp_args(qp, QPS_RTR);
    sw.command_ok(CMD_QP_MODIFY, qpn, 13, gen);
    sw.qp_args(qp, QPS_RTS);
    sw.command_ok(CMD_QP_MODIFY, qpn, 13, gen);
    qp.gen = gen;
    env.model.qps[side][qpn] = qp;
  endtask

  task automatic test_corrupt_ingress(jsl_tb_env env);
    jsl_tb_case cases[$];
    jsl_tb_qp qps[$];
    jsl_tb_qp qp;
    jsl_tb_cq cqs[2];
    jsl_tb_tap tap;
    jsl_tb_pcap pcap;
    ingress_defects hook = new();
    bit [31:0] start_count[2][CNT_IDS];
    bit [31:0] end_count[2][CNT_IDS];
    bit [7:0] gen;
    string frames_dir[2] = '{"dv/tests/cases/frames_a", "dv/tests/cases/frames"};
    string pcap_path;
    string simulator;
    int findings = 0;
    int mismatches = 0;
    int qpn;
    longint unsigned stray = 0;
    real pct;

`ifdef VERILATOR
    simulator = "verilator";
`else
    simulator = "sim";
`endif
    if (!$value$plusargs("PCAP=%s", pcap_path)) pcap_path = "build/test/corrupt_ingress";
    pcap_path = {pcap_path, ".", simulator, ".pcap"};

    // OUTER-FRAME DEFECTS MADE BY THE FRAME GENERATOR, parser causes only
    for (int s = 0; s < 2; s++) begin
      cases.delete();
      read_cases(frames_dir[s], cases);
      foreach (cases[i]) if (cases[i].cause <= int'(DROP_CRC)) hook.outer[s].push_back(cases[i]);
      if (hook.outer[s].size() == 0) tb_fail("corrupt_ingress", $sformatf("no usable frame in %s", frames_dir[s]));
    end

    // ENVIRONMENT
    env.start();
    tap = attach_tap(env);
    void'($system({"mkdir -p \"$(dirname '", pcap_path, "')\""}));
    pcap = new(pcap_path);
    fork
      pcap.capture(env.mac_vif[0], env.apb_vif[0]);
      pcap.capture(env.mac_vif[1], env.apb_vif[1]);
    join_none
    env.bring_up();

    // TABLES AND QPS FOR THE DEFECT CLASSES
    for (int s = 0; s < 2; s++) begin
      env.sw[s].mr_write(MR_REVOKED, DATA_REGION, REGION_LEN, MR_PD, 3'b111, MR_REVOKED);
      mr_invalid(env, s, MR_REVOKED);
      env.sw[s].mr_write(MR_NO_WRITE, DATA_REGION, REGION_LEN, MR_PD, 3'b001, MR_NO_WRITE);
      env.sw[s].mr_write(MR_OTHER_PD, DATA_REGION, REGION_LEN, MR_PD + 1, 3'b111, MR_OTHER_PD);
      for (int i = 0; i < 2; i++) begin
        cqs[i] = env.new_cq(s);
        env.sw[s].cq_write(cqs[i]);
        env.sw[s].cq_list.push_back(cqs[i].index);
      end
      qpn = VICTIM_BASE;
      for (int c = 0; c < FATAL_CLASSES; c++) begin
        for (int k = 0; k < VICTIMS; k++) begin
          victim_qp(env, s, qpn++, cqs, qp);
          hook.victims[s][c].push_back(qp);
        end
      end
      victim_qp(env, s, qpn, cqs, hook.rnr[s]);
      victim_qp(env, s, DEAD_QPN, cqs, qp);
      env.sw[s].command_ok(CMD_QP_DESTROY, DEAD_QPN, 0, gen);
      env.model.qps[s].delete(DEAD_QPN);
    end
    connect_many(env, 8, 24'h000000, 0, qps);
    foreach (qps[i]) hook.live[qps[i].qpn] = 1;
    for (int s = 0; s < 2; s++) read_counters(env, s, start_count[s]);
    hook_both(env, hook);
    fork
      watch_delivery(env, hook);
    join_none

    // NORMAL TRAFFIC UNDER THE DEFECTS
    traffic_both_ways(env, qps, 10, 20000);
    env.wait_done();
    hook.enable = 0;
    drain(env, 4000);

    // DROPS BY CAUSE AGAINST THE FABRIC'S TALLY
    for (int s = 0; s < 2; s++) begin
      int nacks = hook.nacks_seen[1-s];
      int refused;
      read_counters(env, s, end_count[s]);
      for (int id = 1; id < DROP_IDS; id++) begin
        drop_e cause = drop_e'(id);
        int want = hook.tally[s].exists(id) ? hook.tally[s][id] : 0;
        if (cause == DROP_QPN_RANGE) want += nacks;
        if (end_count[s][id] - start_count[s][id] != 32'(want)) begin
          $display("corrupt_ingress: %s counts %0d drops of cause %0d %s, the fabric sent %0d such frames",
                   side_name(s), end_count[s][id] - start_count[s][id], id, cause.name(), want);
          mismatches++;
        end
      end
      if (end_count[s][CNT_QP_ERRORS] - start_count[s][CNT_QP_ERRORS] != 32'(hook.fatal[s])) begin
        $display("corrupt_ingress: %s moved %0d QPs to ERROR, %0d fatal frames were sent to it", side_name(s),
                 end_count[s][CNT_QP_ERRORS] - start_count[s][CNT_QP_ERRORS], hook.fatal[s]);
        findings++;
      end
      refused = hook.tally[s].exists(int'(DROP_RQ_EMPTY)) ? hook.tally[s][DROP_RQ_EMPTY] : 0;
      if (hook.nacks_seen[s] != hook.fatal[s] + refused) begin
        $display("corrupt_ingress: %s sent %0d NACKs for %0d fatal and %0d RNR frames", side_name(s),
                 hook.nacks_seen[s], hook.fatal[s], refused);
        findings++;
      end
      foreach (qps[i]) env.sw[s].expect_state(qps[i].qpn, QPS_RTS);
      stray += tap.stray[s];
    end
    findings += mismatches;
    $display("corrupt_ingress: %0d and %0d ACKs arrived behind a later one", hook.acks.stale_count[0],
             hook.acks.stale_count[1]);
    foreach (hook.classes[name]) $display("corrupt_ingress: %0d frames of class %s", hook.classes[name], name);

    // EGRESS DECODE
    decode(pcap, findings);
    pcap.close();

    for (int s = 0; s < 2; s++) begin
      pct = 100.0 * real'(hook.defects[s]) / real'(hook.frames[s] + hook.defects[s]);
      $display("corrupt_ingress: %0d of %0d frames into %s corrupted, %0.2f%%", hook.defects[s],
               hook.frames[s] + hook.defects[s], side_name(s), pct);
      if (pct < 10.0) findings++;
    end
    pct = 100.0 * real'(hook.defects[0] + hook.defects[1]) /
        real'(hook.frames[0] + hook.frames[1] + hook.defects[0] + hook.defects[1]);
    $display("FIGURE corrupt_ingress_pct=%0.2f", pct);
    $display("FIGURE corrupt_ingress_classes=%0d", hook.classes.size());
    $display("FIGURE corrupt_ingress_stray_writes=%0d", stray);
    $display("FIGURE corrupt_ingress_cause_mismatches=%0d", mismatches);
    if (pct < 10.0) tb_fail("corrupt_ingress", $sformatf("%0.2f%% of the ingress corrupted, 10%% required", pct));
    if (hook.classes.size() < 10) tb_fail("corrupt_ingress", $sformatf("%0d defect classes", hook.classes.size()));
    findings += int'(stray);
    finish_findings(env, "corrupt_ingress", findings);
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "path_exclude": test_path_exclude(env);
      "path_all_down": test_path_all_down(env);
      "ecn_echo": test_ecn_echo(env);
      "ecn_rate_hold": test_ecn_rate_hold(env);
      "goodput_black_hole": test_goodput_black_hole(env);
      "path_stride": test_path_stride(env);
      "enable_off": test_enable_off(env);
      "short_ethertype": test_short_ethertype(env);
      "corrupt_ingress": test_corrupt_ingress(env);
      default: found = 0;
    endcase
  endtask

endpackage
