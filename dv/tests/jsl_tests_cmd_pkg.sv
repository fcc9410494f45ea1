package jsl_tests_cmd_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tests_pkg::*;
  import jsl_tests_loss_pkg::*;

  // ARGUMENTS BEHIND A HARDWARE ERROR
  localparam int HELD_QPN = 20;  // first QP whose fatal NACK keeps A's engine busy, one per round
  localparam int ARGS_QPN = 40;  // first QP taken to RTS behind the error
  localparam int MR_QPN = 60;  // first pair that writes into the MR entries under test
  localparam int MR_ENTRY = 30;  // first MR index of A under test
  localparam int MR_SIZE = 65536;
  localparam int MR_OTHER_LEN = 4096;
  localparam int RQPN_TAKEN = 'hA00;  // peer QPN written before CMD, plus the round
  localparam int RQPN_LATE = 'hB00;  // peer QPN written while the command is busy
  localparam int HOLD_RESPONSE = 1500;  // cycles added to A's write responses while the error waits
  localparam int ARGS_LAG = 30;  // arguments written this long after the bad packet reached A
  localparam int MODIFY_ROUNDS = 4;
  localparam int MR_ROUNDS = 2;
  localparam bit [31:0] BAD_RKEY = {18'h3FFFF, 14'(MR_DATA)};

  // TABLE INDEXES OF THE REDUCED BUILD
  localparam addr_t RANGE_CQ_BASE = 64'h680_0000;
  localparam int RANGE_CQ_LOG2 = 4;
  localparam addr_t RANGE_LATE_BASE = 64'h690_0000;
  localparam int RANGE_QPN = 3;
  localparam int RANGE_MR_QPN = 5;
  localparam int RANGE_MR_TAG = 'h155;

  // QP ARGUMENTS OF THE REDUCED BUILD
  localparam int ARG_CQ0_QPN = 3;  // sends into CQ 0 once the refusals are done
  localparam int ARG_MODIFY_QPN = 4;
  localparam int ARG_FULL_QPN = 5;
  localparam int ARG_CREATE_QPN = 6;  // first of the QPs that stay in NONE
  localparam int ARG_EDGE_QPN = 12;  // created on the last CQ and the last peer
  localparam int ARG_SEND_CQ = 1;
  localparam int ARG_MODIFY_SEND_CQ = 2;
  localparam int ARG_MODIFY_RECV_CQ = 3;
  localparam int ARG_MR_TAG = 'h2A5;
  localparam int ARG_MR_LEN = 65536;
  localparam bit [15:0] ARG_EDGE_TCI = 16'h0007;
  localparam int ARG_TIMEOUT_US = 20;  // B's resend to A's QP 4 once it has left RESET
  localparam int ARG_SETTLE = 300;

  // DOORBELL INDEXES OF THE REDUCED BUILD
  localparam int DB_QUIET = 4000;  // cycles in which QP 0 of A must send nothing
  localparam int DB_WAIT = 20000;  // cycles
  localparam int DB_CQ_LOG2 = 4;

  // DOORBELL INDEXES OF THE REDUCED BUILD
  // Counts the frames that QP 0 of A sends while quiet is set.
  class quiet_watch extends guard_obs;
    bit quiet;
    int frames;

    virtual function void on_egress(int side, jsl_tb_frame f);
      if (side == 0 && quiet && ((f.sport >> 5) & 'h1FF) == 0) frames++;
      super.on_egress(side, f);
    endfunction
  endclass

  // Doorbells of A for QPN 16 and 4095 and for CQ 8 and 255 are dropped. QP 0 of A has an unrung WRITE, its
  // receive ring is empty, and its send CQ is CQ 0 (16 entries, interrupt enabled, not armed). A doorbell that
  // wrapped onto QP 0 would send the WRITE, and one that wrapped onto CQ 0 would make it look full and arm it.
  task automatic test_db_index_range(jsl_tb_env env);
    quiet_watch watch = new();
    shared_cqs cqs = new();
    jsl_tb_cq cq0 = new();
    jsl_tb_cq cq;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg list[$];
    jsl_tb_msg early;
    jsl_tb_msg armed;
    jsl_tb_msg send;
    int bad_qpn[2] = '{QP_NUM_P, 4095};
    int bad_cq[2] = '{CQ_NUM_P, 255};
    bit [31:0] full0;
    bit [31:0] full1;
    bit [31:0] value;
    bit [15:0] behind;
    bit [7:0] gen;
    int findings = 0;
    longint unsigned deadline;
    string who = "db_index_range";
    if (QP_NUM_P == QP_NUM || CQ_NUM_P == CQ_NUM)
      tb_fail(who, "runs at the reduced table sizes only (tb_reduced.f)");
    start(env);
    watch.model = env.model;
    watch.who = who;
    foreach (env.axi[p]) env.axi[p].obs = watch;
    foreach (env.fabric[s]) env.fabric[s].obs = watch;

    // CQ 0 OF A WITH ITS INTERRUPT ENABLED
    cq0.side = 0;
    cq0.index = 0;
    cq0.base = RANGE_CQ_BASE;
    cq0.log2 = DB_CQ_LOG2;
    env.model.cqs[0][0] = cq0;
    env.model.mark_cq(0, cq0);
    env.next_cq[0] = 1;
    env.sw[0].args[0] = {19'd0, 5'(DB_CQ_LOG2), 6'd0, 1'b1, 1'b1};
    env.sw[0].args[1] = RANGE_CQ_BASE[31:0];
    env.sw[0].args[2] = RANGE_CQ_BASE[63:32];
    env.sw[0].command_ok(CMD_CQ_WRITE, 0, 3, gen);
    env.sw[0].cq_list.push_back(0);
    cqs.send_cq[0].push_back(0);
    cq = make_cq(env, 0, 7);
    env.sw[0].cq_write(cq);
    env.sw[0].cq_list.push_back(cq.index);
    cqs.recv_cq[0].push_back(cq.index);
    for (int k = 0; k < 2; k++) begin
      cq = make_cq(env, 1, 7);
      env.sw[1].cq_write(cq);
      env.sw[1].cq_list.push_back(cq.index);
      if (k == 0) cqs.send_cq[1].push_back(cq.index);
      else cqs.recv_cq[1].push_back(cq.index);
    end
    a = env.new_qp(0, 0, 0, 24'h00C000, 24'h00D000);
    b = env.new_qp(1, 0, 0, 24'h00D000, 24'h00C000);
    connect_shared(env, cqs, a, b, 0, 256);
    env.sw[0].apb.write(R_IRQ_STATUS, 32'h1);

    // DOORBELLS BEYOND THE TABLES
    env.sw[0].read_counter(int'(CNT_CQ_FULL), full0);
    env.post(early, 0, 0, OP_WRITE, 64, 0, 0, 0);
    watch.quiet = 1;
    behind = 16'(cq0.ci - (1 << DB_CQ_LOG2));
    foreach (bad_qpn[i]) begin
      env.sw[0].apb.write(R_SQ_DB, {4'd0, 12'(bad_qpn[i]), 16'(a.sq_pi)});
      env.sw[0].apb.write(R_RQ_DB, {4'd0, 12'(bad_qpn[i]), 16'd4});
    end
    foreach (bad_cq[i]) env.sw[0].apb.write(R_CQ_DB, {1'b1, 7'd0, 8'(bad_cq[i]), behind});
    env.cycles(DB_QUIET);
    watch.quiet = 0;
    if (watch.frames != 0 || early.send_cqe_seen)
      count_finding(findings, who, $sformatf({"QP 0 of A sent %0d frames before its own SQ_DB, so an SQ_DB for QPN ",
                                              "%0d or 4095 reached it"}, watch.frames, QP_NUM_P));

    // LEGAL DOORBELLS RIGHT AFTER
    env.sw[0].apb.write(R_RQ_DB, {4'd0, 12'(a.qpn), 16'd1});
    a.rq_pi = 1;
    env.ring(0, a.qpn);
    deadline = tb_cycle + DB_WAIT;
    while (!early.send_cqe_seen && tb_cycle < deadline) env.cycles(64);
    if (!early.send_cqe_seen) begin
      env.sw[0].read_counter(int'(CNT_CQ_FULL), full1);
      count_finding(findings, who, $sformatf({"the WRITE of QP 0 got no send CQE within %0d cycles of its SQ_DB, and ",
                                              "%0d retirements were held by a full CQ, so a CQ_DB for CQ %0d or 255 ",
                                              "moved the consumer index of CQ 0"}, DB_WAIT, full1 - full0, CQ_NUM_P));
      env.sw[0].apb.write(R_CQ_DB, {1'b0, 7'd0, 8'd0, 16'(cq0.ci)});
      list.push_back(early);
      wait_sends(env, list, DB_WAIT, who);
    end
    env.sw[0].apb.read(R_IRQ_STATUS, value);
    if (value[0]) begin
      count_finding(findings, who, $sformatf({"IRQ_STATUS 0x%08x after the first CQE of CQ 0, which no CQ_DB of ",
                                              "CQ 0 armed, so a CQ_DB for CQ %0d or 255 armed it"}, value, CQ_NUM_P));
      env.sw[0].apb.write(R_IRQ_STATUS, 32'h1);
    end

    // CQ 0 ARMED BY ITS OWN DOORBELL
    env.sw[0].apb.write(R_CQ_DB, {1'b1, 7'd0, 8'd0, 16'(cq0.ci)});
    env.post(armed, 0, 0, OP_WRITE, 64, 0, 0);
    list.delete();
    list.push_back(armed);
    wait_sends(env, list, DB_WAIT, who);
    env.sw[0].apb.read(R_IRQ_STATUS, value);
    if (!value[0])
      count_finding(findings, who, $sformatf("IRQ_STATUS 0x%08x after a CQE of CQ 0 armed by its own CQ_DB", value));
    env.sw[0].apb.write(R_IRQ_STATUS, 32'h1);

    // A SEND INTO THE ONE RECEIVE SLOT
    env.post(send, 1, 0, OP_SEND, 8, 0, 0);
    list.delete();
    list.push_back(send);
    wait_sends(env, list, DB_WAIT, who);
    env.wait_done(200000);
    if (findings != 0) tb_fail(who, $sformatf("%0d findings, listed above", findings));
    env.finish();
  endtask

  // RECEIVE RESERVE
  localparam int RESERVE_LEN = 65536;
  localparam int RESERVE_MTU_LOG2 = 8;
  localparam int RESERVE_MSG_LEN = 2 << RESERVE_MTU_LOG2;  // two packets
  localparam int RESERVE_WAVE = 64;  // B's senders that hold a send chunk at once
  // Held packets go on one per RESERVE_GAP cycles, below the rate at which A's 112 payload write IDs turn over
  // at the host latency, so none is dropped for want of receive buffer room.
  localparam int RESERVE_GAP = 16;
  localparam int RESERVE_SETTLE = 4000;
  localparam int unsigned HOLD_FOREVER = 1 << 30;

  // OBSERVER IN FRONT OF THE MODEL
  // Fails at once, with the cause named, where the model would only see a stray write or packet.
  class guard_obs extends jsl_tb_observer;
    jsl_tb_model model;
    string who;
    addr_t bad_lo = '1;  // host writes of A in [bad_lo, bad_hi) fail the test
    addr_t bad_hi = '0;
    string bad_what;
    int want_dqpn[int];  // by bits 8:0 of the sending QP of A, from its UDP source port
    int late_dqpn[int];  // the peer QPN written after CMD
    bit plain_ip4;  // every frame of A goes to peer 0, IPv4 without a tag

    virtual function void on_wbeat(int side, addr_t beat_addr, logic [AXI_DW-1:0] data, logic [AXI_SW-1:0] strb);
      if (side == 0 && strb != '0 && beat_addr >= bad_lo && beat_addr < bad_hi)
        tb_fail(who, $sformatf("A wrote to 0x%0h, %s", beat_addr, bad_what));
      model.on_wbeat(side, beat_addr, data, strb);
    endfunction

    virtual function void on_bresp(int side, jsl_tb_wburst burst);
      model.on_bresp(side, burst);
    endfunction

    virtual function void on_egress(int side, jsl_tb_frame f);
      int q = (f.sport >> 5) & 'h1FF;
      if (side == 0 && want_dqpn.exists(q) && f.dqpn != want_dqpn[q])
        tb_fail(who, $sformatf("QP %0d of A sent opcode %0d to dqpn 0x%03x, expected 0x%03x%s", q, f.opcode, f.dqpn,
                               want_dqpn[q], (f.dqpn == late_dqpn[q]) ? ", the peer QPN written after CMD" : ""));
      if (side == 0 && plain_ip4 && (f.ipv6 || f.vlan))
        tb_fail(who, $sformatf("A sent a frame with IPv6 %0d and tag %0d, so its peer 0 was replaced: %s", f.ipv6,
                               f.vlan, f.describe()));
      model.on_egress(side, f);
    endfunction

    virtual function int sender_qpn(int side, int dqpn);
      return model.sender_qpn(side, dqpn);
    endfunction
  endclass

  function automatic guard_obs add_guard(jsl_tb_env env, string who);
    guard_obs g = new();
    g.model = env.model;
    g.who = who;
    foreach (env.axi[p]) env.axi[p].obs = g;
    foreach (env.fabric[s]) env.fabric[s].obs = g;
    return g;
  endfunction

  // HOOKS
  // Holds the packet under the bad key of one QP until the test lets it go, and notes when it reached A.
  class bad_key_watch extends jsl_tb_hook;
    int qpn = -1;
    jsl_tb_frame kept;
    longint unsigned t_bad;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 1 || f.dqpn != qpn || kept != null) return;
      if (f.opcode != OP_WRITE || f.get32(f.th + TH_OFF_RKEY) != BAD_RKEY) return;
      f.extra_delay = HOLD_FOREVER;
      kept = f;
    endfunction

    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 1 || f.dqpn != qpn || t_bad != 0) return;
      if (f.opcode == OP_WRITE && f.get32(f.th + TH_OFF_RKEY) == BAD_RKEY) t_bad = tb_cycle;
    endfunction
  endclass

  // Holds the second packet of each receiver's message from B, drops B's ACKs to A's QP 0, and counts A's
  // data packets of QP 0 and its resource NACKs.
  class reserve_hook extends jsl_tb_hook;
    bit receiver[int];
    bit hold = 1;
    bit drop_acks = 1;
    int first_seen[int];
    jsl_tb_frame held[$];
    int held_qps[int];
    int qp0_sent;
    int resource_nacks;
    int acks_dropped;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side == 0) begin
        if (f.opcode <= OP_READ_RESP && f.dqpn == 0) qp0_sent++;
        if (f.opcode == OP_ACK && f.data[f.th+TH_OFF_ACK_NACK] == 8'(NACK_RESOURCE)) resource_nacks++;
        return;
      end
      if (f.opcode == OP_ACK && f.dqpn == 0 && drop_acks) begin
        f.drop = 1;
        acks_dropped++;
        return;
      end
      if (!hold || f.opcode > OP_READ_RESP || !receiver.exists(f.dqpn) || f.moff == 0) return;
      f.extra_delay = HOLD_FOREVER;
      held.push_back(f);
      held_qps[f.dqpn] = 1;
    endfunction

    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 1 || f.opcode > OP_READ_RESP || !receiver.exists(f.dqpn) || f.moff != 0) return;
      first_seen[f.dqpn] = 1;
    endfunction

    function void release_all(int gap);
      foreach (held[i]) held[i].t_ready = tb_cycle + longint'(gap * i);
      held.delete();
      hold = 0;
    endfunction
  endclass

  // COMMON STEPS
  function automatic void count_finding(ref int findings, input string who, input string text);
    $display("%s: finding: %s", who, text);
    findings++;
  endfunction

  // CQs, create and RTR on both sides of a pair, with the generations each will have in RTS as rgen
  task automatic pair_to_rtr(jsl_tb_env env, jsl_tb_qp q[2], output bit [7:0] start_gen[2]);
    bit [7:0] gen;
    int state;
    for (int s = 0; s < 2; s++) begin
      jsl_tb_cq scq = env.new_cq(s);
      jsl_tb_cq rcq = env.new_cq(s);
      env.sw[s].cq_write(scq);
      env.sw[s].cq_write(rcq);
      env.sw[s].cq_list.push_back(scq.index);
      env.sw[s].cq_list.push_back(rcq.index);
      q[s].send_cq = scq.index;
      q[s].recv_cq = rcq.index;
      env.sw[s].qp_query(q[s].qpn, state, start_gen[s]);
      if (state != QPS_NONE) tb_fail(env.sw[s].who(), $sformatf("QP %0d in state %0d before create", q[s].qpn, state));
    end
    for (int s = 0; s < 2; s++) q[s].gen = start_gen[1-s] + 8'd3;
    for (int s = 0; s < 2; s++) begin
      env.sw[s].qp_args(q[s], QPS_RESET);
      env.sw[s].command_ok(CMD_QP_CREATE, q[s].qpn, 13, gen);
      env.sw[s].qp_args(q[s], QPS_RTR);
      env.sw[s].command_ok(CMD_QP_MODIFY, q[s].qpn, 13, gen);
      env.sw[s].apb.write(R_RQ_DB, {4'd0, 12'(q[s].qpn), 16'(1 << q[s].rq_log2)});
      q[s].rq_pi = 1 << q[s].rq_log2;
    end
  endtask

  // ARGUMENTS BEHIND A HARDWARE ERROR
  // B sends a Write to A's held QP, whose placement write A's host answers late, and then a Write under a bad
  // key. Its fatal NACK moves the QP to ERROR at A, and that QP_ERROR is done only after the late write
  // response, so the engine stays busy. The bad packet is held in the fabric until A has taken the placement
  // write's data, so the wait does not depend on the host latency. Returns ARGS_LAG cycles after the bad
  // packet reached A.
  task automatic arm_error(jsl_tb_env env, bad_key_watch watch, int qpn, string who);
    jsl_tb_msg good;
    jsl_tb_msg bad;
    longint unsigned deadline;
    for (int p = 0; p < 2; p++) env.axi[p].wr_extra = HOLD_RESPONSE;
    watch.qpn = qpn;
    watch.kept = null;
    watch.t_bad = 0;
    env.post(good, 1, qpn, OP_WRITE, 256, 0, 0, 0);
    env.post(bad, 1, qpn, OP_WRITE, 64, 0, 0, 1, 0, PREDICT_NONE, BAD_RKEY);
    env.model.may_fail_sends(1, qpn, ST_REMOTE_PROT);
    deadline = tb_cycle + 20000;
    while (good.bytes_seen != good.len || watch.kept == null) begin
      if (tb_cycle >= deadline)
        tb_fail(who, $sformatf("QP %0d: %0d of %0d bytes of the placement write taken at A, bad packet %s", qpn,
                               good.bytes_seen, good.len, (watch.kept == null) ? "not sent" : "held"));
      env.cycles(1);
    end
    watch.kept.t_ready = tb_cycle;
    deadline = tb_cycle + 20000;
    while (watch.t_bad == 0) begin
      if (tb_cycle >= deadline) tb_fail(who, $sformatf("the packet under the bad key of QP %0d never reached A", qpn));
      env.cycles(4);
    end
    while (tb_cycle < watch.t_bad + ARGS_LAG) env.cycles(1);
  endtask

  // CMD, then the later arguments while busy. A round in which busy has cleared by then shows nothing.
  task automatic race_command(jsl_tb_env env, cmd_op_e op, int index, bit [31:0] first[$], bit [31:0] late[$],
                              string who, output int result, output bit [7:0] gen, output longint unsigned took);
    bit [31:0] value;
    longint unsigned t_cmd;
    jsl_tb_sw sw = env.sw[0];
    foreach (first[i]) sw.apb.write(R_CMD_ARG0 + 16'(4 * i), first[i]);
    sw.apb.write(R_CMD, {2'b00, 14'(index), 12'd0, 4'(op)});
    t_cmd = tb_cycle;
    foreach (late[i]) if (late[i] != first[i]) sw.apb.write(R_CMD_ARG0 + 16'(4 * i), late[i]);
    sw.forget_args();
    sw.apb.read(R_CMD_STATUS, value);
    if (!value[0])
      tb_fail(who, $sformatf("%s on %0d done within %0d cycles, before its arguments were rewritten, so nothing waited in the engine",
                             op.name(), index, tb_cycle - t_cmd));
    while (value[0]) begin
      if (tb_cycle - t_cmd > 40000) tb_fail(who, $sformatf("%s on %0d still busy", op.name(), index));
      sw.apb.read(R_CMD_STATUS, value);
    end
    took = tb_cycle - t_cmd;
    result = int'(value[7:4]);
    gen = value[15:8];
  endtask

  // QP_MODIFY of A's QP to RTS with one peer QPN, rewritten to another while the command waits behind the error
  task automatic modify_round(jsl_tb_env env, guard_obs guard, bad_key_watch watch, int round, string who);
    jsl_tb_qp q[2];
    bit [7:0] start_gen[2];
    bit [7:0] gen;
    bit [31:0] first[$];
    bit [31:0] late[$];
    jsl_tb_msg list[$];
    jsl_tb_msg m;
    int result;
    longint unsigned took;
    int qpn = ARGS_QPN + round;
    int taken = RQPN_TAKEN + round;
    int held = HELD_QPN + round;
    jsl_tb_qp xa;
    jsl_tb_qp xb;
    env.connect_pair(held, 24'h010000 + 24'(round * 'h100), 24'h020000, xa, xb);
    q[0] = env.new_qp(0, qpn, taken, 24'h030000 + 24'(round * 'h100), 24'h040000);
    q[1] = env.new_qp(1, taken, qpn, 24'h040000, 24'h030000 + 24'(round * 'h100));
    pair_to_rtr(env, q, start_gen);
    env.sw[1].qp_args(q[1], QPS_RTS);
    env.sw[1].command_ok(CMD_QP_MODIFY, taken, 13, gen);

    arm_error(env, watch, held, who);
    env.sw[0].qp_args(q[0], QPS_RTS);
    foreach (env.sw[0].args[i]) if (i < 13) first.push_back(env.sw[0].args[i]);
    late = first;
    late[2] = {q[0].gen, 24'(RQPN_LATE + round)};
    race_command(env, CMD_QP_MODIFY, qpn, first, late, who, result, gen, took);
    for (int p = 0; p < 2; p++) env.axi[p].wr_extra = 0;
    $display("%s: round %0d, QP_MODIFY of QP %0d to RTS busy for %0d cycles behind the error of QP %0d", who, round,
             qpn, took, held);
    if (result != 0) tb_fail(who, $sformatf("QP_MODIFY of QP %0d to RTS returned result %0d", qpn, result));
    if (gen != start_gen[0] + 8'd3)
      tb_fail(who, $sformatf("QP_MODIFY of QP %0d to RTS gave generation %0d, expected %0d", qpn, gen,
                             start_gen[0] + 8'd3));
    for (int s = 0; s < 2; s++) begin
      q[s].gen = start_gen[s] + 8'd3;
      env.model.qps[s][q[s].qpn] = q[s];
    end
    guard.want_dqpn[qpn & 'h1FF] = taken;
    guard.late_dqpn[qpn & 'h1FF] = RQPN_LATE + round;
    env.sw[0].expect_state(held, QPS_ERROR, 256);

    // Writes both ways, so A's QP sends data and ACKs to its peer
    env.post(m, 0, qpn, OP_WRITE, 2000, 0, 0);
    list.push_back(m);
    env.post(m, 1, taken, OP_WRITE, 2000, 0, 0);
    list.push_back(m);
    wait_sends(env, list, 100000, who);
  endtask

  function automatic void mr_arg_list(addr_t base, addr_t len, int rights, int tag, ref bit [31:0] out[$]);
    out = '{{25'd0, 3'(rights), 4'd1}, 32'(tag) & 32'h3FFFF, 32'(MR_PD), base[31:0], base[63:32], len[31:0],
            {16'd0, len[47:32]}};
  endfunction

  // MR_WRITE of one entry, its arguments rewritten for another entry while it waits behind the error
  task automatic mr_round(jsl_tb_env env, bad_key_watch watch, int round, string who);
    jsl_tb_qp xa;
    jsl_tb_qp xb;
    jsl_tb_qp ok_a;
    jsl_tb_qp ok_b;
    jsl_tb_qp bad_a;
    jsl_tb_qp bad_b;
    jsl_tb_msg good;
    jsl_tb_msg bad;
    jsl_tb_msg list[$];
    bit [31:0] first[$];
    bit [31:0] late[$];
    bit [7:0] gen;
    int result;
    longint unsigned took;
    int entry = MR_ENTRY + round;
    int held = HELD_QPN + MODIFY_ROUNDS + round;
    int tag = 'h200 + round;
    int other_tag = 'h300 + round;
    bit [31:0] key = {18'(tag), 14'(entry)};
    addr_t base = env.sw[0].alloc(MR_SIZE, 0);
    addr_t other_base = env.sw[0].alloc(MR_SIZE, 0);
    env.connect_pair(held, 24'h050000 + 24'(round * 'h100), 24'h060000, xa, xb);
    env.connect_pair(MR_QPN + 2 * round, 24'h070000, 24'h080000 + 24'(round * 'h100), ok_a, ok_b);
    env.connect_pair(MR_QPN + 2 * round + 1, 24'h090000, 24'h0A0000 + 24'(round * 'h100), bad_a, bad_b);

    arm_error(env, watch, held, who);
    mr_arg_list(base, MR_SIZE, 3'b111, tag, first);
    mr_arg_list(other_base, MR_OTHER_LEN, 3'b101, other_tag, late);
    race_command(env, CMD_MR_WRITE, entry, first, late, who, result, gen, took);
    for (int p = 0; p < 2; p++) env.axi[p].wr_extra = 0;
    $display("%s: round %0d, MR_WRITE of entry %0d busy for %0d cycles behind the error of QP %0d", who, round, entry,
             took, held);
    if (result != 0) tb_fail(who, $sformatf("MR_WRITE of entry %0d returned result %0d", entry, result));
    env.sw[0].expect_state(held, QPS_ERROR, 256);

    // a Write into the region written before CMD is placed, one into the later region is refused
    env.post(good, 1, ok_b.qpn, OP_WRITE, 3000, 0, 0, 1, base + addr_t'(512), PREDICT_ALLOW, key);
    good.any_end = 1;
    env.model.qps[1][ok_b.qpn].fail_status = ST_REMOTE_PROT;
    env.post(bad, 1, bad_b.qpn, OP_WRITE, 300, 0, 0, 1, other_base + addr_t'(512), PREDICT_NONE, key);
    bad.send_status = ST_REMOTE_PROT;
    bad.any_end = 1;
    env.model.qps[1][bad_b.qpn].fail_status = ST_REMOTE_PROT;
    list.push_back(good);
    list.push_back(bad);
    wait_sends(env, list, 100000, who);
    env.sw[0].expect_state(bad_a.qpn, QPS_ERROR, 256);
    if (good.cqe_status[0] != int'(ST_OK) || good.bytes_seen != good.len)
      tb_fail(who, $sformatf("a Write under key 0x%08x into the region written before CMD completed with status %0d and placed %0d of %0d bytes, so entry %0d took the arguments written while it was busy",
                             key, good.cqe_status[0], good.bytes_seen, good.len, entry));
    if (bad.cqe_status[0] != int'(ST_REMOTE_PROT) || bad.bytes_seen != 0)
      tb_fail(who, $sformatf("a Write under key 0x%08x into the region written while busy completed with status %0d and placed %0d bytes",
                             key, bad.cqe_status[0], bad.bytes_seen));
  endtask

  // The arguments of a command are taken with its CMD write, so software may write the next ones while it is
  // busy. Here the command waits in A's engine behind a hardware error, and the arguments rewritten meanwhile
  // must not be used: the QP keeps the peer QPN written first, and the MR entry the region, length, rights
  // and tag written first.
  task automatic test_cmd_args_held(jsl_tb_env env);
    bad_key_watch watch = new();
    guard_obs guard;
    bit [31:0] errors0;
    bit [31:0] errors1;
    string who = "cmd_args_held";
    start(env);
    guard = add_guard(env, who);
    env.fabric[1].hooks.push_back(watch);
    env.sw[0].read_counter(int'(CNT_QP_ERRORS), errors0);
    for (int round = 0; round < MODIFY_ROUNDS; round++) modify_round(env, guard, watch, round, who);
    for (int round = 0; round < MR_ROUNDS; round++) mr_round(env, watch, round, who);
    env.wait_done(200000);
    env.sw[0].read_counter(int'(CNT_QP_ERRORS), errors1);
    // the held QPs, and the QPs whose Writes into the later region were refused
    if (errors1 - errors0 != MODIFY_ROUNDS + 2 * MR_ROUNDS)
      tb_fail(who, $sformatf("A counts %0d QP errors, expected %0d", errors1 - errors0, MODIFY_ROUNDS + 2 * MR_ROUNDS));
    env.finish();
  endtask

  // TABLE INDEXES OF THE REDUCED BUILD
  // A CQ_WRITE, MR_WRITE and PEER_WRITE one past the last entry of A's tables get result 3 and change no entry.
  // CQ 0 of A holds the send CQEs of one QP, MR entry 0 is invalid, and peer 0 is B over IPv4 without a tag.
  // The commands carry another CQ base, a valid MR entry and B's IPv6 address with a tag, which an entry they
  // wrapped onto would take.
  task automatic test_cmd_index_range(jsl_tb_env env);
    shared_cqs cqs = new();
    guard_obs guard;
    jsl_tb_cq cq0 = new();
    jsl_tb_cq cq;
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_qp mr_a;
    jsl_tb_qp mr_b;
    jsl_tb_msg list[$];
    jsl_tb_msg m;
    jsl_tb_msg probe;
    bit [7:0] gen;
    int result;
    int findings = 0;
    addr_t region;
    bit [31:0] full0;
    bit [31:0] full1;
    longint unsigned deadline;
    string who = "cmd_index_range";
    if (CQ_NUM_P == CQ_NUM || MR_NUM_P == MR_NUM || PEER_NUM_P == PEER_NUM)
      tb_fail(who, "runs at the reduced table sizes only (tb_reduced.f)");
    start(env);
    guard = add_guard(env, who);

    // CQ 0 OF A AT ITS OWN BASE
    cq0.side = 0;
    cq0.index = 0;
    cq0.base = RANGE_CQ_BASE;
    cq0.log2 = RANGE_CQ_LOG2;
    env.model.cqs[0][0] = cq0;
    env.model.mark_cq(0, cq0);
    env.next_cq[0] = 1;
    env.sw[0].cq_write(cq0);
    env.sw[0].cq_list.push_back(0);
    cqs.send_cq[0].push_back(0);
    for (int s = 0; s < 2; s++) begin
      for (int k = (s == 0) ? 1 : 0; k < 2; k++) begin
        cq = make_cq(env, s, 7);
        env.sw[s].cq_write(cq);
        env.sw[s].cq_list.push_back(cq.index);
        if (k == 0) cqs.send_cq[s].push_back(cq.index);
        else cqs.recv_cq[s].push_back(cq.index);
      end
    end
    a = env.new_qp(0, RANGE_QPN, RANGE_QPN, 24'h00C000, 24'h00D000);
    b = env.new_qp(1, RANGE_QPN, RANGE_QPN, 24'h00D000, 24'h00C000);
    connect_shared(env, cqs, a, b);
    mr_a = env.new_qp(0, RANGE_MR_QPN, RANGE_MR_QPN, 24'h00E000, 24'h00F000);
    mr_b = env.new_qp(1, RANGE_MR_QPN, RANGE_MR_QPN, 24'h00F000, 24'h00E000);
    connect_shared(env, cqs, mr_a, mr_b);

    // slots 0 and 1
    for (int n = 0; n < 2; n++) begin
      env.post(m, 0, RANGE_QPN, OP_WRITE_IMM, 100 + 50 * n, 0, 0);
      list.push_back(m);
    end
    wait_sends(env, list, 100000, who);
    if (cq0.wr_count != 2) tb_fail(who, $sformatf("CQ 0 of A holds %0d CQEs, expected 2", cq0.wr_count));

    // ONE PAST THE LAST ENTRY OF EACH TABLE
    env.sw[0].args[0] = {19'd0, 5'd0, 6'd0, 1'b0, 1'b1};
    env.sw[0].args[1] = RANGE_LATE_BASE[31:0];
    env.sw[0].args[2] = RANGE_LATE_BASE[63:32];
    env.sw[0].command(CMD_CQ_WRITE, CQ_NUM_P, 3, result, gen);
    if (result != 3)
      count_finding(findings, who, $sformatf("CQ_WRITE of index %0d returned result %0d, expected 3", CQ_NUM_P, result));

    // entry 0 is written invalid first, so a write that wraps onto it shows
    region = env.sw[0].alloc(MR_SIZE, 0);
    begin
      bit [31:0] entry[$];
      mr_arg_list(region, MR_SIZE, 3'b111, RANGE_MR_TAG, entry);
      foreach (entry[i]) env.sw[0].args[i] = entry[i];
    end
    env.sw[0].args[0][0] = 1'b0;
    env.sw[0].command(CMD_MR_WRITE, 0, 7, result, gen);
    if (result != 0) tb_fail(who, $sformatf("MR_WRITE of entry 0 as invalid returned result %0d", result));
    env.sw[0].args[0][0] = 1'b1;
    env.sw[0].command(CMD_MR_WRITE, MR_NUM_P, 7, result, gen);
    if (result != 3)
      count_finding(findings, who, $sformatf("MR_WRITE of index %0d returned result %0d, expected 3", MR_NUM_P, result));

    env.sw[0].args[0] = {29'd0, 1'b1, 1'b1, 1'b1};
    env.sw[0].args[1] = env.sw[1].mac[31:0];
    env.sw[0].args[2] = {16'd0, env.sw[1].mac[47:32]};
    env.sw[0].args[3] = 32'h0000_0064;
    for (int i = 0; i < 4; i++) env.sw[0].args[4+i] = env.sw[1].ip6[32*i+:32];
    env.sw[0].command(CMD_PEER_WRITE, PEER_NUM_P, 8, result, gen);
    if (result != 3)
      count_finding(findings, who, $sformatf("PEER_WRITE of index %0d returned result %0d, expected 3", PEER_NUM_P,
                                             result));

    // CQ 0 GOES ON AT SLOT 2, FROM PEER 0
    guard.bad_lo = RANGE_LATE_BASE;
    guard.bad_hi = RANGE_LATE_BASE + 64'h1000;
    guard.bad_what = $sformatf("the base given to the CQ_WRITE of index %0d, which replaced CQ 0 (%0d findings above)",
                               CQ_NUM_P, findings);
    guard.plain_ip4 = 1;
    env.sw[0].read_counter(int'(CNT_CQ_FULL), full0);
    for (int n = 0; n < 3; n++) env.post(m, 0, RANGE_QPN, OP_WRITE_IMM, 200 + 10 * n, 0, 0);
    deadline = tb_cycle + 100000;
    while (cq0.wr_count < 5) begin
      if (tb_cycle >= deadline) begin
        env.sw[0].read_counter(int'(CNT_CQ_FULL), full1);
        tb_fail(who, $sformatf({"CQ 0 of A took %0d of the 3 later CQEs, and %0d retirements were held by a full CQ, ",
                                "so the CQ_WRITE of index %0d reached CQ 0 (%0d findings above)"}, cq0.wr_count - 2,
                               full1 - full0, CQ_NUM_P, findings));
      end
      env.cycles(64);
    end

    // ENTRY 0 STILL INVALID
    env.post(probe, 1, RANGE_MR_QPN, OP_WRITE, 128, 0, 0, 1, region + addr_t'(256), PREDICT_ALLOW,
             {18'(RANGE_MR_TAG), 14'd0});
    probe.any_end = 1;
    env.model.qps[1][RANGE_MR_QPN].fail_status = ST_REMOTE_PROT;
    list.delete();
    list.push_back(probe);
    wait_sends(env, list, 100000, who);
    if (probe.cqe_status[0] != int'(ST_REMOTE_PROT) || probe.bytes_seen != 0)
      count_finding(findings, who, $sformatf({"a Write under the key of MR entry 0 completed with status %0d and ",
                                              "placed %0d bytes, so the MR_WRITE of index %0d reached entry 0"},
                                             probe.cqe_status[0], probe.bytes_seen, MR_NUM_P));
    env.wait_done(200000);
    if (findings != 0) tb_fail(who, $sformatf("%0d findings, listed above", findings));
    env.finish();
  endtask

  // QP ARGUMENTS OF THE REDUCED BUILD
  typedef enum {
    FIELD_RECV_CQ,
    FIELD_SEND_CQ,
    FIELD_PEER
  } qp_field_e;

  typedef struct {
    qp_field_e field;
    int value;
  } arg_case_t;

  // Fails at once on a host write of A into a listed range, and on a frame of a listed QP of A whose
  // IP version or tag is not that of its own peer.
  class arg_guard extends guard_obs;
    addr_t range_lo[$];
    addr_t range_hi[$];
    string range_what[$];
    bit [1:0] family[int];  // {ipv6, tag} by sending QP of A
    int family_peer[int];
    int findings;

    function void watch(addr_t lo, addr_t hi, string what);
      range_lo.push_back(lo);
      range_hi.push_back(hi);
      range_what.push_back(what);
    endfunction

    function void unwatch();
      range_lo.delete();
      range_hi.delete();
      range_what.delete();
    endfunction

    virtual function void on_wbeat(int side, addr_t beat_addr, logic [AXI_DW-1:0] data, logic [AXI_SW-1:0] strb);
      if (side == 0 && strb != '0)
        foreach (range_lo[i])
          if (beat_addr >= range_lo[i] && beat_addr < range_hi[i])
            tb_fail(who, $sformatf("A wrote to 0x%0h, %s (%0d findings above)", beat_addr, range_what[i], findings));
      super.on_wbeat(side, beat_addr, data, strb);
    endfunction

    virtual function void on_egress(int side, jsl_tb_frame f);
      int q = (f.sport >> 5) & 'h1FF;
      if (side == 0 && family.exists(q) && {f.ipv6, f.vlan} != family[q])
        tb_fail(who, $sformatf("QP %0d of A sent opcode %0d with IPv6 %0d and tag %0d, peer %0d has IPv6 %0d and tag %0d (%0d findings above)",
                               q, f.opcode, f.ipv6, f.vlan, family_peer[q], family[q][1], family[q][0], findings));
      super.on_egress(side, f);
    endfunction
  endclass

  class dqpn_count extends jsl_tb_hook;
    int delivered[int];  // frames of B handed to A's MAC, by dqpn

    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 1) return;
      if (delivered.exists(f.dqpn)) delivered[f.dqpn]++;
      else delivered[f.dqpn] = 1;
    endfunction

    function int count(int qpn);
      return delivered.exists(qpn) ? delivered[qpn] : 0;
    endfunction
  endclass

  function automatic string case_text(arg_case_t c);
    case (c.field)
      FIELD_RECV_CQ: return $sformatf("recv_cq %0d", c.value);
      FIELD_SEND_CQ: return $sformatf("send_cq %0d", c.value);
      default: return $sformatf("peer %0d", c.value);
    endcase
  endfunction

  // each field at the table size and at the top value of its field
  function automatic void arg_cases(ref arg_case_t list[$]);
    list = '{'{FIELD_SEND_CQ, CQ_NUM_P}, '{FIELD_PEER, PEER_NUM_P}, '{FIELD_RECV_CQ, 255}, '{FIELD_SEND_CQ, 255},
             '{FIELD_PEER, 1023}, '{FIELD_RECV_CQ, CQ_NUM_P}};
  endfunction

  function automatic void set_field(jsl_tb_sw sw, arg_case_t c);
    case (c.field)
      FIELD_RECV_CQ: sw.args[3][31:24] = 8'(c.value);
      FIELD_SEND_CQ: sw.args[1][23:16] = 8'(c.value);
      default: sw.args[1][9:0] = 10'(c.value);
    endcase
  endfunction

  function automatic jsl_tb_cq index_cq(jsl_tb_env env, int s, int index, addr_t base, int log2);
    jsl_tb_cq cq = new();
    cq.side = s;
    cq.index = index;
    cq.base = base;
    cq.log2 = log2;
    env.model.cqs[s][index] = cq;
    env.model.mark_cq(s, cq);
    return cq;
  endfunction

  task automatic add_cq(jsl_tb_env env, jsl_tb_cq cq);
    env.sw[cq.side].cq_write(cq);
    env.sw[cq.side].cq_list.push_back(cq.index);
  endtask

  // a command of A whose result is counted as a finding, so every case shows before the traffic fails
  task automatic arg_command(jsl_tb_env env, cmd_op_e op, jsl_tb_qp q, qp_state_e target, int want, bit or_illegal,
                             ref int findings, input string what, input string who, output bit [7:0] gen);
    int result;
    env.sw[0].command(op, q.qpn, 13, result, gen);
    if (result != want && !(or_illegal && result == 1))
      count_finding(findings, who, $sformatf("%s of QP %0d to %s with %s returned result %0d, expected %0d%s",
                                             op.name(), q.qpn, target.name(), what, result, want,
                                             or_illegal ? " or 1" : ""));
  endtask

  task automatic expect_qp(jsl_tb_env env, int qpn, qp_state_e want, bit [7:0] want_gen, ref int findings,
                           input string after, input string who);
    int state;
    bit [7:0] gen;
    env.sw[0].qp_query(qpn, state, gen);
    if (state != int'(want) || gen != want_gen)
      count_finding(findings, who, $sformatf("QP %0d in state %0d with generation %0d after %s, expected %s with %0d",
                                             qpn, state, gen, after, want.name(), want_gen));
  endtask

  // Each case must get its own result and leave the QP's state and generation as they were.
  task automatic refuse_cases(jsl_tb_env env, cmd_op_e op, jsl_tb_qp q, qp_state_e target, qp_state_e held,
                              bit [7:0] held_gen, bit or_illegal, ref int findings, input string who);
    arg_case_t list[$];
    bit [7:0] gen;
    arg_cases(list);
    foreach (list[i]) begin
      env.sw[0].qp_args(q, target);
      set_field(env.sw[0], list[i]);
      arg_command(env, op, q, target, 3, or_illegal, findings, case_text(list[i]), who, gen);
      expect_qp(env, q.qpn, held, held_gen, findings, $sformatf("%s with %s", op.name(), case_text(list[i])), who);
    end
  endtask

  // every drop counter of A still, but QP_STATE by the frames of B handed to A
  task automatic expect_state_drops(jsl_tb_env env, int frames, ref int findings, input string what, input string who);
    int moves;
    int want;
    drop_e cause;
    for (int id = 1; id < DROP_CAUSES; id++) begin
      cause = drop_e'(id);
      want = (cause == DROP_QP_STATE) ? frames : 0;
      env.sw[0].counter_moves(id, moves);
      if (moves != want)
        count_finding(findings, who, $sformatf("%s: A's drop counter %0d (%s) moved by %0d, expected %0d", what, id,
                                               cause.name(), moves, want));
    end
  endtask

  task automatic wait_frames(jsl_tb_env env, dqpn_count hook, int qpn, string who);
    longint unsigned deadline = tb_cycle + 20000;
    while (hook.count(qpn) == 0) begin
      if (tb_cycle >= deadline) tb_fail(who, $sformatf("B sent nothing to QP %0d of A", qpn));
      env.cycles(16);
    end
    wait_delivered(env, 0);
    env.cycles(ARG_SETTLE);
  endtask

  // A QP_CREATE or QP_MODIFY whose recv_cq, send_cq or peer is at or beyond the reduced table size gets
  // result 3 and changes nothing, so the QP keeps its state and generation. A's CQ 0 has a ring of its own
  // that no QP names until the end, and its peer 1 is B over IPv6 with a tag, so a CQ index that wrapped
  // onto CQ 0 or a peer index that wrapped onto peer 0 shows in host memory or on A's egress.
  task automatic test_qp_arg_range(jsl_tb_env env);
    arg_guard guard = new();
    dqpn_count hook = new();
    arg_case_t list[$];
    jsl_tb_cq cq0;
    jsl_tb_cq cq;
    jsl_tb_qp base_qp;
    jsl_tb_qp a;
    jsl_tb_qp a_cmd;  // A's QP 4 as its commands carry it, with B's generation as rgen
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_msg probe;
    jsl_tb_msg sends[$];
    bit [7:0] gen;
    bit [7:0] a_gen;
    bit [7:0] b_gen;
    int state;
    int findings = 0;
    int edge_cq = CQ_NUM_P - 1;
    int edge_peer = PEER_NUM_P - 1;
    int a_cqs[4];
    int b_cq[2];
    int frames;
    addr_t region;
    bit [31:0] key = {18'(ARG_MR_TAG), 14'd0};
    string who = "qp_arg_range";
    if (CQ_NUM_P == CQ_NUM || PEER_NUM_P == PEER_NUM)
      tb_fail(who, "runs at the reduced table sizes only (tb_reduced.f)");
    start(env);
    guard.model = env.model;
    guard.who = who;
    foreach (env.axi[p]) env.axi[p].obs = guard;
    foreach (env.fabric[s]) env.fabric[s].obs = guard;
    env.fabric[1].hooks.push_back(hook);

    // TABLES OF BOTH SIDES
    cq0 = index_cq(env, 0, 0, RANGE_CQ_BASE, RANGE_CQ_LOG2);
    add_cq(env, cq0);
    a_cqs = '{ARG_SEND_CQ, ARG_MODIFY_SEND_CQ, ARG_MODIFY_RECV_CQ, edge_cq};
    foreach (a_cqs[i]) begin
      cq = index_cq(env, 0, a_cqs[i], CQ_REGION + addr_t'(a_cqs[i]) * 64'h10_0000, 7);
      add_cq(env, cq);
    end
    for (int k = 0; k < 2; k++) begin
      cq = make_cq(env, 1, 7);
      add_cq(env, cq);
      b_cq[k] = cq.index;
    end
    env.sw[0].peer_write(edge_peer, env.sw[1].mac, 0, {96'd0, env.sw[1].ip4}, 1, ARG_EDGE_TCI);
    region = env.sw[0].alloc(ARG_MR_LEN, 0);
    env.sw[0].mr_write(0, region, ARG_MR_LEN, MR_PD, 3'b111, ARG_MR_TAG);
    guard.watch(cq0.base, cq0.base + addr_t'(CQE_BYTES << cq0.log2),
                $sformatf("the ring of CQ 0, which no QP names, so an index at or beyond %0d wrapped onto it", CQ_NUM_P));
    guard.watch(region, region + addr_t'(ARG_MR_LEN), "the region of MR 0, which only the Write to QP 5 in NONE targets");

    // QP_CREATE, ONE FIELD AT A TIME
    base_qp = env.new_qp(0, ARG_CREATE_QPN, ARG_CREATE_QPN, 24'h001000, 24'h002000);
    base_qp.peer = 0;
    base_qp.send_cq = ARG_SEND_CQ;
    base_qp.recv_cq = ARG_SEND_CQ;
    arg_cases(list);
    foreach (list[i]) begin
      base_qp.qpn = ARG_CREATE_QPN + i;
      env.sw[0].qp_query(base_qp.qpn, state, a_gen);
      env.sw[0].qp_args(base_qp, QPS_RESET);
      set_field(env.sw[0], list[i]);
      arg_command(env, CMD_QP_CREATE, base_qp, QPS_RESET, 3, 0, findings, case_text(list[i]), who, gen);
      expect_qp(env, base_qp.qpn, QPS_NONE, a_gen, findings, $sformatf("QP_CREATE with %s", case_text(list[i])), who);
    end

    // QP 5 WITH RECV_CQ AT THE TABLE SIZE, AND A WRITE_IMM TO IT
    a = env.new_qp(0, ARG_FULL_QPN, ARG_FULL_QPN, 24'h003000, 24'h004000);
    b = env.new_qp(1, ARG_FULL_QPN, ARG_FULL_QPN, 24'h004000, 24'h003000);
    a.peer = 0;
    a.send_cq = ARG_SEND_CQ;
    a.recv_cq = CQ_NUM_P;
    b.send_cq = b_cq[0];
    b.recv_cq = b_cq[1];
    env.sw[0].qp_query(ARG_FULL_QPN, state, a_gen);
    env.sw[1].qp_query(ARG_FULL_QPN, state, b_gen);
    a.gen = b_gen + 8'd3;
    env.sw[0].qp_args(a, QPS_RESET);
    arg_command(env, CMD_QP_CREATE, a, QPS_RESET, 3, 0, findings, case_text('{FIELD_RECV_CQ, CQ_NUM_P}), who, gen);
    // The index check comes before the transition check (Results), so a QP in NONE gets result 3 here too.
    env.sw[0].qp_args(a, QPS_RTR);
    arg_command(env, CMD_QP_MODIFY, a, QPS_RTR, 3, 0, findings, case_text('{FIELD_RECV_CQ, CQ_NUM_P}), who, gen);
    env.sw[0].qp_args(a, QPS_RTS);
    arg_command(env, CMD_QP_MODIFY, a, QPS_RTS, 3, 0, findings, case_text('{FIELD_RECV_CQ, CQ_NUM_P}), who, gen);
    expect_qp(env, ARG_FULL_QPN, QPS_NONE, a_gen, findings, "its QP_CREATE and QP_MODIFY with recv_cq 8", who);

    b.gen = a_gen + 8'd3;
    bring_side(env, b, 1, 256);
    a.gen = a_gen + 8'd3;
    b.gen = b_gen + 8'd3;
    env.model.qps[0][ARG_FULL_QPN] = a;
    env.model.qps[1][ARG_FULL_QPN] = b;
    env.sw[0].snapshot_counters();
    env.post(m, 1, ARG_FULL_QPN, OP_WRITE_IMM, 8, 0, 0, 0, region + addr_t'(256), PREDICT_NONE, key);
    env.model.drop_recv(m);
    m.send_status = ST_FLUSH;
    guard.findings = findings;
    env.ring(1, ARG_FULL_QPN);
    wait_frames(env, hook, ARG_FULL_QPN, who);
    frames = hook.count(ARG_FULL_QPN);
    expect_state_drops(env, frames, findings, "Write to QP 5 in NONE", who);
    env.sw[1].modify_error(b);
    sends.push_back(m);
    wait_sends(env, sends, 100000, who);
    expect_qp(env, ARG_FULL_QPN, QPS_NONE, a_gen, findings, "the Write to it", who);
    if (cq0.wr_count != 0) tb_fail(who, $sformatf("CQ 0 of A took %0d CQEs, expected none", cq0.wr_count));
    for (int i = 0; i < CQE_BYTES << cq0.log2; i++)
      if (env.model.mem[0].rd(cq0.base + addr_t'(i)) != 8'd0)
        tb_fail(who, $sformatf("byte %0d of CQ 0's ring is 0x%02x, expected 0 as no CQE was written", i,
                               env.model.mem[0].rd(cq0.base + addr_t'(i))));
    $display("%s: QP 5 in NONE, %0d frames of B dropped QP_STATE, CQ 0 empty at cycle %0d", who, frames, tb_cycle);

    // QP_MODIFY OF A LEGAL QP, IN RESET AND IN RTR
    // B is told A's generation in RTR, because A's QP 4 stays there.
    a = env.new_qp(0, ARG_MODIFY_QPN, ARG_MODIFY_QPN, 24'h005000, 24'h006000);
    b = env.new_qp(1, ARG_MODIFY_QPN, ARG_MODIFY_QPN, 24'h006000, 24'h005000);
    a.peer = 1;
    a.send_cq = ARG_MODIFY_SEND_CQ;
    a.recv_cq = ARG_MODIFY_RECV_CQ;
    b.peer = 1;
    b.send_cq = b_cq[0];
    b.recv_cq = b_cq[1];
    b.timeout_us = ARG_TIMEOUT_US;
    env.sw[0].qp_query(ARG_MODIFY_QPN, state, a_gen);
    env.sw[1].qp_query(ARG_MODIFY_QPN, state, b_gen);
    a_cmd = new a;
    a_cmd.gen = b_gen + 8'd3;
    env.sw[0].qp_args(a_cmd, QPS_RESET);
    arg_command(env, CMD_QP_CREATE, a_cmd, QPS_RESET, 0, 0, findings, "legal arguments", who, gen);
    refuse_cases(env, CMD_QP_MODIFY, a_cmd, QPS_RTR, QPS_RESET, a_gen + 8'd1, 0, findings, who);

    b.gen = a_gen + 8'd2;
    bring_side(env, b, 1, 256);
    a.gen = a_gen + 8'd2;
    b.gen = b_gen + 8'd3;
    env.model.qps[0][ARG_MODIFY_QPN] = a;
    env.model.qps[1][ARG_MODIFY_QPN] = b;
    guard.family[ARG_MODIFY_QPN] = 2'b11;
    guard.family_peer[ARG_MODIFY_QPN] = 1;
    env.sw[0].snapshot_counters();
    guard.findings = findings;
    env.post(probe, 1, ARG_MODIFY_QPN, OP_WRITE_IMM, 100, 0, 0);
    wait_frames(env, hook, ARG_MODIFY_QPN, who);
    frames = hook.count(ARG_MODIFY_QPN);
    expect_state_drops(env, frames, findings, "Write to QP 4 in RESET", who);
    if (probe.bytes_seen != 0 || probe.recv_cqe_seen)
      count_finding(findings, who, $sformatf("the Write to QP 4 in RESET placed %0d bytes", probe.bytes_seen));

    env.sw[0].qp_args(a_cmd, QPS_RTR);
    arg_command(env, CMD_QP_MODIFY, a_cmd, QPS_RTR, 0, 0, findings, "legal arguments", who, gen);
    env.sw[0].apb.write(R_RQ_DB, {4'd0, 12'(ARG_MODIFY_QPN), 16'd256});
    a.rq_pi = 256;
    refuse_cases(env, CMD_QP_MODIFY, a_cmd, QPS_RTS, QPS_RTR, a_gen + 8'd2, 0, findings, who);

    // B's resend and later messages reach QP 4 in RTR, on its own receive CQ and peer
    guard.findings = findings;
    sends.delete();
    sends.push_back(probe);
    env.post(m, 1, ARG_MODIFY_QPN, OP_WRITE_IMM, 300, 0, 0);
    sends.push_back(m);
    env.post(m, 1, ARG_MODIFY_QPN, OP_SEND, 200, 0, 0);
    sends.push_back(m);
    wait_sends(env, sends, 200000, who);
    foreach (sends[i])
      if (!sends[i].recv_cqe_seen)
        count_finding(findings, who, $sformatf("no receive CQE of %s on CQ %0d", sends[i].describe(), a.recv_cq));
    expect_qp(env, ARG_MODIFY_QPN, QPS_RTR, a_gen + 8'd2, findings, "the traffic", who);
    $display("%s: QP 4 held RESET and RTR through %0d refused QP_MODIFYs, %0d frames of B dropped QP_STATE in RESET, %0d messages received in RTR at cycle %0d",
             who, 2 * list.size(), frames, sends.size(), tb_cycle);

    // LAST CQ AND LAST PEER
    a = env.new_qp(0, ARG_EDGE_QPN, ARG_EDGE_QPN, 24'h007000, 24'h008000);
    b = env.new_qp(1, ARG_EDGE_QPN, ARG_EDGE_QPN, 24'h008000, 24'h007000);
    a.peer = edge_peer;
    a.send_cq = edge_cq;
    a.recv_cq = edge_cq;
    b.peer = 0;
    b.send_cq = b_cq[0];
    b.recv_cq = b_cq[1];
    env.sw[0].qp_query(ARG_EDGE_QPN, state, a_gen);
    env.sw[1].qp_query(ARG_EDGE_QPN, state, b_gen);
    b.gen = a_gen + 8'd3;
    bring_side(env, b, 1, 256);
    a.gen = b_gen + 8'd3;
    env.sw[0].qp_args(a, QPS_RESET);
    arg_command(env, CMD_QP_CREATE, a, QPS_RESET, 0, 0, findings, $sformatf("peer, send_cq and recv_cq %0d", edge_cq),
                who, gen);
    env.sw[0].qp_args(a, QPS_RTR);
    arg_command(env, CMD_QP_MODIFY, a, QPS_RTR, 0, 0, findings, $sformatf("peer, send_cq and recv_cq %0d", edge_cq),
                who, gen);
    env.sw[0].apb.write(R_RQ_DB, {4'd0, 12'(ARG_EDGE_QPN), 16'd256});
    a.rq_pi = 256;
    env.sw[0].qp_args(a, QPS_RTS);
    arg_command(env, CMD_QP_MODIFY, a, QPS_RTS, 0, 0, findings, $sformatf("peer, send_cq and recv_cq %0d", edge_cq),
                who, gen);
    expect_qp(env, ARG_EDGE_QPN, QPS_RTS, a_gen + 8'd3, findings, "its QP_CREATE and QP_MODIFY", who);
    a.gen = a_gen + 8'd3;
    b.gen = b_gen + 8'd3;
    env.model.qps[0][ARG_EDGE_QPN] = a;
    env.model.qps[1][ARG_EDGE_QPN] = b;
    guard.family[ARG_EDGE_QPN] = 2'b01;
    guard.family_peer[ARG_EDGE_QPN] = edge_peer;
    guard.findings = findings;
    sends.delete();
    env.post(m, 0, ARG_EDGE_QPN, OP_WRITE_IMM, 500, 0, 0);
    sends.push_back(m);
    env.post(m, 0, ARG_EDGE_QPN, OP_WRITE, 5000, 0, 0);
    sends.push_back(m);
    env.post(m, 1, ARG_EDGE_QPN, OP_WRITE_IMM, 700, 0, 0);
    sends.push_back(m);
    wait_sends(env, sends, 200000, who);

    // CQ 0 STARTS AT SLOT 0
    guard.unwatch();
    a = env.new_qp(0, ARG_CQ0_QPN, ARG_CQ0_QPN, 24'h009000, 24'h00A000);
    b = env.new_qp(1, ARG_CQ0_QPN, ARG_CQ0_QPN, 24'h00A000, 24'h009000);
    a.send_cq = 0;
    a.recv_cq = ARG_SEND_CQ;
    b.send_cq = b_cq[0];
    b.recv_cq = b_cq[1];
    env.sw[0].qp_query(ARG_CQ0_QPN, state, a_gen);
    env.sw[1].qp_query(ARG_CQ0_QPN, state, b_gen);
    a.gen = b_gen + 8'd3;
    b.gen = a_gen + 8'd3;
    fork
      bring_side(env, a, 0, 256);
      bring_side(env, b, 1, 256);
    join
    a.gen = a_gen + 8'd3;
    b.gen = b_gen + 8'd3;
    env.model.qps[0][ARG_CQ0_QPN] = a;
    env.model.qps[1][ARG_CQ0_QPN] = b;
    guard.family[ARG_CQ0_QPN] = 2'b00;
    guard.family_peer[ARG_CQ0_QPN] = 0;
    guard.findings = findings;
    sends.delete();
    for (int n = 0; n < 3; n++) begin
      env.post(m, 0, ARG_CQ0_QPN, OP_WRITE, 64 + 64 * n, 0, 0);
      sends.push_back(m);
    end
    wait_sends(env, sends, 100000, who);
    if (cq0.wr_count != 3) tb_fail(who, $sformatf("CQ 0 of A took %0d CQEs, expected 3", cq0.wr_count));
    for (int i = 3 * CQE_BYTES; i < CQE_BYTES << cq0.log2; i++)
      if (env.model.mem[0].rd(cq0.base + addr_t'(i)) != 8'd0)
        tb_fail(who, $sformatf("byte %0d of CQ 0's ring is 0x%02x past its 3 CQEs", i,
                               env.model.mem[0].rd(cq0.base + addr_t'(i))));

    env.wait_done(200000);
    if (findings != 0) tb_fail(who, $sformatf("%0d findings, listed above", findings));
    env.finish();
  endtask

  // RECEIVE RESERVE
  // A keeps every chunk of its pool for receive windows (RX_RESERVE at or above the pool, +RESERVE), so its
  // QP 0 must wait with a 64 KB Write it cannot start, while one receiver for each chunk gets the first
  // packet of a two-packet Write from B and keeps its window open. B can hold fewer send chunks than A
  // has receivers, so B's senders go in waves, and each wave but the last is destroyed at B once both its
  // packets have left. Afterwards the reserve is lowered, the second packets go on, and QP 0 is served
  // from the chunks that the receivers give back.
  task automatic test_rx_reserve_full(jsl_tb_env env);
    reserve_hook hook = new();
    shared_cqs cqs = new();
    jsl_tb_qp qps[$];
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_msg write0;
    bit [31:0] drops0;
    bit [31:0] drops1;
    bit [31:0] waits0;
    bit [31:0] waits1;
    bit [31:0] no_buf0;
    bit [31:0] no_buf1;
    bit [7:0] gen;
    int reserve = CHUNK_NUM_P;
    int receivers = (CHUNK_NUM_P < QP_NUM_P - 1) ? CHUNK_NUM_P : QP_NUM_P - 1;
    int findings = 0;
    longint unsigned deadline;
    string who = "rx_reserve_full";
    void'($value$plusargs("RESERVE=%d", reserve));
    start(env);
    env.sw[0].apb.write(R_RX_RESERVE, reserve);
    for (int s = 0; s < 2; s++) env.fabric[s].hooks.push_back(hook);
    make_shared_cqs(env, cqs, (CQ_NUM_P / 2 < 32) ? CQ_NUM_P / 2 : 32);

    // QP 0 IN RTS, THE RECEIVERS OF A IN RTR
    a = env.new_qp(0, 0, 0, 24'h100000, 24'h200000);
    b = env.new_qp(1, 0, 0, 24'h200000, 24'h100000);
    a.timeout_us = 1000;
    b.timeout_us = 1000;
    connect_shared(env, cqs, a, b);
    for (int i = 1; i <= receivers; i++) begin
      jsl_tb_qp q[2];
      bit [7:0] start_gen[2];
      int state;
      q[0] = env.new_qp(0, i, i, 24'($urandom), 24'($urandom));
      q[1] = env.new_qp(1, i, i, q[0].recv_psn, q[0].send_psn);
      for (int s = 0; s < 2; s++) begin
        q[s].mtu_log2 = RESERVE_MTU_LOG2;
        q[s].timeout_us = 1000;
      end
      cqs.pick(q);
      for (int s = 0; s < 2; s++) env.sw[s].qp_query(i, state, start_gen[s]);
      q[1].gen = start_gen[0] + 8'd2;
      q[0].gen = start_gen[1] + 8'd3;
      fork
        begin
          env.sw[0].qp_args(q[0], QPS_RESET);
          env.sw[0].command_lazy(CMD_QP_CREATE, i, 13, gen);
          env.sw[0].qp_args(q[0], QPS_RTR);
          env.sw[0].command_lazy(CMD_QP_MODIFY, i, 13, gen);
        end
        bring_side(env, q[1], 1, 0);
      join
      q[0].gen = start_gen[0] + 8'd2;
      q[1].gen = start_gen[1] + 8'd3;
      for (int s = 0; s < 2; s++) env.model.qps[s][i] = q[s];
      hook.receiver[i] = 1;
      qps.push_back(q[1]);
    end
    $display("%s: RX_RESERVE %0d over %0d chunks, QP 0 and %0d receivers up at cycle %0d", who, reserve, CHUNK_NUM_P,
             receivers, tb_cycle);

    // QP 0 ASKS FOR A SEND CHUNK
    env.sw[0].read_counter(int'(DROP_MSG_WINDOW), drops0);
    env.sw[0].read_counter(int'(CNT_CHUNK_WAITS), waits0);
    env.sw[0].read_counter(int'(DROP_NO_BUF), no_buf0);
    env.post(write0, 0, 0, OP_WRITE, RESERVE_LEN, 0, 0);
    deadline = tb_cycle + 20000;
    do begin
      env.cycles(64);
      env.sw[0].read_counter(int'(CNT_CHUNK_WAITS), waits1);
    end while (waits1 == waits0 && hook.qp0_sent == 0 && tb_cycle < deadline);
    $display("%s: QP 0 joined the send queue %0d times and sent %0d packets by cycle %0d", who, waits1 - waits0,
             hook.qp0_sent, tb_cycle);

    // ONE FIRST PACKET FOR EACH RECEIVER, B'S SENDERS IN WAVES
    for (int first = 0; first < receivers; first += RESERVE_WAVE) begin
      int last = (first + RESERVE_WAVE < receivers) ? first + RESERVE_WAVE : receivers;
      for (int i = first; i < last; i++) env.post(m, 1, qps[i].qpn, OP_WRITE, RESERVE_MSG_LEN, 0, 0);
      deadline = tb_cycle + 200000;
      forever begin
        int opened = 0;
        for (int i = first; i < last; i++) if (hook.first_seen.exists(qps[i].qpn) && hook.held_qps.exists(qps[i].qpn)) opened++;
        if (opened == last - first) break;
        if (tb_cycle >= deadline)
          tb_fail(who, $sformatf("%0d of the %0d senders from QP %0d had both packets out", opened, last - first,
                                 qps[first].qpn));
        env.cycles(64);
      end
      if (last == receivers) break;
      for (int i = first; i < last; i++) begin
        jsl_tb_qp sender = env.model.qps[1][qps[i].qpn];
        env.model.pending_cqes -= sender.exp_send.size();
        sender.exp_send.delete();
        env.sw[1].destroy(sender.qpn);
        env.model.qps[1].delete(sender.qpn);
      end
    end
    env.cycles(RESERVE_SETTLE);

    // EVERY RECEIVER HAS ITS CHUNK, QP 0 WAITS
    env.sw[0].read_counter(int'(DROP_MSG_WINDOW), drops1);
    env.sw[0].read_counter(int'(CNT_CHUNK_WAITS), waits1);
    env.sw[0].read_counter(int'(DROP_NO_BUF), no_buf1);
    // a first packet lost for buffer room leaves its receiver without a window, and its sender may be gone
    if (no_buf1 != no_buf0)
      tb_fail(who, $sformatf("A dropped %0d packets NO_BUF while the receivers opened their windows", no_buf1 - no_buf0));
    $display("%s: A dropped %0d packets MSG_WINDOW, sent %0d resource NACKs, counted %0d chunk waits; QP 0 sent %0d packets",
             who, drops1 - drops0, hook.resource_nacks, waits1 - waits0, hook.qp0_sent);
    if (drops1 != drops0)
      count_finding(findings, who, $sformatf("A refused %0d receive packets a chunk (MSG_WINDOW)", drops1 - drops0));
    if (hook.resource_nacks != 0)
      count_finding(findings, who, $sformatf("A sent %0d NACKs RESOURCE", hook.resource_nacks));
    if (hook.qp0_sent != 0)
      count_finding(findings, who, $sformatf("QP 0 sent %0d data packets with RX_RESERVE %0d over %0d chunks",
                                             hook.qp0_sent, reserve, CHUNK_NUM_P));
    if (waits1 - waits0 != 1)
      count_finding(findings, who, $sformatf("A counted %0d chunk waits, expected 1 for QP 0", waits1 - waits0));
    if (findings != 0) tb_fail(who, $sformatf("%0d findings, listed above", findings));

    // RESERVE LOWERED, EVERY MESSAGE COMPLETES
    env.sw[0].apb.write(R_RX_RESERVE, 0);
    hook.drop_acks = 0;
    hook.release_all(RESERVE_GAP);
    env.wait_done();
    $display("%s: every message done at cycle %0d, QP 0 sent %0d packets", who, tb_cycle, hook.qp0_sent);
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "cmd_args_held": test_cmd_args_held(env);
      "cmd_index_range": test_cmd_index_range(env);
      "qp_arg_range": test_qp_arg_range(env);
      "db_index_range": test_db_index_range(env);
      "rx_reserve_full": test_rx_reserve_full(env);
      default: found = 0;
    endcase
  endtask

endpackage
