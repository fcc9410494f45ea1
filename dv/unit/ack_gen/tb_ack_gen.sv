// Unit testbench of the ACK and NACK generator.
module tb_ack_gen;
  import jsl_pkg::*;

  localparam int QPS = 16;
  localparam int NQP = 6;
  localparam int ACK_COUNT = 4;
  localparam int ACK_DELAY = 100;
  localparam int US = 10;  // cycles per tick
  localparam int WATCHDOG = 200000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  cfg_t cfg;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  // INTERFACES
  jsl_cmd_if cmd ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(ctx_op_t)) probe ();
  jsl_stream_if #(.T(tx_pkt_t)) ack_pkt ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();

  jsl_ack_gen #(
      .QPS(QPS)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .cmd    (cmd),
      .verdict(verdict),
      .probe  (probe),
      .ack_pkt(ack_pkt),
      .cnt    (cnt)
  );

  // MODEL
  typedef struct {
    int count;
    int spare;  // ACKs left to the count, the flag and the timer
    int open;  // messages opened and not yet retired
    bit armed;
    bit fresh;  // every unacknowledged packet came after the timer started
    bit ecn;
    int ecn_path;
    int last_path;
    int arm_time;
    // receive state carried by every verdict of the QP
    int cum_psn;
    int credit;
    bit sack_present;
    logic [WIN-1:0] sack;
    bit gap_wait;  // hole held and not yet NACKed
    int old_tick;  // tick at which that hole is old
    bit hole_armed;
    int hole_arm_time;
    int hole_due;  // tick at which the hole timer is due at the earliest
    int hole_left;
    int holes;  // holes started, and commands that met an armed hole timer
    int hole_probes;
    int gen;
    int old_gen;
  } qp_t;

  typedef struct {
    int qpn;
    int gen;
    int due;
    bit hole;
  } probe_t;

  qp_t qp[NQP];
  tx_pkt_t expect_q[$];  // exact model, no backpressure
  tx_pkt_t nack_q[$];  // NACKs that must all appear, in order
  probe_t probe_q[$];
  int last_ack_psn[NQP];
  int last_ack_credit[NQP];
  int acks_of[NQP];
  int modelled_of[NQP];  // ACKs the model sends
  bit exact;
  bit traffic;
  int acks;
  int nacks;
  int probes;
  int coalesced;
  int ecn_echoes;
  int ce_marks = 0;
  int ack_ready_pct;
  int stall_until;
  bit cmd_quiet;
  bit probe_drops;  // probes may find their QP out of service
  bit lossy;  // NACKs and echoes may be dropped, while disabled
  int urgent_expected = 0;  // NACKs and echoes the model triggers
  int urgent_seen = 0;
  int dropped = 0;
  int disabled_hold = 0;
  int gap_probes = 0;  // probes that found a hole waiting
  int probe_nacks = 0;

  // Every accepted packet of a timed case must be acknowledged within the ACK
  // delay and a margin for the probe's handshake, its loop through the context
  // pipeline and the ACK port.
  localparam int ACK_MARGIN = 60;

  int ack_due_qp;
  int ack_due_psn  [$];
  int ack_due_cycle[$];

  function automatic void fail(string text);
    $fatal(1, "[%0d] %s", cycle, text);
  endfunction

  function automatic void clear_model();
    for (int q = 0; q < NQP; q++) begin
      qp[q].count = 0;
      qp[q].spare = 0;
      qp[q].open = 0;
      qp[q].armed = 0;
      qp[q].fresh = 0;
      qp[q].ecn = 0;
      qp[q].ecn_path = 0;
      qp[q].last_path = 0;
      qp[q].arm_time = 0;
      qp[q].hole_armed = 0;
      qp[q].hole_arm_time = 0;
      qp[q].hole_due = 0;
      qp[q].hole_left = 0;
      qp[q].holes = 0;
      qp[q].hole_probes = 0;
      qp[q].gap_wait = 0;
      last_ack_psn[q] = -1;
    end
    expect_q.delete();
    nack_q.delete();
    probe_q.delete();
  endfunction

  function automatic bit is_data(opcode_e opcode);
    return opcode inside {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ, OP_READ_RESP};
  endfunction

  function automatic bit relevant(verdict_t v);
    case (v.kind)
      CTX_PKT:
      return (v.decision == VD_DUP) || (v.nack != NACK_NONE) ||
          ((v.decision == VD_ACCEPT) && (is_data(
          v.desc.th.opcode
      ) || v.desc.th.opcode == OP_ACK_REQ));
      CTX_PROBE: return 1;
      CTX_RETIRE: return v.credit_moved;
      default: return 0;
    endcase
  endfunction

  function automatic bit same_nack(tx_pkt_t got, tx_pkt_t want);
    return got.th.nack == want.th.nack && got.th.psn == want.th.psn && got.th.ack_psn == want.th.ack_psn &&
        got.th.dqpn == want.th.dqpn && got.th.path == want.th.path && got.peer == want.peer;
  endfunction

  function automatic tx_pkt_t ack_of(verdict_t v, int path, bit ecn, int ecn_path);
    tx_pkt_t p;
    p = '0;
    p.th.opcode = OP_ACK;
    p.th.flags[FLAG_ECN_ECHO] = ecn;
    p.th.path = PATH_W'(path);
    p.th.dqpn = v.rqpn;
    p.th.dgen = v.rgen;
    p.th.psn = v.nack_psn;
    p.th.ack_psn = v.cum_psn;
    p.th.ack_credit = v.credit;
    p.th.nack = v.nack;
    p.th.ecn_path = ecn ? PATH_W'(ecn_path) : '0;
    p.th.sack_present = v.sack_present;
    p.th.sack = v.sack;
    p.peer = v.peer;
    p.udp_sport = sport_of(PATH_W'(path), v.qpn);
    return p;
  endfunction

  // Coalescing rules applied to one verdict in the order of the stream. The
  // count and the flag are answered only while the QP has a spare ACK, which
  // every accepted packet but the first of a message adds. The timer answers
  // with a spare ACK, or without one when a packet has waited since it started,
  // and starts again otherwise. The retirement that moves the credit is always
  // answered. A verdict that leaves a hole waiting holds the timer back on a QP
  // without a spare ACK.
  function automatic void model(verdict_t v);
    int q;
    bit trigger;
    int path;
    if (!relevant(v)) return;
    q = int'(v.qpn);
    trigger = 0;
    path = qp[q].last_path;
    case (v.kind)
      CTX_PKT: begin
        qp[q].last_path = int'(v.desc.th.path);
        path = int'(v.desc.th.path);
        if (v.decision == VD_ACCEPT && is_data(v.desc.th.opcode)) begin
          if (qp[q].count == 0) qp[q].fresh = qp[q].armed;
          if (qp[q].count < 255) qp[q].count++;
          if (!v.msg_open && qp[q].spare < 255) qp[q].spare++;
          if (v.desc.ecn_ce) begin
            qp[q].ecn = 1;
            qp[q].ecn_path = int'(v.desc.th.path);
            ce_marks++;
          end
          trigger = ((qp[q].count >= ACK_COUNT || v.desc.th.flags[FLAG_ACKREQ]) && qp[q].spare != 0) ||
              (v.nack != NACK_NONE) || v.desc.ecn_ce;
        end else begin
          trigger = 1;
        end
      end
      CTX_PROBE: begin
        trigger = ((v.decision == VD_ACCEPT) && (qp[q].count != 0) &&
                   (qp[q].spare != 0 || (!v.hole_probe && !qp[q].fresh))) || (v.nack != NACK_NONE);
        if (v.hole_probe) qp[q].hole_armed = 0;
        else begin
          qp[q].armed = 0;
          qp[q].fresh = 0;
        end
      end
      default: trigger = 1;
    endcase
    if (trigger) begin
      tx_pkt_t p;
      p = ack_of(v, path, qp[q].ecn, qp[q].ecn_path);
      if (v.nack != NACK_NONE || qp[q].ecn) urgent_expected++;
      if (exact) expect_q.push_back(p);
      if (v.nack != NACK_NONE) nack_q.push_back(p);
      modelled_of[q]++;
      qp[q].count = 0;
      qp[q].fresh = 0;
      qp[q].ecn   = 0;
      if (v.kind != CTX_RETIRE && qp[q].spare != 0) qp[q].spare--;
    end
    if (qp[q].count != 0 && !qp[q].armed && (qp[q].spare != 0 || !v.gap_wait)) begin
      qp[q].armed = 1;
      qp[q].arm_time = cycle;
    end
    // a waiting hole arms the hole timer for the ticks it has left
    if (v.gap_wait && !qp[q].hole_armed) begin
      qp[q].hole_armed = 1;
      qp[q].hole_arm_time = cycle;
      qp[q].hole_due = int'(dut.tick_now) + int'(v.gap_left);
      qp[q].hole_left = int'(v.gap_left);
    end
  endfunction

  function automatic int ticks_left(int q);
    int now;
    now = int'(dut.tick_now);
    return (qp[q].old_tick > now) ? qp[q].old_tick - now : 0;
  endfunction

  // A new hole at the cumulative point, young for up to six ticks.
  function automatic void start_hole(int q, ref verdict_t v);
    qp[q].gap_wait = 1;
    qp[q].old_tick = int'(dut.tick_now) + $urandom_range(0, 6);
    qp[q].holes++;
    v.gap_start = 1'b1;
    v.gap_wait  = 1'b1;
    v.gap_left  = LEFT_W'(ticks_left(q));
  endfunction

  function automatic verdict_t base_verdict(int q);
    verdict_t v;
    v = '0;
    v.qpn = QPN_W'(q);
    v.gen = GEN_W'(qp[q].gen);
    v.peer = PEER_W'(100 + q);
    v.rqpn = WIRE_QPN_W'(24'h100 + q * 7);
    v.rgen = GEN_W'(q + 40);
    v.cum_psn = PSN_W'(qp[q].cum_psn);
    v.credit = MSN_W'(qp[q].credit);
    v.sack_present = qp[q].sack_present;
    v.sack = qp[q].sack;
    v.gap_wait = qp[q].gap_wait;
    v.gap_left = qp[q].gap_wait ? LEFT_W'(ticks_left(q)) : '0;
    v.desc.th.path = PATH_W'($urandom_range(0, PATH_NUM - 1));
    return v;
  endfunction

  function automatic verdict_t random_verdict();
    verdict_t v;
    int q;
    int r;
    q = $urandom_range(0, NQP - 1);
    r = $urandom_range(0, 99);
    // only accepted data packets move the receive state
    if (r < 60) begin
      if ($urandom_range(0, 1) == 0)
        qp[q].cum_psn = (qp[q].cum_psn + $urandom_range(1, 3)) & 32'hFFFFFF;
      if ($urandom_range(0, 9) == 0) begin
        qp[q].sack_present = !qp[q].sack_present;
        qp[q].sack = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
      end
    end
    v = base_verdict(q);
    v.kind = CTX_PKT;
    v.decision = VD_ACCEPT;
    if (r < 60) begin
      v.desc.th.opcode = opcode_e'($urandom_range(0, 4));
      v.desc.th.flags[FLAG_ACKREQ] = ($urandom_range(0, 19) == 0);
      if (v.desc.th.opcode != OP_READ_RESP && $urandom_range(0, 3) == 0) begin
        v.msg_open = 1'b1;
        qp[q].open++;
      end
      v.desc.ecn_ce = ($urandom_range(0, 9) == 0);
      if ($urandom_range(0, 24) == 0) begin
        v.nack = NACK_GAP;
        v.nack_psn = PSN_W'(qp[q].cum_psn);
        qp[q].gap_wait = 0;
        v.gap_wait = 1'b0;
      end else if ($urandom_range(0, 9) == 0) begin
        // the gap opens, c moves on to a further hole, or the last hole is filled
        if (!qp[q].gap_wait || $urandom_range(0, 1) == 0) start_hole(q, v);
        else begin
          qp[q].gap_wait = 0;
          v.gap_wait = 1'b0;
        end
      end
    end else if (r < 66) begin
      v.desc.th.opcode = OP_WRITE;
      v.decision = VD_DUP;
      v.cause = DROP_DUPLICATE;
    end else if (r < 70) begin
      v.desc.th.opcode = OP_WRITE;
      v.decision = VD_DROP;
      v.cause = DROP_BMP_POOL;
      v.nack = ($urandom_range(0, 1) == 0) ? NACK_RESOURCE : NACK_PROT;
      v.nack_psn = PSN_W'($urandom);
    end else if (r < 76) begin
      v.desc.th.opcode = OP_SEND;
      v.decision = VD_DROP;
      v.cause = DROP_PSN_WINDOW;
    end else if (r < 79) begin
      v.desc.th.opcode = OP_ACK_REQ;
    end else if (r < 85) begin
      v.desc.th.opcode = ($urandom_range(0, 1) == 0) ? OP_ACK : OP_PROBE;
    end else if (r < 92 && qp[q].open > 0) begin
      qp[q].open--;
      v.kind = CTX_RETIRE;
      v.credit_moved = ($urandom_range(0, 1) == 0);
      if (v.credit_moved) begin
        qp[q].credit++;
        v.credit = MSN_W'(qp[q].credit);
      end
    end else begin
      v.kind = CTX_JOB_FREE;
    end
    return v;
  endfunction

  // DRIVER AND MONITOR
  int hold_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      verdict.valid <= 1'b0;
      probe.ready   <= 1'b0;
      ack_pkt.ready <= 1'b0;
    end else begin
      // handshakes of the cycle that ends now
      if (dut.s1_valid && dut.trigger && !dut.send) coalesced++;
      if (probe.valid && probe.ready) begin
        int q;
        probe_t p;
        q = int'(probe.data.qpn);
        if (q >= NQP) fail("probe for an unknown QP");
        // under backpressure the generator may hold an ACK back, so the
        // timer is only timed against the model when the port is ready
        if (probe.data.hole) begin
          if (!qp[q].hole_armed)
            fail($sformatf("hole probe for QP %0d without an armed hole timer", q));
          if (int'(dut.tick_now) < qp[q].hole_due) fail("hole probe before its hole is old");
          if (cycle < qp[q].hole_arm_time + ACK_DELAY) fail("hole probe before the ACK delay");
          if (exact && cycle > qp[q].hole_arm_time + (qp[q].hole_left + 1) * US + 2 * ACK_DELAY + 40)
            fail("hole probe late");
          qp[q].hole_probes++;
          if (qp[q].hole_probes > qp[q].holes)
            fail($sformatf(
                 "QP %0d: %0d hole probes for %0d holes", q, qp[q].hole_probes, qp[q].holes));
        end else if (exact) begin
          if (!qp[q].armed) fail($sformatf("probe for QP %0d that has no pending ACK", q));
          if (cycle < qp[q].arm_time + ACK_DELAY) fail("probe before the ACK delay");
          if (cycle > qp[q].arm_time + ACK_DELAY + 40) fail("probe late");
        end
        // a probe armed before a command carries the old generation
        if (int'(probe.data.gen) != qp[q].gen && int'(probe.data.gen) != qp[q].old_gen)
          fail("probe generation");
        p.qpn  = q;
        p.gen  = int'(probe.data.gen);
        p.due  = cycle + $urandom_range(2, 10);
        p.hole = probe.data.hole;
        probe_q.push_back(p);
        probes++;
      end
      if (ack_pkt.valid && ack_pkt.ready) begin
        tx_pkt_t got;
        int q;
        got = ack_pkt.data;
        q   = int'(got.th.dqpn) - 32'h100;
        q   = q / 7;
        acks++;
        if (got.th.flags[FLAG_ECN_ECHO]) ecn_echoes++;
        if (got.th.flags[FLAG_ECN_ECHO] || got.th.nack != NACK_NONE) urgent_seen++;
        if (exact) begin
          if (expect_q.size() == 0) fail("ACK that the model does not expect");
          if (got != expect_q[0]) begin
            $display("got      %p", got.th);
            $display("expected %p", expect_q[0].th);
            fail("ACK content differs from the model");
          end
          void'(expect_q.pop_front());
        end
        if (got.th.nack != NACK_NONE) begin
          // the ECN echo of a NACK depends on ACKs held back, so it is left out
          while (lossy && nack_q.size() > 0 && !same_nack(
              got, nack_q[0]
          ))
          void'(nack_q.pop_front());
          if (nack_q.size() == 0 || !same_nack(got, nack_q[0])) fail("NACK lost or out of order");
          void'(nack_q.pop_front());
          nacks++;
        end
        if (got.th.opcode != OP_ACK || got.has_payload) fail("ACK packet fields");
        if (q >= 0 && q < NQP) begin
          last_ack_psn[q] = int'(got.th.ack_psn);
          last_ack_credit[q] = int'(got.th.ack_credit);
          acks_of[q]++;
        end
      end

      while (ack_due_psn.size() > 0 && last_ack_psn[ack_due_qp] >= ack_due_psn[0]) begin
        void'(ack_due_psn.pop_front());
        void'(ack_due_cycle.pop_front());
      end
      if (ack_due_cycle.size() > 0 && cycle > ack_due_cycle[0])
        fail($sformatf(
             "QP %0d: PSN %0d not acknowledged within %0d cycles",
             ack_due_qp,
             ack_due_psn[0],
             ACK_DELAY + ACK_MARGIN
             ));

      if (cnt.valid) begin
        if (cnt.data != cnt_id_t'(DROP_ACK_FULL)) fail("drop counted under another cause");
        if (!lossy) fail("ACK dropped while enabled");
        dropped++;
      end

      // next cycle
      verdict.valid <= 1'b0;
      if (verdict.hold) hold_seen = cycle;
      if (verdict.hold && lossy) disabled_hold++;
      if (!verdict.hold) begin
        verdict_t v;
        bit send;
        send = 0;
        if (!cmd_quiet && probe_q.size() > 0 && probe_q[0].due <= cycle) begin
          probe_t p;
          p = probe_q.pop_front();
          v = base_verdict(p.qpn);
          v.kind = CTX_PROBE;
          v.gen = GEN_W'(p.gen);
          v.hole_probe = p.hole;
          // The context pipeline accepts a probe of any generation. A dropped
          // one finds the QP out of service, which holds no waiting hole.
          v.decision = (probe_drops && $urandom_range(0, 9) == 0) ? VD_DROP : VD_ACCEPT;
          v.desc.th.path = '0;
          if (v.decision == VD_DROP) begin
            qp[p.qpn].gap_wait = 0;
            v.gap_wait = 1'b0;
          end
          // a live probe that finds the hole old carries the gap NACK
          if (qp[p.qpn].gap_wait) begin
            gap_probes++;
            if (int'(dut.tick_now) >= qp[p.qpn].old_tick) begin
              v.nack = NACK_GAP;
              v.nack_psn = PSN_W'(qp[p.qpn].cum_psn);
              v.gap_wait = 1'b0;
              qp[p.qpn].gap_wait = 0;
              probe_nacks++;
            end
          end
          send = 1;
        end else if (traffic && $urandom_range(0, 2) != 0) begin
          v = random_verdict();
          send = 1;
        end
        if (send) begin
          verdict.valid <= 1'b1;
          verdict.data  <= v;
          model(v);
        end
      end
      probe.ready <= ($urandom_range(0, 9) < 7);
      if (cycle < stall_until) ack_pkt.ready <= 1'b0;
      else ack_pkt.ready <= ($urandom_range(0, 99) < ack_ready_pct);
    end
  end

  // SEQUENCE
  task automatic run_cmd(cmd_op_e op, int q);
    cmd_t x;
    int   start;
    // Commands and verdicts have no fixed order inside the generator, so the
    // verdicts already sent are let through first.
    cmd_quiet = 1;
    @(posedge clk);
    while (dut.vq_count != 0 || dut.s1_valid) @(posedge clk);
    x = '0;
    x.op = op;
    x.qpn = QPN_W'(q);
    if (op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY}) begin
      qp[q].old_gen = qp[q].gen;
      qp[q].gen = (qp[q].gen + 1) & 32'hFF;
    end
    x.gen = GEN_W'(qp[q].gen);
    cmd.cmd   <= x;
    cmd.valid <= 1'b1;
    @(posedge clk);
    while (!cmd.ready) @(posedge clk);
    cmd.valid <= 1'b0;
    // the command clears the coalescing state and the hole of its QP, and an
    // armed hole timer leaves one probe that finds no hole
    if (op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ERROR}) begin
      if (qp[q].hole_armed) qp[q].holes++;
      qp[q].gap_wait = 0;
      qp[q].count = 0;
      qp[q].spare = 0;
      qp[q].open = 0;
      qp[q].ecn = 0;
      qp[q].ecn_path = 0;
      qp[q].last_path = 0;
    end
    start = cycle;
    while (!cmd.done) begin
      @(posedge clk);
      if (cycle - start > 20) fail("command not done");
    end
    cmd_quiet = 0;
  endtask

  task automatic drain(int limit);
    int start;
    int quiet;
    bit busy;
    start   = cycle;
    traffic = 0;
    quiet   = 0;
    do begin
      @(posedge clk);
      busy = (probe_q.size() > 0) || (exact && expect_q.size() > 0) || (!lossy && nack_q.size() > 0);
      for (int q = 0; q < NQP; q++) if (qp[q].hole_armed) busy = 1;
      if (exact) begin
        for (int q = 0; q < NQP; q++) if (qp[q].armed) busy = 1;
      end else begin
        // nothing may come out for three ACK delays
        if (probe.valid || ack_pkt.valid) quiet = 0;
        else quiet++;
        if (quiet < 3 * ACK_DELAY) busy = 1;
      end
      if (cycle - start > limit) fail("ACKs did not drain");
    end while (busy);
    repeat (30) @(posedge clk);
    if (exact && expect_q.size() != 0) fail("expected ACKs missing");
  endtask

  // One verdict between the random ones, at a negative edge. Probe verdicts are
  // held back for a cycle first, so the force never hides one from the generator.
  verdict_t put_data;

  task automatic put(verdict_t v);
    bit quiet;
    quiet = cmd_quiet;
    @(negedge clk);
    cmd_quiet = 1;
    @(negedge clk);
    while (verdict.hold) @(negedge clk);
    put_data = v;
    force verdict.valid = 1'b1;
    force verdict.data = put_data;
    @(negedge clk);
    release verdict.valid;
    release verdict.data;
    verdict.valid = 1'b0;
    cmd_quiet = quiet;
    model(v);
  endtask

  // One accepted packet of a Write, in order.
  task automatic put_packet(int q, bit first, bit last, bit flag);
    verdict_t v;
    qp[q].cum_psn = (qp[q].cum_psn + 1) & 32'hFFFFFF;
    v = base_verdict(q);
    v.kind = CTX_PKT;
    v.decision = VD_ACCEPT;
    v.desc.th.opcode = OP_WRITE;
    v.desc.th.flags[FLAG_LAST] = last;
    v.desc.th.flags[FLAG_ACKREQ] = flag;
    v.msg_open = first;
    if (first) qp[q].open++;
    put(v);
  endtask

  task automatic put_retire(int q);
    verdict_t v;
    qp[q].open--;
    qp[q].credit = (qp[q].credit + 1) & 32'hFFFFFF;
    v = base_verdict(q);
    v.kind = CTX_RETIRE;
    v.credit_moved = 1'b1;
    put(v);
  endtask

  // Write messages of one QP, the ACK request flag on the last packet of every
  // flag_every-th message, each retired retire_min to retire_max cycles after its
  // last packet. The ACKs drawn must match the model and stay within the bound,
  // and the last one carries the latest state.
  task automatic run_messages(int q, int count, int packets, int spacing, int flag_every,
                              int retire_min, int retire_max, int bound, output int drawn);
    int acks_before;
    int modelled_before;
    acks_before = acks_of[q];
    modelled_before = modelled_of[q];
    for (int m = 0; m < count; m++) begin
      int start;
      start = cycle;
      for (int k = 0; k < packets; k++) begin
        put_packet(q, k == 0, k == packets - 1, (k == packets - 1) && (m % flag_every == 0));
      end
      repeat ($urandom_range(retire_min, retire_max)) @(posedge clk);
      put_retire(q);
      while (cycle < start + spacing) @(posedge clk);
    end
    drain(4 * ACK_DELAY);
    check_drawn(q, acks_before, modelled_before, bound, drawn);
  endtask

  task automatic check_drawn(int q, int acks_before, int modelled_before, int bound,
                             output int drawn);
    drawn = acks_of[q] - acks_before;
    if (drawn != modelled_of[q] - modelled_before)
      fail($sformatf(
           "QP %0d: %0d ACKs, the model sends %0d", q, drawn, modelled_of[q] - modelled_before));
    if (drawn > bound) fail($sformatf("QP %0d: %0d ACKs, at most %0d allowed", q, drawn, bound));
    if (last_ack_credit[q] != qp[q].credit)
      fail($sformatf(
           "QP %0d: last ACK carries credit %0d, the credit is %0d",
           q,
           last_ack_credit[q],
           qp[q].credit
           ));
    if (last_ack_psn[q] != qp[q].cum_psn) fail($sformatf("QP %0d: last ACK behind", q));
  endtask

  // A sender stopped by credit after eight one-packet messages. The ACK timer
  // answers them once, at its first expiry, each retirement
  // is answered with its credit, and so is the ACK_REQ of the sender's timer.
  task automatic run_credit_stop(int q);
    int acks_before;
    int modelled_before;
    int drawn;
    verdict_t v;
    acks_before = acks_of[q];
    modelled_before = modelled_of[q];
    for (int m = 0; m < 8; m++) begin
      put_packet(q, 1'b1, 1'b1, 1'b1);
      repeat (2) @(posedge clk);
    end
    repeat (3 * ACK_DELAY) @(posedge clk);
    if (acks_of[q] - acks_before != modelled_of[q] - modelled_before || acks_of[q] - acks_before > 1)
      fail($sformatf(
           "%0d ACKs before the retirements, the model sends %0d",
           acks_of[q] - acks_before,
           modelled_of[q] - modelled_before
           ));
    acks_before = acks_of[q];
    modelled_before = modelled_of[q];
    for (int m = 0; m < 8; m++) begin
      int acks_then;
      acks_then = acks_of[q];
      put_retire(q);
      repeat (30) @(posedge clk);
      if (acks_of[q] != acks_then + 1 || last_ack_credit[q] != qp[q].credit)
        fail($sformatf("retirement %0d of a stopped sender not answered with its credit", m));
    end
    v = base_verdict(q);
    v.kind = CTX_PKT;
    v.decision = VD_ACCEPT;
    v.desc.th.opcode = OP_ACK_REQ;
    put(v);
    repeat (30) @(posedge clk);
    if (acks_of[q] != acks_before + 9) fail("ACK_REQ of a stopped sender not answered");
    drain(4 * ACK_DELAY);
    check_drawn(q, acks_before, modelled_before, 9, drawn);
  endtask

  task automatic expect_ack(int q, int psn);
    ack_due_qp = q;
    ack_due_psn.push_back(psn);
    ack_due_cycle.push_back(cycle + ACK_DELAY + ACK_MARGIN);
  endtask

  // One-packet flagged Writes every 19/20 of the ACK delay on a QP without spare
  // ACKs, with every retirement held back. Only the timer's own answers clear
  // the count, so each packet must be answered within one ACK delay, although
  // another packet always came since the timer started.
  task automatic run_held_retirements(int q);
    int acks_before;
    int modelled_before;
    int drawn;
    acks_before = acks_of[q];
    modelled_before = modelled_of[q];
    for (int m = 0; m < 8; m++) begin
      int start;
      start = cycle;
      put_packet(q, 1'b1, 1'b1, 1'b1);
      expect_ack(q, qp[q].cum_psn);
      while (cycle < start + ACK_DELAY * 19 / 20) @(posedge clk);
    end
    while (ack_due_psn.size() > 0) @(posedge clk);
    for (int m = 0; m < 8; m++) put_retire(q);
    drain(4 * ACK_DELAY);
    check_drawn(q, acks_before, modelled_before, 16, drawn);
  endtask

  // A one-packet Write overtakes the one before it on a QP without spare ACKs.
  // The hole waits long, and the Write behind it fills it soon after. Both
  // packets must be acknowledged within the ACK delay of the fill, although the
  // hole timer stays armed until its probe.
  task automatic run_filled_hole(int q);
    int acks_before;
    int modelled_before;
    int drawn;
    int left;
    verdict_t v;
    acks_before = acks_of[q];
    modelled_before = modelled_of[q];
    left = 3 * ACK_DELAY / US + 5;
    v = base_verdict(q);
    v.kind = CTX_PKT;
    v.decision = VD_ACCEPT;
    v.desc.th.opcode = OP_WRITE;
    v.desc.th.flags[FLAG_LAST] = 1'b1;
    v.desc.th.flags[FLAG_ACKREQ] = 1'b1;
    v.msg_open = 1'b1;
    qp[q].open++;
    @(negedge clk);
    while (verdict.hold) @(negedge clk);
    start_hole(q, v);
    qp[q].old_tick = int'(dut.tick_now) + left;
    v.gap_left = LEFT_W'(left);
    force verdict.valid = 1'b1;
    put_data = v;
    force verdict.data = put_data;
    @(negedge clk);
    release verdict.valid;
    release verdict.data;
    verdict.valid = 1'b0;
    model(v);
    repeat (ACK_DELAY / 5) @(posedge clk);
    qp[q].gap_wait = 0;
    qp[q].cum_psn  = (qp[q].cum_psn + 1) & 32'hFFFFFF;
    put_packet(q, 1'b1, 1'b1, 1'b1);
    expect_ack(q, qp[q].cum_psn);
    while (ack_due_psn.size() > 0) @(posedge clk);
    put_retire(q);
    put_retire(q);
    drain(8 * ACK_DELAY);
    check_drawn(q, acks_before, modelled_before, 3, drawn);
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.ack_count = 8'(ACK_COUNT);
    cfg.ack_delay = 16'(ACK_DELAY);
    cfg.us_cycles = 10'(US);
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    traffic = 0;
    exact = 1;
    ack_ready_pct = 100;
    stall_until = 0;
    cmd_quiet = 0;
    probe_drops = 1;
    lossy = 0;
    for (int q = 0; q < NQP; q++) begin
      qp[q].gen = q;
      qp[q].old_gen = q;
      qp[q].cum_psn = q * 1000;
      qp[q].credit = 0;
      qp[q].sack_present = 0;
      qp[q].sack = '0;
      qp[q].gap_wait = 0;
      qp[q].old_tick = 0;
    end
    clear_model();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // a verdict in the first cycle after reset waits out the sweep
    begin
      verdict_t v;
      v = base_verdict(1);
      v.kind = CTX_PKT;
      v.decision = VD_DUP;
      v.desc.th.opcode = OP_SEND;
      @(negedge clk);
      force verdict.valid = 1'b1;
      force verdict.data = v;
      @(negedge clk);
      release verdict.valid;
      release verdict.data;
      verdict.valid = 1'b0;
      model(v);
      if (!verdict.hold) fail("hold low during the sweep");
    end
    drain(QPS + 100);
    if (acks != 1) fail("verdict from the first cycle after reset was lost");
    $display("[%0d] first verdict after reset acknowledged", cycle);

    // one-packet and longer Writes of one QP, then a sender stopped by credit, on a
    // QP that has seen no traffic, so the checker's count starts from zero
    begin
      int drawn;
      traffic = 0;
      run_cmd(CMD_QP_MODIFY, 4);
      run_messages(4, 12, 1, 400, 2, 20, ACK_DELAY - 20, 12, drawn);
      $display("[%0d] 12 one-packet Writes, every second flagged: %0d ACKs", cycle, drawn);
      run_messages(4, 6, 5, 600, 1, 20, 3 * ACK_DELAY / 2, 30, drawn);
      $display("[%0d] 6 Writes of 5 packets: %0d ACKs", cycle, drawn);
      run_cmd(CMD_QP_MODIFY, 4);
      run_messages(4, 6, 1, 800, 1, 3 * ACK_DELAY, 4 * ACK_DELAY, 12, drawn);
      $display("[%0d] 6 one-packet Writes retired after the ACK delay: %0d ACKs", cycle, drawn);
      run_cmd(CMD_QP_MODIFY, 4);
      run_credit_stop(4);
      $display("[%0d] stopped sender: 8 retirements and an ACK_REQ answered with the credit",
               cycle);
      probe_drops = 0;
      run_cmd(CMD_QP_MODIFY, 4);
      run_held_retirements(4);
      $display("[%0d] 8 one-packet Writes with held retirements acknowledged in time", cycle);
      run_cmd(CMD_QP_MODIFY, 4);
      run_filled_hole(4);
      $display("[%0d] a filled hole acknowledged within the ACK delay of the fill", cycle);
      probe_drops = 1;
    end

    // exact model, ACK port always ready
    traffic = 1;
    repeat (6000) @(posedge clk);
    drain(2000);
    $display("[%0d] exact phase: %0d ACKs, %0d NACKs, %0d probes", cycle, acks, nacks, probes);
    // every CE mark is echoed by an ACK of its own while the ACK port keeps up
    if (ce_marks == 0 || ecn_echoes != ce_marks)
      fail($sformatf("%0d ECN echoes for %0d CE marks", ecn_echoes, ce_marks));

    // A hole with no later arrival waits three ACK delays and more. Its hole
    // timer entry comes round without probing, and the one probe finds it old
    // and sends the gap NACK. A second hole that c moves on to before the probe
    // costs one more probe.
    probe_drops = 0;
    for (int moves = 0; moves < 2; moves++) begin
      verdict_t v;
      int probes_before;
      int nacks_before;
      int left;
      probes_before = probes;
      nacks_before = nacks;
      left = 3 * ACK_DELAY / US + 5;
      v = base_verdict(5);
      v.kind = CTX_PKT;
      v.decision = VD_ACCEPT;
      v.desc.th.opcode = OP_WRITE;
      v.desc.th.flags[FLAG_ACKREQ] = 1'b1;
      @(negedge clk);
      while (verdict.hold) @(negedge clk);
      start_hole(5, v);
      qp[5].old_tick = int'(dut.tick_now) + left;
      v.gap_left = LEFT_W'(left);
      force verdict.valid = 1'b1;
      force verdict.data = v;
      @(negedge clk);
      release verdict.valid;
      release verdict.data;
      verdict.valid = 1'b0;
      model(v);
      if (moves == 1) begin
        repeat (left * US / 2) @(posedge clk);
        v = base_verdict(5);
        v.kind = CTX_PKT;
        v.decision = VD_ACCEPT;
        v.desc.th.opcode = OP_WRITE;
        v.desc.th.flags[FLAG_ACKREQ] = 1'b1;
        qp[5].cum_psn = (qp[5].cum_psn + 1) & 32'hFFFFFF;
        v.cum_psn = PSN_W'(qp[5].cum_psn);
        @(negedge clk);
        while (verdict.hold) @(negedge clk);
        start_hole(5, v);
        qp[5].old_tick = int'(dut.tick_now) + left;
        v.gap_left = LEFT_W'(left);
        force verdict.valid = 1'b1;
        force verdict.data = v;
        @(negedge clk);
        release verdict.valid;
        release verdict.data;
        verdict.valid = 1'b0;
        model(v);
      end
      repeat ((left - 1) * US) @(posedge clk);
      if (nacks != nacks_before) fail("gap NACK before the hole is old");
      drain(8 * ACK_DELAY);
      if (nacks - nacks_before != 1)
        fail($sformatf("%0d NACKs for one waiting hole", nacks - nacks_before));
      if (probes - probes_before != moves + 1)
        fail($sformatf("%0d probes for %0d holes at c", probes - probes_before, moves + 1));
      if (qp[5].count != 0) fail("waiting hole counted as a packet to acknowledge");
      probes_before = probes;
      repeat (3 * ACK_DELAY) @(posedge clk);
      if (probes != probes_before) fail("probes go on after the gap NACK");
      $display("[%0d] %0d holes at c probed %0d times and NACKed once", cycle, moves + 1,
               moves + 1);
    end

    probe_drops = 1;

    // commands clear the state of their QP
    traffic = 1;
    repeat (500) @(posedge clk);
    traffic = 0;
    repeat (20) @(posedge clk);
    run_cmd(CMD_QP_MODIFY, 2);
    run_cmd(CMD_MR_WRITE, 0);
    traffic = 1;
    repeat (1000) @(posedge clk);
    drain(2000);
    $display("[%0d] commands done", cycle);

    // backpressure: ACKs coalesce, NACKs are all sent, the last ACK of each
    // QP carries its latest state
    exact = 0;
    ack_ready_pct = 30;
    traffic = 1;
    for (int i = 0; i < 10; i++) begin
      stall_until = cycle + 150;
      repeat (400) @(posedge clk);
    end
    ack_ready_pct = 100;
    drain(5000);
    for (int q = 0; q < NQP; q++) begin
      if (last_ack_psn[q] != qp[q].cum_psn) begin
        fail($sformatf("QP %0d last ACK %0d, latest state %0d", q, last_ack_psn[q], qp[q].cum_psn));
      end
    end
    if (hold_seen == 0) fail("hold was never raised under backpressure");
    // CE echoes are never coalesced, even when the ACK port is slow
    if (ecn_echoes != ce_marks)
      fail($sformatf("%0d ECN echoes for %0d CE marks under backpressure", ecn_echoes, ce_marks));
    if (coalesced == 0) fail("no ACK was held back under backpressure");
    $display("[%0d] backpressure: %0d ACKs, %0d held back, every QP ends with its latest state",
             cycle, acks, coalesced);

    // disabled with the ACK port held: the verdicts keep flowing, NACKs and
    // echoes that find no room are dropped and counted, and a command runs
    begin
      int expected_before;
      int seen_before;
      int ce_before;
      int echoes_before;
      expected_before = urgent_expected;
      seen_before = urgent_seen;
      ce_before = ce_marks;
      echoes_before = ecn_echoes;
      exact = 0;
      stall_until = cycle + 1000000;
      repeat (10) @(posedge clk);
      @(negedge clk);
      cfg.enable = 1'b0;
      lossy = 1;
      traffic = 1;
      repeat (3000) @(posedge clk);
      traffic = 0;
      repeat (20) @(posedge clk);
      run_cmd(CMD_QP_MODIFY, 3);
      traffic = 1;
      repeat (3000) @(posedge clk);
      traffic = 0;
      repeat (10 * ACK_DELAY) @(posedge clk);
      if (disabled_hold != 0)
        fail($sformatf("hold raised for %0d cycles while disabled", disabled_hold));
      if (dropped == 0) fail("no NACK or echo was dropped while disabled");
      @(negedge clk);
      cfg.enable = 1'b1;
      stall_until = 0;
      ack_ready_pct = 100;
      drain(5000);
      lossy = 0;
      if (urgent_expected - expected_before != urgent_seen - seen_before + dropped)
        fail($sformatf(
             "%0d NACKs and echoes triggered, %0d sent, %0d dropped",
             urgent_expected - expected_before,
             urgent_seen - seen_before,
             dropped
             ));
      if (ce_marks - ce_before < ecn_echoes - echoes_before) fail("more echoes than CE marks");
      // every QP gets an ACK of its latest state once the port opens
      for (int q = 0; q < NQP; q++) begin
        if (last_ack_psn[q] != qp[q].cum_psn) begin
          fail($sformatf(
               "QP %0d last ACK %0d after the drops, latest state %0d",
               q,
               last_ack_psn[q],
               qp[q].cum_psn
               ));
        end
      end
      nack_q.delete();
      $display("[%0d] disabled: %0d NACKs and echoes dropped, %0d sent, verdicts never held",
               cycle, dropped, urgent_seen - seen_before);
    end

    // Reset in mid-traffic with ACKs held in the output queue, then the exact
    // model again. The model has no room for ACKs left pending by a full output
    // queue, so it runs with the ACK port always ready.
    exact = 0;
    ack_ready_pct = 80;
    traffic = 1;
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    exact = 1;
    ack_ready_pct = 100;
    traffic = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (!verdict.hold || cmd.ready) fail("ports open during the sweep");
    repeat (QPS + 10) @(posedge clk);
    traffic = 1;
    repeat (4000) @(posedge clk);
    drain(3000);

    if (acks < 500 || nacks < 20 || probes < 20 || ecn_echoes < 10 || gap_probes < 20 || probe_nacks < 10)
      fail("too little was covered");
    $display("ACKs %0d, NACKs %0d, probes %0d (%0d of waiting holes, %0d NACKed), ECN echoes %0d",
             acks, nacks, probes, gap_probes, probe_nacks, ecn_echoes);
    $display("TEST PASSED");
    $finish;
  end

endmodule
