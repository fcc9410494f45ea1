package jsl_tests_forge_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tests_pkg::*;
  import jsl_tests_mix_pkg::*;

  // ACK FORMAT, offsets in the transport header
  localparam int ACK_OFF_CUM = 25;
  localparam int ACK_OFF_CREDIT = 29;
  localparam int ACK_OFF_NACK = 32;
  localparam int ACK_OFF_ECN_PATH = 33;
  localparam int ACK_OFF_FLAGS = 34;
  localparam int ACK_OFF_SACK = 36;
  localparam int ACK_HDR_BYTES = 36;
  localparam int ACK_SACK_HDR_BYTES = 68;
  localparam int BASE_OFF_FLAGS = 2;
  localparam int BASE_OFF_PATH = 3;
  localparam int BASE_OFF_DQPN = 4;
  localparam int BASE_OFF_DGEN = 7;
  localparam int BASE_OFF_PSN = 8;
  localparam int ECHO_FLAG = 8'h04;
  localparam int CAUSE_LAST = 37;  // highest drop cause id
  localparam int US_CYCLES_RESET = 384;

  // SETUP
  localparam int FORGE_BUSY = 6;
  localparam int FORGE_MSGS = 20;  // per busy QP and direction
  localparam int FORGE_X_MSGS = 8;  // B to A on the QP whose window stays empty
  localparam int FORGE_BUDGET = 160;
  localparam int FORGE_PCT = 40;  // B frames to A that get a forged frame beside them
  localparam int FORGE_HOST_LAT = 4;
  localparam int FORGE_REORDER_US = 2;
  localparam int FORGE_CALM_TIMEOUT_US = 50;
  localparam int FORGE_LOSS_TIMEOUT_US = 20;
  localparam int FORGE_LOSS_PPM = 30000;
  localparam int FORGE_ECN_PPM = 20000;
  localparam int FORGE_STRIKE_LIMIT = 15;
  localparam int FORGE_LIMIT = 2_000_000;  // cycles for the traffic of one phase
  localparam int FORGE_NO_PEER = 4000;  // B QPN of the QPs that exist on A only
  localparam int PSN_HALF = 24'h80_0000;
  localparam int PSN_FAR = 24'h40_0000;

  // forged frame kinds, a plain ACK first
  typedef enum int {
    K_PLAIN,
    K_SACK,
    K_ECHO,
    K_GAP,
    K_RESOURCE,
    K_RNR,
    K_PROT,
    K_INVALID,
    K_REMOTE
  } kind_e;
  localparam int KINDS = 9;
  localparam int KIND_CODE[KINDS] = '{0, 0, 0, 1, 2, 3, 4, 5, 6};

  // targets of a forged frame
  typedef enum int {
    T_AHEAD,  // busy QP, cumulative PSN ahead of next (not plain)
    T_BEHIND,  // busy QP, cumulative PSN behind una
    T_EMPTY_IN,  // QP whose window is empty, cumulative PSN at una
    T_EMPTY_OUT,  // QP whose window is empty, cumulative PSN elsewhere
    T_OLD_GEN,
    T_STATE,  // QP in RESET, RTR, ERROR or NONE
    T_RANGE,  // dqpn at or beyond the QP count
    T_SRC  // source IP not the QP's peer
  } target_e;
  localparam int TARGETS = 8;

  function automatic int psn_add(int psn, int delta);
    return (psn + delta) & 24'hFF_FFFF;
  endfunction

  function automatic bit psn_after(int a, int b);
    int d = (a - b) & 24'hFF_FFFF;
    return d != 0 && d < PSN_HALF;
  endfunction

  // QP OF INSTANCE A ONLY
  task automatic lone_qp(jsl_tb_env env, int qpn, qp_state_e state, output jsl_tb_qp qp);
    jsl_tb_sw sw = env.sw[0];
    jsl_tb_cq cqs[2];
    bit [7:0] gen;
    qp = env.new_qp(0, qpn, FORGE_NO_PEER + qpn % 64, 24'h000400, 24'h000400);
    for (int i = 0; i < 2; i++) begin
      cqs[i] = env.new_cq(0);
      sw.cq_write(cqs[i]);
      sw.cq_list.push_back(cqs[i].index);
    end
    qp.send_cq = cqs[0].index;
    qp.recv_cq = cqs[1].index;
    qp.gen = 8'd0;
    sw.qp_args(qp, QPS_RESET);
    sw.command_ok(CMD_QP_CREATE, qpn, 13, gen);
    if (state != QPS_RESET) begin
      sw.qp_args(qp, QPS_RTR);
      sw.command_ok(CMD_QP_MODIFY, qpn, 13, gen);
    end
    if (state == QPS_ERROR) begin
      sw.qp_args(qp, QPS_RTS);
      sw.command_ok(CMD_QP_MODIFY, qpn, 13, gen);
      sw.qp_args(qp, QPS_ERROR);
      sw.command_ok(CMD_QP_MODIFY, qpn, 13, gen);
    end
    qp.gen = gen;
    sw.expect_state(qpn, state);
  endtask

  // INJECTOR
  // Adds forged ACK-class frames to A's receive stream, each in front of a frame of B, and keeps the effect the
  // specification gives each one. The headers below the transport header are copied from B's frame of the same
  // address family, so every forged frame passes the parser and reaches the check of its target.
  class ack_forger extends jsl_tb_hook;
    jsl_tb_env env;
    jsl_tb_qp busy[$];
    jsl_tb_qp empty_in;  // A sends nothing on it while frames are forged
    jsl_tb_qp empty_out;  // no traffic at all while frames are forged
    jsl_tb_qp stated[$];  // in RESET, RTR and ERROR
    int none_qpn;
    bit enable;
    int budget = FORGE_BUDGET;
    int pct = FORGE_PCT;
    jsl_tb_frame family[2];  // last B frame to A of each address family
    int next_seen[int];  // PSN after the highest A has sent, by QPN
    int last_seen[int];  // newest first send of A, by QPN
    target_e order[$];
    int kind_turn[TARGETS];
    bit out_plain;  // the last frame to empty_out was plain

    // effects owed
    int forged;
    int want_state;
    int want_range;
    int want_gen;
    int want_src;
    int window_exact;  // ACK_WINDOW counted once each
    int window_loose;  // plain ACKs behind una on busy QPs, counted once or merged into
    int refused_open;  // RESOURCE and RNR NACKs naming a PSN that may lie in [una, next)
    int echoes[longint];  // ECN echoes that reach the tracker, by QP and path
    int seen[TARGETS][KINDS];

    function new(jsl_tb_env env);
      this.env = env;
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 0 || f.opcode > OP_READ_RESP || f.flags[FLAG_RETX]) return;
      last_seen[f.dqpn] = f.psn;
      if (!next_seen.exists(f.dqpn) || !psn_after(next_seen[f.dqpn], f.psn)) next_seen[f.dqpn] = psn_add(f.psn, 1);
    endfunction

    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
      jsl_tb_frame bad;
      if (fabric.src_side != 1) return;
      family[f.ipv6] = f;
      if (!enable || forged >= budget || !chance(pct)) return;
      bad = forge_next();
      if (bad == null) return;
      fabric.dst.rx_q.push_back(bad);
      forged++;
    endfunction

    function target_e next_target();
      target_e t;
      if (order.size() == 0) begin
        for (int i = 0; i < TARGETS; i++) order.push_back(target_e'(i));
        order.shuffle();
      end
      t = order.pop_front();
      return t;
    endfunction

    // kinds each target may take, in turn from a random start
    function kind_e next_kind(target_e t);
      kind_e allowed[$];
      kind_e k;
      case (t)
        T_AHEAD: for (int i = 1; i < KINDS; i++) allowed.push_back(kind_e'(i));
        T_EMPTY_IN: allowed = '{K_PLAIN, K_SACK, K_ECHO, K_GAP, K_RESOURCE, K_RNR};
        T_EMPTY_OUT: begin
          for (int i = 0; i < KINDS; i++) if (!(out_plain && i == int'(K_PLAIN))) allowed.push_back(kind_e'(i));
        end
        T_BEHIND: for (int i = 0; i < KINDS; i++) allowed.push_back(kind_e'(i));
        // Whether an echo on a frame that the pipeline drops raises an event is left open, so these carry none.
        default: for (int i = 0; i < KINDS; i++) if (i != int'(K_ECHO)) allowed.push_back(kind_e'(i));
      endcase
      if (kind_turn[t] == 0) kind_turn[t] = 1 + rnd(KINDS);
      k = allowed[kind_turn[t] % allowed.size()];
      kind_turn[t]++;
      return k;
    endfunction

    function jsl_tb_frame forge_next();
      target_e t = next_target();
      kind_e k = next_kind(t);
      jsl_tb_qp qp;
      int dqpn;
      int sender;
      bit [7:0] dgen;
      int cum;
      int credit = psn_add(0, -(24'h1000 + int'(rnd(24'h10_0000))));
      int nack_psn;
      bit sack = (k == K_SACK);
      bit echo = (k == K_ECHO);
      bit ipv6;
      bit [255:0] bitmap;
      jsl_tb_frame bad;

      // a NACK may carry a SACK bitmap and an echo as well
      if (KIND_CODE[k] != 0) begin
        sack = chance(30);
        echo = chance(30) && t <= T_EMPTY_OUT;
      end
      for (int i = 0; i < 256; i++) bitmap[i] = chance(25);
      bitmap[0] = 1'b0;

      // TARGET
      case (t)
        T_AHEAD, T_BEHIND, T_SRC: qp = busy[rnd(busy.size())];
        T_EMPTY_IN: qp = empty_in;
        T_EMPTY_OUT: qp = empty_out;
        T_OLD_GEN: qp = chance(50) ? empty_in : busy[rnd(busy.size())];
        T_STATE: qp = (rnd(4) < 3) ? stated[rnd(stated.size())] : null;
        default: qp = null;
      endcase
      if (qp != null) begin
        dqpn = qp.qpn;
        sender = qp.rqpn;
        dgen = qp.gen;
        ipv6 = qp.peer[0];
      end else begin
        dqpn = (t == T_RANGE) ? QP_NUM_P + int'(rnd(32'h100_0000 - QP_NUM_P)) : none_qpn;
        sender = rnd(QP_NUM_P);
        dgen = 8'($urandom);
        ipv6 = chance(50);
      end
      if (family[ipv6] == null) ipv6 = !ipv6;
      if (family[ipv6] == null || (qp != null && family[qp.peer[0]] == null)) begin
        order.push_front(t);
        return null;
      end
      if (t == T_OLD_GEN) dgen = dgen - 8'(1 + rnd(255));

      // CUMULATIVE PSN
      // Ahead stays within half the PSN space and behind beyond it, so the intake sees both as such. A busy QP
      // has far fewer than 256 PSNs in flight, so 256 past the highest PSN seen on the wire is past next.
      begin
        int base = (qp != null) ? int'(qp.send_psn) : int'(rnd(32'h100_0000));
        int top = (qp != null && next_seen.exists(qp.qpn)) ? next_seen[qp.qpn] : base;
        bit far = chance(50);
        bit ahead = (t == T_AHEAD) || (t != T_BEHIND && chance(50));
        if (ahead) cum = psn_add(top, far ? 24'h1000 + int'(rnd(PSN_FAR)) : 256 + int'(rnd(256)));
        else cum = psn_add(base, far ? -(24'h1000 + int'(rnd(PSN_FAR))) : -(1 + int'(rnd(64))));
        if (t == T_EMPTY_IN) cum = base;
      end

      // REFUSED PSN
      nack_psn = cum;
      if ((k == K_RESOURCE || k == K_RNR || KIND_CODE[k] >= 4) && t == T_BEHIND && last_seen.exists(qp.qpn) &&
          chance(50)) begin
        nack_psn = last_seen[qp.qpn];
        if (k == K_RESOURCE || k == K_RNR) refused_open++;
      end
      if (t == T_EMPTY_IN) credit = 0;

      bad = build(family[ipv6], dqpn, sender, dgen, rnd(16), KIND_CODE[k], sack, echo, cum, credit, nack_psn, bitmap);
      if (t == T_SRC) begin
        int at = bad.ipv6 ? bad.l3 + 23 : bad.l3 + 15;
        bad.data[at] ^= 8'h5A;
        bad.fix_ip4_csum();
      end

      // EFFECT
      seen[t][k]++;
      case (t)
        T_OLD_GEN: want_gen++;
        T_STATE: want_state++;
        T_RANGE: want_range++;
        T_SRC: want_src++;
        T_EMPTY_IN: ;
        default: begin
          if (t == T_BEHIND && !sack && !echo && KIND_CODE[k] == 0) window_loose++;
          else window_exact++;
        end
      endcase
      if (echo) begin
        longint key = path_key(dqpn, int'(bad.data[bad.th+ACK_OFF_ECN_PATH]));
        echoes[key] = echoes.exists(key) ? echoes[key] + 1 : 1;
      end
      if (t == T_EMPTY_OUT) out_plain = !sack && !echo && KIND_CODE[k] == 0;
      return bad;
    endfunction

    // an ACK from B's QP sender to A's QP dqpn on the given path, under the outer headers of the template
    function jsl_tb_frame build(jsl_tb_frame tpl, int dqpn, int sender, bit [7:0] dgen, int path, int code, bit sack,
                                bit echo, int cum, int credit, int nack_psn, bit [255:0] bitmap);
      jsl_tb_frame r = new();
      int th = tpl.th;
      int hdr = sack ? ACK_SACK_HDR_BYTES : ACK_HDR_BYTES;
      int len = th + hdr + 4;
      r.data = new[len];
      for (int i = 0; i < th; i++) r.data[i] = tpl.data[i];
      for (int i = th; i < len; i++) r.data[i] = 8'd0;

      // IP AND UDP, ECT(0) whatever the template was marked
      if (tpl.ipv6) begin
        r.data[tpl.l3+1] = (r.data[tpl.l3+1] & 8'hCF) | 8'h20;
        r.put16(tpl.l3 + 4, len - tpl.l4);
      end else begin
        r.data[tpl.l3+1] = 8'h02;
        r.put16(tpl.l3 + 2, len - tpl.l3);
      end
      r.put16(tpl.l4, {2'b11, 9'(sender) ^ {6'b0, 3'(sender >> 9)}, 5'(path)});
      r.put16(tpl.l4 + 4, len - tpl.l4);
      r.put16(tpl.l4 + 6, 0);

      // TRANSPORT HEADER
      r.data[th] = 8'(TH_VERSION);
      r.data[th+1] = 8'(OP_ACK);
      r.data[th+BASE_OFF_FLAGS] = echo ? 8'(ECHO_FLAG) : 8'd0;
      r.data[th+BASE_OFF_PATH] = 8'(path);
      r.data[th+BASE_OFF_DGEN] = dgen;
      for (int i = 0; i < 3; i++) begin
        r.data[th+BASE_OFF_DQPN+i] = 8'(dqpn >> (16 - 8 * i));
        r.data[th+BASE_OFF_PSN+i] = 8'(nack_psn >> (16 - 8 * i));
        r.data[th+ACK_OFF_CUM+i] = 8'(cum >> (16 - 8 * i));
        r.data[th+ACK_OFF_CREDIT+i] = 8'(credit >> (16 - 8 * i));
      end
      r.data[th+ACK_OFF_NACK] = 8'(code);
      r.data[th+ACK_OFF_ECN_PATH] = echo ? 8'(rnd(16)) : 8'd0;
      r.data[th+ACK_OFF_FLAGS] = sack ? 8'd1 : 8'd0;
      if (sack) for (int i = 0; i < 256; i++) r.data[th+ACK_OFF_SACK+i/8][i%8] = bitmap[i];

      r.src_side = 1;
      void'(r.parse());
      r.fix_ip4_csum();
      r.fix_crc();
      return r;
    endfunction

    function void report(string who);
      string text = "";
      for (int t = 0; t < TARGETS; t++) begin
        target_e target = target_e'(t);
        int n = 0;
        for (int k = 0; k < KINDS; k++) n += seen[t][k];
        text = {text, $sformatf(" %s %0d", target.name(), n)};
        if (n == 0) tb_fail(who, $sformatf("no frame was forged for target %s", target.name()));
      end
      $display("%s: %0d frames forged:%s", who, forged, text);
      for (int k = 0; k < KINDS; k++) begin
        kind_e kind = kind_e'(k);
        int n = 0;
        for (int t = 0; t < TARGETS; t++) n += seen[t][k];
        if (n == 0) tb_fail(who, $sformatf("no frame of kind %s was forged", kind.name()));
      end
    endfunction
  endclass

  // CHECKS
  function automatic int in_range(string who, string what, int seen, int lo, int hi, string why);
    if (seen >= lo && seen <= hi) return 0;
    if (lo == hi) $display("%s: %s moved by %0d, expected %0d (%s)", who, what, seen, lo, why);
    else $display("%s: %s moved by %0d, expected %0d to %0d (%s)", who, what, seen, lo, hi, why);
    return 1;
  endfunction

  function automatic int check_forge(jsl_tb_env env, mix_tally tally, ack_forger forger, mix_counts_t c[2],
                                     bit calm, string who);
    int findings = 0;
    for (int s = 0; s < 2; s++) begin
      string side = side_name(s);
      int no_buf = c[s].moves[DROP_NO_BUF];
      int drops = 0;
      int forged_drops = 0;
      longint unsigned distinct = tally.copies[s].size();
      longint unsigned queued = longint'(c[s].moves[CNT_RETX_NACK]) + longint'(c[s].moves[CNT_RETX_TIMEOUT]);
      int window_lo = int'(tally.stale_marked[s]);
      int window_hi = int'(tally.stale[s]);
      int refused = int'(tally.refusals_in[s]);
      string list = "";
      if (s == 0) begin
        forged_drops = forger.want_state + forger.want_range + forger.want_gen + forger.want_src;
        window_lo += forger.window_exact;
        window_hi += forger.window_exact + forger.window_loose;
        refused += forger.refused_open;
      end
      for (int id = 1; id <= CAUSE_LAST; id++) begin
        drop_e cause = drop_e'(id);
        if (id == int'(DROP_ACK_WINDOW) || c[s].moves[id] == 0) continue;
        drops += c[s].moves[id];
        list = {list, $sformatf(" %0d %s=%0d", id, cause.name(), c[s].moves[id])};
      end
      $display("%s: %s accepted %0d data PSNs from %0d copies, ACK_WINDOW %0d (%0d to %0d), drops:%s", who, side,
               distinct, tally.delivered[s], c[s].moves[DROP_ACK_WINDOW], window_lo, window_hi,
               list == "" ? " none" : list);
      $display("%s: %s RETX_NACK %0d RETX_TIMEOUT %0d TIMEOUTS %0d ACK_REQ %0d, rate events ECN %0d LOSS %0d %s %0d",
               who, side, c[s].moves[CNT_RETX_NACK], c[s].moves[CNT_RETX_TIMEOUT], c[s].moves[CNT_TIMEOUTS],
               c[s].moves[CNT_ACK_REQ], c[s].rate_events[RATE_ECN], c[s].rate_events[RATE_LOSS], "TIMEOUT",
               c[s].rate_events[RATE_TIMEOUT]);

      // Each forged frame that fails a pipeline check counts under that cause alone. A frame dropped for want of
      // receive buffer room is counted under NO_BUF instead, so NO_BUF lowers every exact count by up to itself.
      if (s == 0) begin
        findings += in_range(who, "A's QP_STATE", c[s].moves[DROP_QP_STATE], forger.want_state - no_buf,
                           forger.want_state, "ACKs to QPs in RESET, RTR, ERROR and NONE");
        findings += in_range(who, "A's QPN_RANGE", c[s].moves[DROP_QPN_RANGE], forger.want_range - no_buf,
                           forger.want_range, "ACKs to QPNs at or beyond the QP count");
        findings += in_range(who, "A's GEN", c[s].moves[DROP_GEN], forger.want_gen - no_buf, forger.want_gen,
                           "ACKs with an old generation");
        findings += in_range(who, "A's SRC", c[s].moves[DROP_SRC], forger.want_src - no_buf, forger.want_src,
                           "ACKs from a source IP other than the QP's peer");
      end

      // Every data copy but the one accepted is dropped under one cause, forged frames aside.
      findings += in_range(who, $sformatf("%s's drops other than ACK_WINDOW and the forged causes", side),
                         drops - forged_drops, int'(tally.delivered[s] - distinct), int'(tally.delivered[s] - distinct)
                         + no_buf, "one per data copy after the first, NO_BUF on top");

      // Forged ACKs outside [una, next] with a NACK, a SACK bitmap or an echo take an intake entry of their own
      // and count once each. A forged plain ACK behind una counts once, or not at all when a later plain ACK of
      // its QP merges into it. B's own late ACKs count between the marked ones and all of them (Tracker event
      // rate). Forged ACKs at una on a QP with an empty window pass the check.
      if (no_buf == 0)
        findings += in_range(who, $sformatf("%s's ACK_WINDOW", side), c[s].moves[DROP_ACK_WINDOW], window_lo,
                           window_hi, "forged ACKs outside the window and late ACKs of the peer");

      // one ECN event for every echo that reaches the tracker, forged ones included
      begin
        int arrived = 0;
        int keys[longint];
        foreach (tally.echoes_in[s][k]) keys[k] = tally.echoes_in[s][k];
        if (s == 0) foreach (forger.echoes[k]) keys[k] = (keys.exists(k) ? keys[k] : 0) + forger.echoes[k];
        foreach (keys[k]) begin
          int got = env.rate.count(s, RATE_ECN, int'(k >> 8), int'(k & 8'hFF));
          arrived += keys[k];
          if (no_buf == 0 && got != keys[k]) begin
            $display("%s: %s raised %0d ECN events for QP %0d path %0d, %0d echoes reached it", who, side, got,
                     k >> 8, k & 8'hFF, keys[k]);
            findings++;
          end
        end
        findings += in_range(who, $sformatf("%s's ECN events", side), c[s].rate_events[RATE_ECN], arrived - no_buf,
                           arrived, "echoes of the peer and forged echoes that reach the tracker");
      end
      findings += in_range(who, $sformatf("%s's RATE_DROP", side), c[s].moves[CNT_RATE_DROP], 0, 0,
                         "rate_ready held high");
      findings += in_range(who, $sformatf("%s's QP_ERRORS", side), c[s].moves[CNT_QP_ERRORS], 0, 0,
                         "no forged frame moves a QP");
      if (tally.other_nacks_in[s] != 0) begin
        $display("%s: %0d fatal NACKs of the peer reached %s", who, tally.other_nacks_in[s], side);
        findings++;
      end

      if (calm) begin
        // without loss nothing is resent, nothing times out and nothing arrives twice
        findings += in_range(who, $sformatf("%s's RETX_NACK", side), c[s].moves[CNT_RETX_NACK], 0, 0, "no loss");
        findings += in_range(who, $sformatf("%s's RETX_TIMEOUT", side), c[s].moves[CNT_RETX_TIMEOUT], 0, 0, "no loss");
        findings += in_range(who, $sformatf("%s's TIMEOUTS", side), c[s].moves[CNT_TIMEOUTS], 0, 0, "no loss");
        findings += in_range(who, $sformatf("%s's ACK_REQ", side), c[s].moves[CNT_ACK_REQ], 0, 0, "no loss");
        findings += in_range(who, $sformatf("%s's LOSS events", side), c[s].rate_events[RATE_LOSS], 0, 0, "no loss");
        findings += in_range(who, $sformatf("%s's TIMEOUT events", side), c[s].rate_events[RATE_TIMEOUT], 0, 0,
                           "no loss");
        findings += in_range(who, $sformatf("resends leaving %s", side), int'(tally.resends_out[s]), 0, 0, "no loss");
        findings += in_range(who, $sformatf("copies delivered twice to %s", side), int'(tally.delivered[s] - distinct),
                           0, 0, "no loss");
      end else begin
        if (queued < tally.resends_out[s]) begin
          $display("%s: %s queued %0d resends, %0d left it flagged", who, side, queued, tally.resends_out[s]);
          findings++;
        end
        findings += in_range(who, $sformatf("%s's ACK_REQ", side), c[s].moves[CNT_ACK_REQ], int'(tally.ack_reqs_out[s]),
                           int'(tally.ack_reqs_out[s]), "ACK_REQ frames that left it");
        findings += in_range(who, $sformatf("%s's TIMEOUTS", side), c[s].moves[CNT_TIMEOUTS],
                           c[s].rate_events[RATE_TIMEOUT] + c[s].moves[CNT_ACK_REQ],
                           c[s].rate_events[RATE_TIMEOUT] + c[s].moves[CNT_ACK_REQ], "one per TIMEOUT event or ACK_REQ");
        // only a GAP NACK of the peer declares a loss, forged ones never resend
        findings += in_range(who, $sformatf("%s's LOSS events", side), c[s].rate_events[RATE_LOSS], 0,
                           int'(tally.gap_nacks_in[s]), "GAP NACKs of the peer");
        // RETX_NACK is one per LOSS event and one per refused PSN resent at an expiry. A remembered PSN is resent
        // again at a later expiry only when its resend or the ACK of it was lost, so every lost frame adds one.
        findings += in_range(who, $sformatf("%s's RETX_NACK", side), c[s].moves[CNT_RETX_NACK],
                           c[s].rate_events[RATE_LOSS], c[s].rate_events[RATE_LOSS] + refused +
                           int'(env.fabric[0].lost + env.fabric[1].lost), "LOSS events and refused PSNs");
      end
    end
    return findings;
  endfunction

  // QPs keep their states
  task automatic check_states(jsl_tb_env env, ack_forger forger, string who, inout int findings);
    int state;
    bit [7:0] gen;
    jsl_tb_qp live[$] = forger.busy;
    live.push_back(forger.empty_in);
    live.push_back(forger.empty_out);
    foreach (live[i]) begin
      for (int s = 0; s < 2; s++) begin
        env.sw[s].qp_query(live[i].qpn, state, gen);
        if (state != int'(QPS_RTS)) begin
          $display("%s: QP %0d of %s in state %0d, expected RTS", who, live[i].qpn, side_name(s), state);
          findings++;
        end
      end
    end
    foreach (forger.stated[i]) begin
      qp_state_e want = (i == 0) ? QPS_RESET : (i == 1) ? QPS_RTR : QPS_ERROR;
      env.sw[0].qp_query(forger.stated[i].qpn, state, gen);
      if (state != int'(want) || gen != forger.stated[i].gen) begin
        $display("%s: QP %0d of A in state %0d generation %0d, expected %s generation %0d", who,
                 forger.stated[i].qpn, state, gen, want.name(), forger.stated[i].gen);
        findings++;
      end
    end
    env.sw[0].qp_query(forger.none_qpn, state, gen);
    if (state != int'(QPS_NONE)) begin
      $display("%s: QP %0d of A in state %0d, expected NONE", who, forger.none_qpn, state);
      findings++;
    end
  endtask

  // MESSAGES
  // one-packet and multi-packet Writes, Writes with immediate, Sends and Reads
  task automatic post_forge(jsl_tb_env env, int side, jsl_tb_qp qps[$], int per_qp, ref int kinds[string]);
    jsl_tb_msg m;
    opcode_e op;
    int len;
    string name;
    for (int n = 0; n < per_qp; n++) begin
      foreach (qps[i]) begin
        int pick = rnd(100);
        if (pick < 30) begin
          op = OP_WRITE;
          len = 1 + rnd(256);
          name = "WRITE";
        end else if (pick < 45) begin
          op = OP_WRITE;
          len = 4097 + rnd(8192);
          name = "long WRITE";
        end else if (pick < 55) begin
          op = OP_WRITE_IMM;
          len = 1 + rnd(256);
          name = "WRITE_IMM";
        end else if (pick < 75) begin
          op = OP_SEND;
          len = 1 + rnd(256);
          name = "SEND";
        end else if (pick < 80) begin
          op = OP_SEND;
          len = 4097 + rnd(4096);
          name = "long SEND";
        end else begin
          op = OP_READ_REQ;
          len = 1 + rnd(8192);
          name = "READ";
        end
        env.post(m, side, qps[i].qpn, op, len, rnd(AXI_SW), rnd(AXI_SW), 0);
        kinds[name] = kinds.exists(name) ? kinds[name] + 1 : 1;
      end
    end
  endtask

  task automatic wait_phase(jsl_tb_env env, mix_loss_watch watch, mix_tally tally, string who);
    longint unsigned deadline = tb_cycle + FORGE_LIMIT;
    while (env.model.pending_cqes > 0 || env.model.unplaced() > 0) begin
      if (tb_cycle >= deadline) begin
        env.model.report_open(16);
        env.dump_counters();
        tb_fail(who, $sformatf("%0d CQEs and %0d placements still open", env.model.pending_cqes,
                               env.model.unplaced()));
      end
      env.cycles(64);
      watch.collect(tally);
    end
  endtask

  // TEST
  // Six busy QP pairs carry Writes, Sends and Reads both ways, a seventh carries Writes from B only, so A's
  // window of it stays empty, and an eighth is idle. Beside B's frames into A, forged ACKs, NACKs of every code,
  // SACK bitmaps and echoes go to those QPs, to QPs of A in other states, to QPNs beyond the table, with old
  // generations and from a foreign source. Plain ACKs ahead of next on busy QPs are left to forge_ack_busy,
  // whose peer keeps them clear of the PSNs that A may have sent. Then the two quiet pairs carry traffic both
  // ways without forgery.
  task automatic test_forge(jsl_tb_env env, bit calm);
    string who = calm ? "forge_ack_calm" : "forge_ack_loss";
    int timeout_us = calm ? FORGE_CALM_TIMEOUT_US : FORGE_LOSS_TIMEOUT_US;
    ack_forger forger = new(env);
    mix_tally tally = new();
    mix_loss_watch watch = new();
    jsl_tb_qp all[$];
    jsl_tb_qp quiet[$];
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    int kinds[string];
    int events_from[2];
    mix_counts_t c[2];
    int findings = 0;
    string text = "";
    longint unsigned t0;

    // FABRIC
    env.cfg.host_lat = FORGE_HOST_LAT;
    env.cfg.host_jitter = FORGE_HOST_LAT;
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
      env.fabric[s].hooks.push_back(forger);
      // forged echoes strike paths as real ones do
      env.sw[s].apb.write(jsl_tests_path_pkg::R_STRIKE_LIMIT, FORGE_STRIKE_LIMIT);
    end

    // QUEUE PAIRS
    // even pairs use peer 0 (IPv4), odd ones peer 1 (IPv6 with a tag)
    for (int i = 0; i < FORGE_BUSY + 2; i++) begin
      a = new_pair(env, qpn_of(i), 24'h000C00 + 24'($urandom), 24'h000C00 + 24'($urandom), timeout_us,
                   FORGE_REORDER_US, b);
      a.peer = i % 2;
      b.peer = i % 2;
      env.connect(a, b);
      all.push_back(a);
      if (i < FORGE_BUSY) forger.busy.push_back(a);
    end
    forger.empty_in = all[FORGE_BUSY];
    forger.empty_out = all[FORGE_BUSY+1];
    lone_qp(env, qpn_of(FORGE_BUSY + 2), QPS_RESET, a);
    forger.stated.push_back(a);
    lone_qp(env, qpn_of(FORGE_BUSY + 3), QPS_RTR, a);
    forger.stated.push_back(a);
    lone_qp(env, qpn_of(FORGE_BUSY + 4), QPS_ERROR, a);
    forger.stated.push_back(a);
    forger.none_qpn = qpn_of(FORGE_BUSY + 5);

    // TRAFFIC WITH FORGED FRAMES
    if (!calm) begin
      env.cfg.loss_ppm = FORGE_LOSS_PPM;
      env.cfg.loss_data_only = 0;
      env.cfg.ecn_ppm = FORGE_ECN_PPM;
    end
    tally.clear();
    for (int s = 0; s < 2; s++) begin
      env.sw[s].snapshot_counters();
      events_from[s] = env.rate.events[s].size();
    end
    fork
      post_forge(env, 0, forger.busy, FORGE_MSGS, kinds);
      post_forge(env, 1, forger.busy, FORGE_MSGS, kinds);
    join
    for (int n = 0; n < FORGE_X_MSGS; n++)
      env.post(m, 1, forger.empty_in.qpn, (n % 2) ? OP_WRITE : OP_SEND, (n % 4 == 3) ? 5000 + rnd(4000) : 1 + rnd(256),
               rnd(AXI_SW), rnd(AXI_SW), 0);
    foreach (kinds[k]) text = {text, $sformatf(" %s %0d", k, kinds[k])};
    $display("%s: %0d messages per busy QP each way on %0d QPs:%s", who, FORGE_MSGS, FORGE_BUSY, text);
    forger.enable = 1;
    t0 = tb_cycle;
    fork
      foreach (forger.busy[i]) env.ring(0, forger.busy[i].qpn);
      foreach (forger.busy[i]) env.ring(1, forger.busy[i].qpn);
      env.ring(1, forger.empty_in.qpn);
    join
    wait_phase(env, watch, tally, who);
    forger.enable = 0;
    $display("%s: traffic done in %0d cycles", who, tb_cycle - t0);

    // A timeout or a resend owed by a forged frame shows within one initial timeout of the last event.
    drain(env, timeout_us * US_CYCLES_RESET + 2000);
    watch.collect(tally);
    for (int s = 0; s < 2; s++) counters_since(env, s, events_from[s], c[s]);
    forger.report(who);
    $display("%s: owed A: QP_STATE %0d QPN_RANGE %0d GEN %0d SRC %0d, ACK_WINDOW %0d exact and %0d %s, %0d %s", who,
             forger.want_state, forger.want_range, forger.want_gen, forger.want_src, forger.window_exact,
             forger.window_loose, "at most", forger.refused_open, "refusals that may name a PSN in the window");
    if (!calm) begin
      $display("%s: %0d and %0d frames lost, %0d and %0d marked CE", who, env.fabric[0].lost, env.fabric[1].lost,
               env.fabric[0].marked, env.fabric[1].marked);
      if (env.fabric[0].data_lost == 0 || env.fabric[1].lost == env.fabric[1].data_lost)
        tb_fail(who, "the fabric lost no data packet or no ACK");
    end
    findings += check_forge(env, tally, forger, c, calm, who);
    check_states(env, forger, who, findings);

    // THE QUIET PAIRS AFTERWARDS
    // A mistaken SACK mark from a forged bitmap would leave a lost PSN unresent, and a forged credit would
    // let A open messages the peer refuses.
    quiet.push_back(forger.empty_in);
    quiet.push_back(forger.empty_out);
    kinds.delete();
    fork
      post_forge(env, 0, quiet, FORGE_X_MSGS, kinds);
      post_forge(env, 1, quiet, FORGE_X_MSGS, kinds);
    join
    foreach (quiet[i]) begin
      env.ring(0, quiet[i].qpn);
      env.ring(1, quiet[i].qpn);
    end
    wait_phase(env, watch, tally, who);
    drain(env, 1000);
    check_states(env, forger, who, findings);

    if (findings != 0) begin
      env.dump_counters();
      tb_fail(who, $sformatf("%0d findings, listed above", findings));
    end
    env.finish();
  endtask

  // FORGED PLAIN ACKS ON BUSY QPS
  localparam int BUSY_QPS = 16;  // the reach table holds them all, so the peer's ACKs can merge
  localparam int BUSY_MSGS = 40;
  localparam int BUSY_PCT = 40;  // real ACKs that get a forged one beside them
  localparam int BUSY_DELAY = 128;  // cycles from a first send to its ACK, so A waits on credit
  localparam int BUSY_FAR = 1 << 20;
  localparam int BUSY_BEHIND_MAX = 64;  // far inside the reach of 256
  localparam int BUSY_CREDIT_NEAR = 2;
  localparam int BUSY_CREDIT_FAR = 1 << 20;

  typedef enum int {
    B_NEAR,  // at most 8 past the highest next the sender's credit allows
    B_FAR,  // 2^20 past the real cumulative PSN
    B_BEHIND  // behind una, in reach, with a newer credit
  } busy_kind_e;
  localparam int BUSY_KINDS = 3;

  // Stands in for A's peer as immediate_peer does, but answers every first send BUSY_DELAY cycles later, so
  // A keeps eight messages open and waits on credit. A forged credit taken by A then shows as a message
  // started beyond the credit the peer has sent. Beside a real ACK, a forged plain ACK of the same QP and
  // generation goes in the frame before or after it, never beside two real ACKs in a row, so no two forged
  // ACKs of a QP meet in the ACK queue.
  class busy_peer extends jsl_tests_port_pkg::immediate_peer;
    int credit_out[int];  // newest real credit that has left the peer
    bit forged_prev[int];
    jsl_tb_frame out[$];
    longint unsigned due[$];
    int out_qpn[$];
    int out_credit[$];  // -1 for a forged ACK
    int turn;
    int credit_reach;  // most messages started past the credit, 7 when A waits on it
    int made[BUSY_KINDS][2];  // by kind and order, after the real ACK first
    int window_exact;
    int window_loose;

    function new(jsl_tb_env env, int per_qp);
      super.new(env, 1, per_qp);
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (sending) return;
      if (fabric.src_side == 0 && f.opcode <= OP_READ_RESP && !f.flags[FLAG_RETX]) begin
        f.drop = 1;
        answer_first(f);
      end else begin
        super.on_frame(fabric, f);
      end
    endfunction

    function void queue_ack(jsl_tb_frame f, jsl_tb_qp qp_a, int cum, int credit_value, bit real_ack);
      jsl_tb_frame ack = build(f, qp_a, cum, credit_value);
      check_format(ack, qp_a, cum, credit_value);
      out.push_back(ack);
      due.push_back(tb_cycle + BUSY_DELAY);
      out_qpn.push_back(qp_a.qpn);
      out_credit.push_back(real_ack ? credit_value : -1);
    endfunction

    // sends the ACKs that are due, called once a cycle
    function void send_due();
      while (due.size() > 0 && due[0] <= tb_cycle) begin
        int qpn = out_qpn.pop_front();
        int credit_value = out_credit.pop_front();
        void'(due.pop_front());
        if (credit_value >= 0) credit_out[qpn] = credit_value;
        sending = 1;
        env.fabric[1].accept(out.pop_front());
        sending = 0;
      end
    endfunction

    function void answer_first(jsl_tb_frame f);
      jsl_tb_qp qp_a = env.model.sender_of(0, f.dqpn);
      int qpn;
      int ahead;
      if (qp_a == null) tb_fail("busy peer", $sformatf("A sent to QPN %0d, which no QP of A sends to", f.dqpn));
      qpn = qp_a.qpn;
      if (!next_psn.exists(qpn)) begin
        next_psn[qpn] = int'(qp_a.send_psn);
        credit[qpn] = f.msn;
        credit_out[qpn] = f.msn;
        sends[qpn] = 0;
        forged_prev[qpn] = 0;
      end

      // A may start message m while m < credit + 8
      if (f.psn != next_psn[qpn])
        fault($sformatf("QP %0d sent PSN 0x%06x first, expected 0x%06x", qpn, f.psn, next_psn[qpn]));
      ahead = psn_add(f.msn, -credit_out[qpn]);
      if (ahead >= 8) fault($sformatf("QP %0d started MSN %0d, the peer's credit is %0d", qpn, f.msn, credit_out[qpn]));
      else if (ahead > credit_reach) credit_reach = ahead;
      next_psn[qpn] = psn_add(f.psn, 1);
      credit[qpn] = psn_add(f.msn, 1);
      sent_t[qpn][f.msn] = tb_cycle;
      sends[qpn]++;
      acks++;

      if (forged_prev[qpn] || !chance(BUSY_PCT)) begin
        forged_prev[qpn] = 0;
        queue_ack(f, qp_a, next_psn[qpn], credit[qpn], 1);
      end else begin
        busy_kind_e kind = busy_kind_e'(turn % BUSY_KINDS);
        bit after = (turn / BUSY_KINDS) % 2;
        int cum;
        int cr_forged = credit[qpn];
        turn++;
        forged++;
        forged_prev[qpn] = 1;
        made[kind][after]++;
        case (kind)
          // A's next cannot pass the PSN of message credit + 8 while the tracker takes this ACK
          B_NEAR: cum = psn_add(next_psn[qpn], 9 + int'(rnd(8)));
          B_FAR: cum = psn_add(next_psn[qpn], BUSY_FAR);
          default: begin
            // Two behind the real ACK is behind the una of the real ACK before it.
            cum = psn_add(next_psn[qpn], -(2 + int'(rnd(BUSY_BEHIND_MAX - 1))));
            cr_forged = psn_add(credit[qpn], chance(50) ? 1 + int'(rnd(BUSY_CREDIT_NEAR)) :
                                BUSY_CREDIT_FAR + int'(rnd(256)));
          end
        endcase

        // A forged ACK behind una queued after its real ACK can still be open when the next real ACK of the
        // QP arrives, which merges into it if its credit, one more, reaches the forged one. That forged ACK
        // may then go uncounted. Every other forged ACK counts once.
        if (kind == B_BEHIND && after && sends[qpn] < per_qp && !psn_after(cr_forged, psn_add(credit[qpn], 1)))
          window_loose++;
        else window_exact++;
        if (!after) queue_ack(f, qp_a, cum, cr_forged, 0);
        queue_ack(f, qp_a, next_psn[qpn], credit[qpn], 1);
        if (after) queue_ack(f, qp_a, cum, cr_forged, 0);
      end
    endfunction
  endclass

  // Ten QPs of back-to-back one-beat Writes against busy_peer, with forged plain ACKs ahead of next, near and
  // far, and behind una with a newer credit. Every real ACK must act as it would alone: every Write completes,
  // nothing is resent, no timer expires, no ACK_REQ, A never starts a message beyond the real credit, and
  // ACK_WINDOW counts the forged ACKs within the bound of busy_peer.
  task automatic test_forge_ack_busy(jsl_tb_env env);
    string who = "forge_ack_busy";
    jsl_tests_port_pkg::send_times hook = new();
    busy_peer peer = new(env, BUSY_MSGS);
    jsl_tb_qp qps[$];
    int total = BUSY_QPS * BUSY_MSGS;
    string faults[$];
    string text = "";
    longint unsigned deadline;
    int moves;
    int sends_ok = 0;
    int short_qps = 0;
    int window_lo;
    int window_hi;

    jsl_tests_port_pkg::rate_config(env);
    start(env);
    env.fabric[0].hooks.push_back(hook);
    env.fabric[0].hooks.push_back(peer);
    env.fabric[1].hooks.push_back(peer);
    jsl_tests_port_pkg::connect_spread(env, BUSY_QPS, qps);
    env.sw[0].snapshot_counters();
    jsl_tests_port_pkg::pack_writes(env, qps, BUSY_MSGS, PREDICT_NONE);

    // A timeout or ACK_REQ owed by a forged ACK shows within one initial timeout.
    deadline = tb_cycle + jsl_tests_port_pkg::LOAD_LIMIT;
    while (env.model.pending_cqes > 0 && tb_cycle < deadline) begin
      env.cycles(1);
      peer.send_due();
    end
    repeat (jsl_tests_port_pkg::LOAD_TIMEOUT_US * US_CYCLES_RESET + 2000) begin
      env.cycles(1);
      peer.send_due();
    end

    for (int k = 0; k < BUSY_KINDS; k++) begin
      busy_kind_e kind = busy_kind_e'(k);
      text = {text, $sformatf(" %s %0d before %0d after", kind.name(), peer.made[k][0], peer.made[k][1])};
      for (int o = 0; o < 2; o++)
        if (peer.made[k][o] == 0)
          faults.push_back($sformatf("no %s ACK forged %s the real one", kind.name(), o ? "after" : "before"));
    end
    $display("%s: %0d one-beat Writes on %0d QPs, %0d first sends, %0d ACKs, %0d forged:%s", who, total, BUSY_QPS,
             hook.t.size(), peer.acks, peer.forged, text);
    if (hook.t.size() > 0)
      $display("%s: first sends from cycle %0d to %0d, A started messages up to %0d past the peer's credit", who,
               hook.t[0], hook.t[hook.t.size()-1], peer.credit_reach);
    if (peer.credit_reach != 7)
      faults.push_back($sformatf("A started messages at most %0d past the credit, so the credit never held it back",
                                 peer.credit_reach));

    // COUNTERS OF A
    window_lo = peer.window_exact;
    window_hi = peer.window_exact + peer.window_loose;
    for (int id = 1; id <= CAUSE_LAST; id++) begin
      env.sw[0].counter_moves(id, moves);
      if (id == int'(DROP_ACK_WINDOW)) begin
        $display("%s: ACK_WINDOW counted %0d, expected %0d to %0d (%0d forged behind una that may be merged into)",
                 who, moves, window_lo, window_hi, peer.window_loose);
        if (moves < window_lo || moves > window_hi)
          faults.push_back($sformatf("ACK_WINDOW counted %0d, expected %0d to %0d", moves, window_lo, window_hi));
      end else if (moves != 0) begin
        drop_e cause = drop_e'(id);
        faults.push_back($sformatf("%s counted %0d, expected 0", cause.name(), moves));
      end
    end
    foreach (jsl_tests_port_pkg::LOAD_QUIET[i]) begin
      env.sw[0].counter_moves(jsl_tests_port_pkg::LOAD_QUIET[i], moves);
      if (moves != 0)
        faults.push_back($sformatf("%s counted %0d, expected 0", jsl_tests_port_pkg::LOAD_QUIET_NAMES[i], moves));
    end
    env.sw[0].counter_moves(jsl_tests_port_pkg::TX_PKTS_ID, moves);
    if (moves != total) faults.push_back($sformatf("TX_PKTS counted %0d, expected %0d", moves, total));

    // TRAFFIC AND COMPLETIONS
    if (env.fabric[0].data_retx != 0)
      faults.push_back($sformatf("%0d packets with the retransmission flag, expected none", env.fabric[0].data_retx));
    if (peer.answers != 0) faults.push_back($sformatf("%0d resends or ACK_REQ answered, expected none", peer.answers));
    if (hook.t.size() != total) faults.push_back($sformatf("%0d first sends, expected %0d", hook.t.size(), total));
    foreach (peer.faults[i]) faults.push_back({"peer: ", peer.faults[i]});
    foreach (env.model.msgs[i]) begin
      jsl_tb_msg m = env.model.msgs[i];
      if (m.side == 0 && m.send_cqe_seen && m.cqe_status[0] == ST_OK) sends_ok++;
    end
    if (sends_ok != total) faults.push_back($sformatf("%0d send CQEs with status OK, expected %0d", sends_ok, total));
    foreach (qps[i]) begin
      int qpn = qps[i].qpn;
      int last_psn = psn_add(int'(qps[i].send_psn), BUSY_MSGS);
      if (!peer.credit.exists(qpn) || peer.credit[qpn] != qps[i].next_msn || peer.next_psn[qpn] != last_psn) short_qps++;
    end
    if (short_qps != 0)
      faults.push_back($sformatf("%0d QPs short of their last PSN or message at the peer, expected none", short_qps));

    foreach (faults[i]) $display("%s: %s", who, faults[i]);
    if (faults.size() != 0) begin
      env.dump_counters();
      tb_fail(who, $sformatf("%0d findings, first: %s", faults.size(), faults[0]));
    end
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "forge_ack_calm": test_forge(env, 1);
      "forge_ack_loss": test_forge(env, 0);
      "forge_ack_busy": test_forge_ack_busy(env);
      default: found = 0;
    endcase
  endtask

endpackage
