package jsl_tests_mix_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tests_pkg::*;

  // SMALL-MESSAGE MIX
  localparam int MIX_QPS = 12;
  localparam int MIX_MSGS = 100;  // per QP and direction under loss
  localparam int MIX_CALM_MSGS = 40;  // per QP and direction without loss
  localparam int MIX_SMALL_MAX = 256;
  localparam int MIX_READ_MAX = 4096;
  localparam int MIX_LONG_MIN = 4097;
  localparam int MIX_LONG_MAX = 8192;
  localparam int MIX_READ_PCT = 4;
  localparam int MIX_LONG_PCT = 1;
  localparam int MIX_LOSS_PPM = 10000;
  localparam int MIX_ECN_PPM = 20000;
  localparam int MIX_HOST_LAT = 4;
  localparam int MIX_TIMEOUT_US = 20;
  localparam int MIX_REORDER_US = 2;  // the fabric below spreads one QP's delays over well under 1 us
  localparam int MIX_STRIKE_LIMIT = 15;
  localparam int MIX_US_CYCLES = 384;
  localparam int MIX_SETTLE = 2000;
  localparam int MIX_QP_GAP = 8;  // cycles per packet of a QP that is the only one ready
  localparam int MIX_LATENCY = 4000;  // WQE fetch, round trip, placement and CQE of the last message
  localparam int DROP_LAST = 37;

  function automatic longint psn_key(int qpn, int psn);
    return (longint'(qpn) << 24) | longint'(psn & 24'hFF_FFFF);
  endfunction

  function automatic longint path_key(int qpn, int path);
    return (longint'(qpn) << 8) | longint'(path);
  endfunction

  function automatic bit is_ce(jsl_tb_frame f);
    return f.ipv6 ? f.data[f.l3+1][5:4] == 2'b11 : f.data[f.l3+1][1:0] == 2'b11;
  endfunction

  // Counts, by receiving instance, every frame the fabric sees leave an instance and every frame it hands to
  // one, so the counters of both instances can be checked against them.
  class mix_tally extends jsl_tb_hook;
    int copies[2][longint];  // data copies delivered, by QP and PSN
    int accepted[2][int];  // PSNs delivered at least once, by QP
    int echoes_due[2][longint];  // CE marks on the first delivered copy, by QP and path
    int echoes_sent[2][longint];  // ECN echoes leaving the instance, by QP and path
    int echoes_in[2][longint];  // ECN echoes delivered to the instance, by QP and path
    int acks_out[2][int];  // ACKs leaving the instance, by QP
    int plain_acks_out[2][int];  // of those, without a NACK or an echo
    int duplicates[2][int];  // data copies delivered after the first, by QP
    int ack_reqs_in[2][int];
    int lost_by_qp[int];  // frames of either direction lost, by QP
    longint unsigned delivered[2];
    longint unsigned stale[2];
    longint unsigned stale_marked[2];  // of those, with a NACK, a SACK bitmap or an echo
    longint unsigned gap_nacks_in[2];
    longint unsigned refusals_in[2];  // RESOURCE and RNR NACKs
    longint unsigned other_nacks_in[2];
    longint unsigned ack_reqs_out[2];
    longint unsigned data_out[2];
    longint unsigned resends_out[2];
    longint unsigned beats_out[2];
    int top_cum[2][int];  // kept across phases, like the tracker's una

    function void clear();
      for (int s = 0; s < 2; s++) begin
        copies[s].delete();
        accepted[s].delete();
        echoes_due[s].delete();
        echoes_sent[s].delete();
        echoes_in[s].delete();
        acks_out[s].delete();
        plain_acks_out[s].delete();
        duplicates[s].delete();
        ack_reqs_in[s].delete();
        delivered[s] = 0;
        stale[s] = 0;
        stale_marked[s] = 0;
        gap_nacks_in[s] = 0;
        refusals_in[s] = 0;
        other_nacks_in[s] = 0;
        ack_reqs_out[s] = 0;
        data_out[s] = 0;
        resends_out[s] = 0;
        beats_out[s] = 0;
      end
      lost_by_qp.delete();
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      int s = fabric.src_side;
      beats_out[s] += longint'((f.data.size() + MAC_KW - 1) / MAC_KW);
      if (f.opcode <= OP_READ_RESP) begin
        data_out[s]++;
        if (f.flags[FLAG_RETX]) resends_out[s]++;
      end else if (f.opcode == OP_ACK) begin
        acks_out[s][f.dqpn] = acks_out[s].exists(f.dqpn) ? acks_out[s][f.dqpn] + 1 : 1;
        if (!f.flags[FLAG_ECN_ECHO] && f.data[f.th+TH_OFF_ACK_NACK] == 8'(NACK_NONE))
          plain_acks_out[s][f.dqpn] = plain_acks_out[s].exists(f.dqpn) ? plain_acks_out[s][f.dqpn] + 1 : 1;
        if (f.flags[FLAG_ECN_ECHO]) begin
          longint k = path_key(f.dqpn, int'(f.data[f.th+TH_OFF_ACK_ECN_PATH]));
          echoes_sent[s][k] = echoes_sent[s].exists(k) ? echoes_sent[s][k] + 1 : 1;
        end
      end else if (f.opcode == OP_ACK_REQ) begin
        ack_reqs_out[s]++;
      end
    endfunction

    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
      int r = 1 - fabric.src_side;
      if (f.opcode <= OP_READ_RESP) begin
        longint k = psn_key(f.dqpn, f.psn);
        delivered[r]++;
        if (copies[r].exists(k)) begin
          copies[r][k]++;
          duplicates[r][f.dqpn] = duplicates[r].exists(f.dqpn) ? duplicates[r][f.dqpn] + 1 : 1;
          return;
        end
        copies[r][k] = 1;
        accepted[r][f.dqpn] = accepted[r].exists(f.dqpn) ? accepted[r][f.dqpn] + 1 : 1;
        if (is_ce(f)) begin
          longint p = path_key(f.dqpn, f.path);
          echoes_due[r][p] = echoes_due[r].exists(p) ? echoes_due[r][p] + 1 : 1;
        end
        return;
      end
      if (f.opcode == OP_ACK_REQ)
        ack_reqs_in[r][f.dqpn] = ack_reqs_in[r].exists(f.dqpn) ? ack_reqs_in[r][f.dqpn] + 1 : 1;
      if (f.opcode != OP_ACK) return;
      begin
        int cum = f.get24(f.th + TH_OFF_ACK_PSN + 1);
        int code = int'(f.data[f.th+TH_OFF_ACK_NACK]);
        // an ACK behind the highest cumulative PSN delivered before it finds una past it
        if (top_cum[r].exists(f.dqpn) && ((cum - top_cum[r][f.dqpn]) & 24'hFF_FFFF) >= 24'h80_0000) begin
          stale[r]++;
          if (code != int'(NACK_NONE) || f.data[f.th+TH_OFF_ACK_FLAGS][0] || f.flags[FLAG_ECN_ECHO])
            stale_marked[r]++;
        end else top_cum[r][f.dqpn] = cum;
        if (code == int'(NACK_GAP)) gap_nacks_in[r]++;
        else if (code == int'(NACK_RESOURCE) || code == int'(NACK_RNR)) refusals_in[r]++;
        else if (code != int'(NACK_NONE)) other_nacks_in[r]++;
        if (f.flags[FLAG_ECN_ECHO]) begin
          longint p = path_key(f.dqpn, int'(f.data[f.th+TH_OFF_ACK_ECN_PATH]));
          echoes_in[r][p] = echoes_in[r].exists(p) ? echoes_in[r][p] + 1 : 1;
        end
      end
    endfunction
  endclass

  // Random loss happens in accept after the hooks, so the lost frames of each QP are read from the
  // fabric's own drop flag one cycle later, when the frame has left accept.
  class mix_loss_watch extends jsl_tb_hook;
    jsl_tb_frame seen[$];

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      seen.push_back(f);
    endfunction

    function void collect(mix_tally tally);
      while (seen.size() > 0) begin
        jsl_tb_frame f = seen.pop_front();
        if (f.drop) tally.lost_by_qp[f.dqpn] = tally.lost_by_qp.exists(f.dqpn) ? tally.lost_by_qp[f.dqpn] + 1 : 1;
      end
    endfunction
  endclass

  // COUNTERS OF ONE PHASE
  typedef struct {
    int moves[CNT_IDS];
    int rate_events[3];
  } mix_counts_t;

  task automatic counters_since(jsl_tb_env env, int side, int events_from, output mix_counts_t c);
    for (int id = 0; id < CNT_IDS; id++) env.sw[side].counter_moves(id, c.moves[id]);
    foreach (c.rate_events[k]) c.rate_events[k] = 0;
    for (int i = events_from; i < env.rate.events[side].size(); i++) c.rate_events[env.rate.events[side][i].kind]++;
  endtask

  // MESSAGES
  task automatic post_mix(jsl_tb_env env, int side, jsl_tb_qp qps[$], int per_qp, ref int kinds[string]);
    jsl_tb_msg m;
    opcode_e op;
    int len;
    for (int n = 0; n < per_qp; n++) begin
      foreach (qps[i]) begin
        int pick = rnd(100);
        if (pick < MIX_READ_PCT) begin
          op = OP_READ_REQ;
          len = 1 + rnd(MIX_READ_MAX);
        end else if (pick < MIX_READ_PCT + MIX_LONG_PCT) begin
          op = OP_WRITE;
          len = MIX_LONG_MIN + rnd(MIX_LONG_MAX - MIX_LONG_MIN + 1);
        end else begin
          case (rnd(3))
            0: op = OP_WRITE;
            1: op = OP_WRITE_IMM;
            default: op = OP_SEND;
          endcase
          len = 1 + rnd(MIX_SMALL_MAX);
        end
        env.post(m, side, qps[i].qpn, op, len, rnd(AXI_SW), rnd(AXI_SW), 0);
        begin
          string name = (len > MIX_SMALL_MAX && op == OP_WRITE) ? "long WRITE" : op.name();
          kinds[name] = kinds.exists(name) ? kinds[name] + 1 : 1;
        end
      end
    end
  endtask

  // LOAD BOUND
  // The tracker of an instance takes one event per cycle while events wait, and every data packet it sends
  // and every ACK it takes is one event. Its transmit MAC takes one beat per cycle. Both are counted in
  // full, one after the other, and the QP that finishes last is allowed 8 cycles a packet on its own.
  function automatic longint unsigned load_bound(mix_tally tally, int qp_packets_max);
    longint unsigned most = 0;
    for (int s = 0; s < 2; s++) begin
      longint unsigned acks_in = 0;
      longint unsigned need;
      foreach (tally.acks_out[1-s][q]) acks_in += longint'(tally.acks_out[1-s][q]);
      need = tally.data_out[s] + acks_in + tally.beats_out[s];
      if (need > most) most = need;
    end
    return most + longint'(MIX_QP_GAP * qp_packets_max) + MIX_LATENCY;
  endfunction

  function automatic int qp_packets_max(mix_tally tally);
    int most = 0;
    foreach (tally.accepted[0][q]) begin
      int n = tally.accepted[0][q] + (tally.accepted[1].exists(q) ? tally.accepted[1][q] : 0);
      if (n > most) most = n;
    end
    return most;
  endfunction

  // CHECKS OF ONE PHASE
  function automatic int check_phase(jsl_tb_env env, mix_tally tally, mix_counts_t c[2], string phase);
    string who = $sformatf("small_msg_mix, %s", phase);
    int findings = 0;
    for (int s = 0; s < 2; s++) begin
      int drops = 0;
      int no_buf = c[s].moves[DROP_NO_BUF];
      longint unsigned distinct = tally.copies[s].size();
      longint unsigned queued = longint'(c[s].moves[CNT_RETX_NACK]) + longint'(c[s].moves[CNT_RETX_TIMEOUT]);
      string list = "";
      for (int id = 1; id <= DROP_LAST; id++) begin
        drop_e cause = drop_e'(id);
        if (id == int'(DROP_ACK_WINDOW) || c[s].moves[id] == 0) continue;
        drops += c[s].moves[id];
        list = {list, $sformatf(" %0d %s=%0d", id, cause.name(), c[s].moves[id])};
      end
      $display("%s: %s accepted %0d data PSNs from %0d copies, drops:%s", who, side_name(s), distinct,
               tally.delivered[s], list == "" ? " none" : list);
      $display("%s: %s RETX_NACK %0d RETX_TIMEOUT %0d TIMEOUTS %0d ACK_REQ %0d, %0d resends and %0d ACK_REQ %s",
               who, side_name(s), c[s].moves[CNT_RETX_NACK], c[s].moves[CNT_RETX_TIMEOUT], c[s].moves[CNT_TIMEOUTS],
               c[s].moves[CNT_ACK_REQ], tally.resends_out[s], tally.ack_reqs_out[s], "left it");
      $display("%s: %s rate events ECN %0d LOSS %0d TIMEOUT %0d, RATE_DROP %0d, %0d GAP and %0d refusal NACKs in",
               who, side_name(s), c[s].rate_events[RATE_ECN], c[s].rate_events[RATE_LOSS],
               c[s].rate_events[RATE_TIMEOUT], c[s].moves[CNT_RATE_DROP], tally.gap_nacks_in[s], tally.refusals_in[s]);

      // Every copy of a PSN but the one accepted is dropped under one cause. NO_BUF can take ACKs as well, so
      // while it counts, the copies are only bounded and the ACK window and echo counts are not checked.
      if (longint'(drops - no_buf) > tally.delivered[s] - distinct || longint'(drops) < tally.delivered[s] - distinct)
      begin
        $display("%s: %s counts %0d drops, %0d of them NO_BUF, %0d copies were delivered for %0d PSNs", who,
                 side_name(s), drops, no_buf, tally.delivered[s], distinct);
        findings++;
      end
      // A late plain ACK that a later one merges into at the tracker is taken with it and not counted, so
      // only the late ACKs with a NACK, a SACK bitmap or an echo are counted for certain (Tracker event rate).
      if (no_buf == 0 && (longint'(c[s].moves[DROP_ACK_WINDOW]) > tally.stale[s] ||
                          longint'(c[s].moves[DROP_ACK_WINDOW]) < tally.stale_marked[s])) begin
        $display("%s: %s counts %0d ACK_WINDOW drops, %0d ACKs arrived behind a later cumulative PSN, %0d %s", who,
                 side_name(s), c[s].moves[DROP_ACK_WINDOW], tally.stale[s], tally.stale_marked[s],
                 "of them with a NACK, a SACK bitmap or an echo");
        findings++;
      end
      if (tally.other_nacks_in[s] != 0) begin
        $display("%s: %0d fatal NACKs reached %s", who, tally.other_nacks_in[s], side_name(s));
        findings++;
      end

      // resends against the counters
      if (queued < tally.resends_out[s]) begin
        $display("%s: %s queued %0d resends (RETX_NACK plus RETX_TIMEOUT), %0d left it flagged", who, side_name(s),
                 queued, tally.resends_out[s]);
        findings++;
      end
      if (longint'(c[s].moves[CNT_ACK_REQ]) != tally.ack_reqs_out[s]) begin
        $display("%s: %s counts %0d ACK_REQ, %0d left it", who, side_name(s), c[s].moves[CNT_ACK_REQ],
                 tally.ack_reqs_out[s]);
        findings++;
      end
      if (c[s].moves[CNT_RATE_DROP] != 0) begin
        $display("%s: %s discarded %0d rate events with rate_ready held high", who, side_name(s),
                 c[s].moves[CNT_RATE_DROP]);
        findings++;
      end
      if (c[s].moves[CNT_TIMEOUTS] != c[s].rate_events[RATE_TIMEOUT] + c[s].moves[CNT_ACK_REQ]) begin
        $display("%s: %s counts %0d TIMEOUTS, %0d TIMEOUT events and %0d ACK_REQ", who, side_name(s),
                 c[s].moves[CNT_TIMEOUTS], c[s].rate_events[RATE_TIMEOUT], c[s].moves[CNT_ACK_REQ]);
        findings++;
      end
      if (c[s].moves[CNT_RETX_TIMEOUT] < c[s].rate_events[RATE_TIMEOUT]) begin
        $display("%s: %s resent %0d PSNs on %0d timeouts that each resend una", who, side_name(s),
                 c[s].moves[CNT_RETX_TIMEOUT], c[s].rate_events[RATE_TIMEOUT]);
        findings++;
      end
      if (longint'(c[s].rate_events[RATE_LOSS]) > tally.gap_nacks_in[s]) begin
        $display("%s: %s raised %0d LOSS events for %0d GAP NACKs", who, side_name(s), c[s].rate_events[RATE_LOSS],
                 tally.gap_nacks_in[s]);
        findings++;
      end
      // RETX_NACK is one per LOSS event, plus at most one per refused PSN resent at an expiry
      if (c[s].moves[CNT_RETX_NACK] < c[s].rate_events[RATE_LOSS] ||
          longint'(c[s].moves[CNT_RETX_NACK]) > longint'(c[s].rate_events[RATE_LOSS]) + tally.refusals_in[s]) begin
        $display("%s: %s counts %0d RETX_NACK for %0d LOSS events and %0d refusal NACKs", who, side_name(s),
                 c[s].moves[CNT_RETX_NACK], c[s].rate_events[RATE_LOSS], tally.refusals_in[s]);
        findings++;
      end

      // one echo per CE mark on an accepted packet, one ECN event per echo that arrives
      begin
        int other = drops - c[s].moves[DROP_DUPLICATE];
        int due = 0;
        int sent = 0;
        foreach (tally.echoes_due[s][k]) due += tally.echoes_due[s][k];
        foreach (tally.echoes_sent[s][k]) sent += tally.echoes_sent[s][k];
        $display("%s: %s sent %0d ECN echoes for %0d marked first copies", who, side_name(s), sent, due);
        if (other == 0) begin
          foreach (tally.echoes_due[s][k]) begin
            int got = tally.echoes_sent[s].exists(k) ? tally.echoes_sent[s][k] : 0;
            if (got != tally.echoes_due[s][k]) begin
              $display("%s: %s echoed QP %0d path %0d %0d times for %0d marks", who, side_name(s), k >> 8,
                       k & 8'hFF, got, tally.echoes_due[s][k]);
              findings++;
            end
          end
          foreach (tally.echoes_sent[s][k])
            if (!tally.echoes_due[s].exists(k)) begin
              $display("%s: %s echoed QP %0d path %0d %0d times, no accepted packet was marked", who, side_name(s),
                       k >> 8, k & 8'hFF, tally.echoes_sent[s][k]);
              findings++;
            end
        end else if (sent > due + other || sent < due - other) begin
          // a refused first copy leaves open which copy is accepted
          $display("%s: %s sent %0d echoes for %0d marked first copies and %0d refused copies", who, side_name(s),
                   sent, due, other);
          findings++;
        end
      end
      begin
        int arrived = 0;
        foreach (tally.echoes_in[s][k]) begin
          int got = env.rate.count(s, RATE_ECN, int'(k >> 8), int'(k & 8'hFF));
          arrived += tally.echoes_in[s][k];
          if (no_buf == 0 && got < tally.echoes_in[s][k]) begin
            $display("%s: %s took %0d echoes of QP %0d path %0d and raised %0d ECN events", who, side_name(s),
                     tally.echoes_in[s][k], k >> 8, k & 8'hFF, got);
            findings++;
          end
        end
        if (c[s].rate_events[RATE_ECN] > arrived || c[s].rate_events[RATE_ECN] < arrived - no_buf) begin
          $display("%s: %s raised %0d ECN events for %0d echoes that arrived, %0d NO_BUF drops", who,
                   side_name(s), c[s].rate_events[RATE_ECN], arrived, no_buf);
          findings++;
        end
      end
    end
    return findings;
  endfunction

  // One ACK per accepted packet at most. NACKs, echoes and the answers to duplicates and ACK_REQ come on top,
  // and none of them is expected without loss and marks.
  function automatic int check_ack_counts(mix_tally tally, string phase);
    int findings = 0;
    for (int s = 0; s < 2; s++) begin
      int most = 0;
      int most_qpn = -1;
      foreach (tally.accepted[s][q]) begin
        int acks = tally.plain_acks_out[s].exists(q) ? tally.plain_acks_out[s][q] : 0;
        int answers = (tally.duplicates[s].exists(q) ? tally.duplicates[s][q] : 0) +
            (tally.ack_reqs_in[s].exists(q) ? tally.ack_reqs_in[s][q] : 0);
        if (acks > tally.accepted[s][q] + answers) begin
          $display("small_msg_mix, %s: %s sent %0d ACKs on QP %0d for %0d accepted packets and %0d to answer", phase,
                   side_name(s), acks, q, tally.accepted[s][q], answers);
          findings++;
        end
        if (most_qpn < 0 || acks * 1000 / tally.accepted[s][q] > most) begin
          most = acks * 1000 / tally.accepted[s][q];
          most_qpn = q;
        end
      end
      $display("small_msg_mix, %s: %s sends at most %0d.%03d ACKs per accepted packet (QP %0d)", phase,
               side_name(s), most / 1000, most % 1000, most_qpn);
    end
    return findings;
  endfunction

  // ONE PHASE
  task automatic mix_phase(jsl_tb_env env, jsl_tb_qp qps[$], mix_tally tally, mix_loss_watch watch, int per_qp,
                           string phase, output int findings, output longint unsigned took,
                           output longint unsigned bound, output int lost_most);
    int kinds[string];
    int events_from[2];
    mix_counts_t c[2];
    longint unsigned t0;
    longint unsigned limit;
    string text = "";
    tally.clear();
    for (int s = 0; s < 2; s++) begin
      env.sw[s].snapshot_counters();
      events_from[s] = env.rate.events[s].size();
    end
    fork
      post_mix(env, 0, qps, per_qp, kinds);
      post_mix(env, 1, qps, per_qp, kinds);
    join
    foreach (kinds[k]) text = {text, $sformatf(" %s %0d", k, kinds[k])};
    $display("small_msg_mix, %s: %0d messages per QP each way on %0d QPs:%s", phase, per_qp, qps.size(), text);

    // both directions start together
    t0 = tb_cycle;
    fork
      foreach (qps[i]) env.ring(0, qps[i].qpn);
      foreach (qps[i]) env.ring(1, qps[i].qpn);
    join
    while (env.model.pending_cqes > 0 || env.model.unplaced() > 0) begin
      env.cycles(64);
      watch.collect(tally);
    end
    took = tb_cycle - t0;
    drain(env, MIX_SETTLE);
    watch.collect(tally);
    for (int s = 0; s < 2; s++) counters_since(env, s, events_from[s], c[s]);

    lost_most = 0;
    foreach (tally.lost_by_qp[q]) if (tally.lost_by_qp[q] > lost_most) lost_most = tally.lost_by_qp[q];
    bound = load_bound(tally, qp_packets_max(tally));
    // A loss stops its QP until it is repaired, at the latest by a timeout that doubles when the resend is
    // lost as well, so each lost frame of the worst QP is allowed two initial timeouts.
    if (env.cfg.loss_ppm != 0) bound += longint'(2 * lost_most + 2) * MIX_TIMEOUT_US * MIX_US_CYCLES;
    $display("small_msg_mix, %s: done in %0d cycles, bound %0d, %0d and %0d data packets sent, %0d frames %s",
             phase, took, bound, tally.data_out[0], tally.data_out[1], lost_most, "lost on the worst QP");
    for (int s = 0; s < 2; s++) begin
      longint unsigned acks_in = 0;
      foreach (tally.acks_out[1-s][q]) acks_in += longint'(tally.acks_out[1-s][q]);
      $display("small_msg_mix, %s: %s sent %0.3f data packets and took %0.3f ACKs per cycle", phase, side_name(s),
               real'(tally.data_out[s]) / real'(took), real'(acks_in) / real'(took));
    end
    findings = check_phase(env, tally, c, phase);
    if (took > bound) begin
      $display("small_msg_mix, %s: %0d cycles, above the bound of %0d", phase, took, bound);
      findings++;
    end
  endtask

  // pairs on QP numbers after the first count, so a second set starts without the spare ACKs of the first
  task automatic connect_set(jsl_tb_env env, int set, ref jsl_tb_qp qps[$]);
    jsl_tb_qp a;
    jsl_tb_qp b;
    qps.delete();
    for (int i = set * MIX_QPS; i < (set + 1) * MIX_QPS; i++) begin
      a = new_pair(env, qpn_of(i), 24'h000C00 + 24'($urandom), 24'h000C00 + 24'($urandom), MIX_TIMEOUT_US,
                   MIX_REORDER_US, b);
      env.connect(a, b);
      qps.push_back(a);
    end
  endtask

  // TEST
  // Twelve QP pairs each carry a long stream of small Writes, Writes with immediate and Sends both ways at
  // once, with Reads of up to 4 KB and multi-packet Writes among them, all posted before the doorbells. The
  // host answers within a few cycles and the fabric neither paces the line nor delays much, so the senders
  // run at their own limit. The first phase loses 1 % of every frame kind and marks 2 % CE, the second has
  // neither and checks the ACK count per packet on twelve new pairs.
  task automatic test_small_msg_mix(jsl_tb_env env);
    jsl_tb_qp qps[$];
    mix_tally tally = new();
    mix_loss_watch watch = new();
    int findings;
    int total = 0;
    longint unsigned took;
    longint unsigned bound;
    int lost_most;
    env.cfg.host_lat = MIX_HOST_LAT;
    env.cfg.host_jitter = MIX_HOST_LAT;
    env.cfg.tx_pace = 0;
    env.cfg.line_millibytes = 1000 * MAC_KW;
    env.cfg.path_delay = 0;
    env.cfg.path_jitter = 16;
    env.cfg.reorder_depth = 4;
    env.cfg.reorder_hold = 8;
    start(env);
    for (int s = 0; s < 2; s++) begin
      env.fabric[s].hooks.push_back(watch);
      env.fabric[s].hooks.push_back(tally);
      // marks would otherwise exclude paths within a few echoes
      env.sw[s].apb.write(jsl_tests_path_pkg::R_STRIKE_LIMIT, MIX_STRIKE_LIMIT);
    end
    connect_set(env, 0, qps);

    // LOSS, REORDERING AND MARKS
    env.cfg.loss_ppm = MIX_LOSS_PPM;
    env.cfg.loss_data_only = 0;
    env.cfg.ecn_ppm = MIX_ECN_PPM;
    mix_phase(env, qps, tally, watch, MIX_MSGS, "under loss", findings, took, bound, lost_most);
    $display("small_msg_mix: %0d and %0d frames lost, %0d and %0d of them data, %0d and %0d marked CE",
             env.fabric[0].lost, env.fabric[1].lost, env.fabric[0].data_lost, env.fabric[1].data_lost,
             env.fabric[0].marked, env.fabric[1].marked);
    if (env.fabric[0].data_lost == 0 || env.fabric[1].lost == env.fabric[1].data_lost ||
        env.fabric[0].marked == 0)
      tb_fail("small_msg_mix", "the fabric lost no data packet, no ACK or marked nothing");
    total += findings;

    // NO LOSS
    // Fresh pairs, because a receiver's spare ACKs from the first phase may answer packets of the second.
    env.cfg.loss_ppm = 0;
    env.cfg.ecn_ppm = 0;
    connect_set(env, 1, qps);
    mix_phase(env, qps, tally, watch, MIX_CALM_MSGS, "without loss", findings, took, bound, lost_most);
    findings += check_ack_counts(tally, "without loss");
    total += findings;

    if (total != 0) begin
      env.dump_counters();
      tb_fail("small_msg_mix", $sformatf("%0d findings, listed above", total));
    end
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "small_msg_mix": test_small_msg_mix(env);
      default: found = 0;
    endcase
  endtask

endpackage
