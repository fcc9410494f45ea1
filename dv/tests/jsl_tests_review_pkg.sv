package jsl_tests_review_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tests_pkg::*;

  // The specification states no command latency. This bound covers the host latency and the drain of a full RX
  // buffer at the host's write ID limit many times over, so only a command that waits for CTRL.enable misses it.
  localparam int COMMAND_BOUND = 8192;
  localparam int BLACK_HOLE = 1_000_000;
  // NACKs and echoes discarded on a full ACK queue while disabled, a counter without a source in older designs
  localparam int CNT_ACK_FULL = 37;

  // TEST SETTINGS
  localparam int HOLD_QPS = 16;
  localparam int HOLD_MSGS = 8;  // the message credit of each QP
  localparam int HOLD_LEN = 1024;  // four packets at a 256-byte MTU
  localparam int HOLD_WRITE_SLOW = 6000;  // cycles added to B's write responses while the RX buffer fills
  localparam int HOLD_IDS = 96;  // outstanding placement bursts at B that show its write IDs are used up
  localparam int HOLD_DOORBELLS = 6;  // more than the RQ doorbell queue holds
  localparam int ECHOES_MIN = 21;
  localparam int STALE_QPN = 43;
  localparam int BUSY_QPN = 45;
  localparam int OLD_READ_SLOW = 16000;
  localparam int NEW_FETCH_SLOW = 2000;
  localparam int QUIET_QPN = 51;
  localparam int QUIET_ACK_HOLD = 20000;  // cycles added to the ACKs of the quiet QP's new Writes
  localparam int HELPER_LAG = 3000;  // helper Write posted this long after the old payload read
  localparam int HELPER_DATA = 200;  // cycles for the helper's write data, all answered late
  localparam int HELPER_SPAN = 1500;  // helper write answered this long after the margin
  localparam int HELPER_MARGIN = 1000;  // engine still busy this long after the old read errors
  localparam int FLUSH_QPN = 47;
  localparam int FLUSH_MSGS = 16;
  localparam int FLUSH_OLD_LEN = 1024;
  localparam int FLUSH_LEN = 2048;
  localparam int FLUSH_WRITE_SLOW = 8000;  // cycles added to A's placement writes while the old WQEs flush
  localparam int FLUSH_BUSY_MSGS = 7;  // 56 pages, so 56 bursts on each host port of A
  localparam int FLUSH_BUSY_LEN = 32768;
  localparam int ACK_HOLD = 8000;  // cycles added to every ACK of the new incarnation
  localparam int JOBS_PAIRS = RDJOB_NUM_P / MAX_RD;  // pairs whose Reads fill B's record pool at once
  localparam int JOBS_ROUNDS = 16;
  localparam int JOBS_RESET_QPS = 8;  // pairs taken through ERROR and RESET in each round
  localparam int JOBS_SLOW = 3000;  // cycles added to B's payload reads while the resets run
  localparam int JOBS_HOLD = 20000;  // cycles added to B's payload reads while the pool fills
  localparam int FULL_QPN = 49;
  localparam int FULL_MSGS = 8;  // the message credit of the QP
  localparam int FULL_LOG2 = 1;  // a send CQ of two entries
  localparam int FULL_SETTLE = 3000;  // cycles for every ACK and the next held retirement
  localparam int SINK_QPS = 16;
  localparam int SINK_MSGS = 8;
  localparam int SINK_WRITE_SLOW = 3000;  // cycles added to B's write responses
  localparam int SINK_LEN = 4096;  // sixteen packets at a 256-byte MTU
  localparam int SINK_START = 2000;  // cycles of traffic before the hold
  localparam int SINK_STOP = 30000;  // cycles a write channel or a transmit side is held
  localparam int SINK_MANY_QPS = 256;
  localparam int SINK_CQS = 32;  // send and receive CQs of each side, shared by the QPs
  localparam int SINK_CQ_LOG2 = 10;
  localparam int SINK_B_MSGS = 24;  // B's messages, enough send retirements to fill the retirement queue
  localparam int SINK_ECN_PPM = 300_000;
  localparam int SINK_LOSS_PPM = 10_000;
  localparam int SINK_PATH_LOST = 3;
  localparam int PORT_QPS = 64;
  localparam int PORT_LEN = 1024;  // four packets at a 256-byte MTU
  // sinks in the order of sink_hold_name
  localparam int SINK_PLACE = 0;
  localparam int SINK_CMPL = 1;
  localparam int SINK_ACK = 2;
  localparam int SINK_RETX = 3;
  localparam int SINK_PATH = 4;

  // HOOKS
  // ECN echoes that B sends from a given cycle on
  class echo_count extends jsl_tb_hook;
    longint unsigned from = 64'hFFFF_FFFF_FFFF_FFFF;
    int echoes;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (tb_cycle >= from && f.opcode == OP_ACK && f.flags[FLAG_ECN_ECHO]) echoes++;
    endfunction
  endclass

  // the last data packet of each message of one QP, sent from a given cycle on, and delay of its ACKs
  class last_packets extends jsl_tb_hook;
    int qpn;
    longint unsigned from = 64'hFFFF_FFFF_FFFF_FFFF;
    int unsigned ack_delay;
    longint unsigned t_last[int];  // by MSN
    int delayed;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (f.dqpn != qpn || tb_cycle < from) return;
      if (fabric.src_side == 1) begin
        if (f.opcode == OP_ACK) begin
          f.extra_delay = ack_delay;
          delayed++;
        end
        return;
      end
      if (f.opcode <= OP_READ_RESP && f.flags[FLAG_LAST] && !f.flags[FLAG_RETX]) t_last[f.msn] = tb_cycle;
    endfunction
  endclass

  // READ_REQs that A sends from a given cycle on, up to B's first READ_RESP
  class read_fill extends jsl_tb_hook;
    longint unsigned from = 64'hFFFF_FFFF_FFFF_FFFF;
    bit answered;
    bit asked[longint];  // by QPN and MSN

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (tb_cycle < from || answered) return;
      if (fabric.src_side == 0 && f.opcode == OP_READ_REQ) asked[{32'(f.dqpn), 32'(f.msn)}] = 1;
      if (fabric.src_side == 1 && f.opcode == OP_READ_RESP) answered = 1;
    endfunction
  endclass

  // set by a forked step, read by the test thread
  class done_flag;
    bit done;
  endclass

  // COMMON STEPS
  longint unsigned reset_done[2];  // cycle at which software saw the last RESET of reset_pair done, per side

  // a read burst of a send ring still waiting for its data at a host port
  function automatic bit ring_reads_open(jsl_tb_axi port, addr_t ring);
    foreach (port.r_q[i]) if (port.r_q[i].addr >= ring && port.r_q[i].addr < ring + 4096) return 1;
    return 0;
  endfunction

  // QP command whose time to completion is measured, with the driver's argument shadow dropped
  task automatic timed_command(jsl_tb_env env, int s, cmd_op_e op, int index, int nargs, longint unsigned bound,
                               output longint unsigned took, output bit done);
    bit [31:0] value;
    longint unsigned t0;
    for (int i = 0; i < nargs; i++) env.sw[s].apb.write(R_CMD_ARG0 + 16'(4 * i), env.sw[s].args[i]);
    env.sw[s].forget_args();
    t0 = tb_cycle;
    env.sw[s].apb.write(R_CMD, {2'b00, 14'(index), 12'd0, 4'(op)});
    do env.sw[s].apb.read(R_CMD_STATUS, value); while (value[0] && tb_cycle - t0 < bound);
    took = tb_cycle - t0;
    done = !value[0];
    if (done && value[7:4] != 0)
      tb_fail(env.sw[s].who(), $sformatf("command %s on %0d returned result %0d", op.name(), index, value[7:4]));
  endtask

  // CQEs not written by now were discarded by a command, so any later one fails in the model at once.
  function automatic void forget_sends(jsl_tb_env env, jsl_tb_qp q);
    while (q.exp_send.size() > 0) begin
      void'(q.exp_send.pop_front());
      env.model.pending_cqes--;
    end
  endfunction

  // pairs on qpn_of(0) and up at a 256-byte MTU
  task automatic small_mtu_pairs(jsl_tb_env env, int count, int timeout_us, ref jsl_tb_qp qps[$]);
    jsl_tb_qp a;
    jsl_tb_qp b;
    for (int i = 0; i < count; i++) begin
      a = env.new_qp(0, qpn_of(i), qpn_of(i), 24'h000500 + 24'(i * 24'h1000), 24'h800500 + 24'(i * 24'h1000));
      b = env.new_qp(1, qpn_of(i), qpn_of(i), a.recv_psn, a.send_psn);
      a.mtu_log2 = 8;
      b.mtu_log2 = 8;
      a.timeout_us = timeout_us;
      b.timeout_us = timeout_us;
      env.connect(a, b);
      qps.push_back(a);
    end
  endtask

  task automatic wait_idle(jsl_tb_env env, int s, longint unsigned limit, string who);
    bit [31:0] value;
    longint unsigned deadline = tb_cycle + limit;
    do begin
      env.sw[s].apb.read(R_CMD_STATUS, value);
      if (value[0] && tb_cycle >= deadline) tb_fail(who, $sformatf("%s command still busy", side_name(s)));
    end while (value[0]);
  endtask

  // Both QPs of a pair in ERROR go to RESET, RTR and RTS again as the new incarnations given, with the
  // generations exchanged as for a new pair.
  task automatic reset_pair(jsl_tb_env env, jsl_tb_qp q[2]);
    qp_state_e steps[3] = '{QPS_RESET, QPS_RTR, QPS_RTS};
    bit [7:0] start_gen[2];
    bit [7:0] gen;
    int state;
    for (int s = 0; s < 2; s++) begin
      env.sw[s].qp_query(q[s].qpn, state, start_gen[s]);
      if (state != QPS_ERROR) tb_fail(env.sw[s].who(), $sformatf("QP %0d in state %0d before RESET", q[s].qpn, state));
    end
    for (int s = 0; s < 2; s++) q[s].gen = start_gen[1-s] + 8'd3;
    for (int k = 0; k < 3; k++) begin
      for (int s = 0; s < 2; s++) begin
        env.sw[s].qp_args(q[s], steps[k]);
        env.sw[s].command_ok(CMD_QP_MODIFY, q[s].qpn, 13, gen);
        if (k == 0) reset_done[s] = tb_cycle;
        if (gen != start_gen[s] + 8'(k + 1))
          tb_fail(env.sw[s].who(), $sformatf("QP %0d reached generation %0d in %s, expected %0d", q[s].qpn, gen,
                                             steps[k].name(), start_gen[s] + 8'(k + 1)));
        if (steps[k] == QPS_RTR) begin
          env.sw[s].apb.write(R_RQ_DB, {4'd0, 12'(q[s].qpn), 16'(1 << q[s].rq_log2)});
          q[s].rq_pi = 1 << q[s].rq_log2;
        end
      end
    end
    for (int s = 0; s < 2; s++) begin
      q[s].gen = start_gen[s] + 8'd3;
      env.model.qps[s][q[s].qpn] = q[s];
      env.sw[s].expect_state(q[s].qpn, QPS_RTS);
    end
  endtask

  // a QP state seen before the deadline, polled through QP_INFO
  task automatic wait_state(jsl_tb_env env, int s, int qpn, qp_state_e want, longint unsigned limit,
                            output longint unsigned t_seen);
    longint unsigned deadline = tb_cycle + limit;
    int state;
    bit [7:0] gen;
    t_seen = 0;
    do begin
      env.sw[s].qp_query(qpn, state, gen);
      if (state == want) t_seen = tb_cycle;
      else env.cycles(16);
    end while (t_seen == 0 && tb_cycle < deadline);
  endtask

  // COMMANDS, DOORBELLS AND RETIREMENTS WHILE CTRL.ENABLE IS CLEAR
  // B's placement runs out of write IDs behind slow write responses, so CE-marked packets pile up in its RX
  // buffer. Its enable is then cleared, and the piled-up packets are checked while its transmit side is stopped:
  // their echoes and ACKs wait, and commands, RQ doorbells and receive retirements must not.
  task automatic test_enable_hold(jsl_tb_env env);
    jsl_tb_qp qps[$];
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_path_fault marks[$];
    jsl_tb_qp spare;
    echo_count echoes = new();
    longint unsigned deadline;
    longint unsigned t_off;
    longint unsigned t_back;
    longint unsigned took;
    bit done;
    bit [31:0] disabled0;
    bit [31:0] disabled1;
    bit [31:0] full0;
    bit [31:0] full1;
    int held = 0;
    int findings = 0;
    start(env);
    env.fabric[1].hooks.push_back(echoes);
    small_mtu_pairs(env, HOLD_QPS, 100, qps);
    b = env.model.qps[1][qps[HOLD_QPS-1].rqpn];
    for (int p = 0; p < 16; p++) marks.push_back(jsl_tests_path_pkg::add_fault(env, 0, p, 0, BLACK_HOLE, 1));

    // RX BUFFER FILLED BEHIND SLOW PLACEMENT
    for (int p = 2; p < 4; p++) env.axi[p].wr_extra = HOLD_WRITE_SLOW;
    for (int n = 0; n < HOLD_MSGS; n++) foreach (qps[i]) env.post(m, 0, qps[i].qpn, OP_WRITE_IMM, HOLD_LEN, 0, 0, 0);
    foreach (qps[i]) env.ring(0, qps[i].qpn);
    deadline = tb_cycle + HOLD_WRITE_SLOW / 2;
    while (env.axi[2].wr_outstanding + env.axi[3].wr_outstanding < HOLD_IDS) begin
      if (tb_cycle >= deadline)
        tb_fail("enable_hold", $sformatf("only %0d placement bursts outstanding at B",
                                         env.axi[2].wr_outstanding + env.axi[3].wr_outstanding));
      env.cycles(16);
    end
    env.cycles(1500);

    // ENABLE CLEARED WITH THE PACKETS STILL TO CHECK
    env.sw[1].read_counter(int'(DROP_DISABLED), disabled0);
    env.sw[1].read_counter(CNT_ACK_FULL, full0);
    env.sw[1].apb.write(R_CTRL, 0);
    t_off = tb_cycle;
    for (int p = 2; p < 4; p++) env.axi[p].wr_extra = 0;
    foreach (marks[i]) marks[i].t_end = tb_cycle;
    env.cycles(HOLD_WRITE_SLOW + env.cfg.host_lat + env.cfg.host_jitter + 1000);
    t_back = tb_cycle;
    $display("enable_hold: B disabled at cycle %0d, its slow write responses were all back by cycle %0d", t_off,
             t_back);

    // a command that reaches every unit
    spare = env.new_qp(1, QP_NUM_P - 1, QP_NUM_P - 1, 24'd0, 24'd0);
    spare.send_cq = b.send_cq;
    spare.recv_cq = b.recv_cq;
    env.sw[1].qp_args(spare, QPS_RESET);
    timed_command(env, 1, CMD_QP_CREATE, spare.qpn, 13, COMMAND_BOUND, took, done);
    if (!done) begin
      $display("enable_hold: QP_CREATE at B with enable clear still busy after %0d cycles", took);
      findings++;
    end else begin
      $display("enable_hold: QP_CREATE at B with enable clear took %0d cycles", took);
    end

    // RQ doorbells, more than their queue holds, once no command is busy
    if (done) begin
      for (int k = 0; k < HOLD_DOORBELLS && findings == 0; k++) begin
        jsl_tb_qp q = env.model.qps[1][qps[k].rqpn];
        done_flag written = new();
        longint unsigned t0 = tb_cycle;
        fork
          begin
            env.sw[1].apb.write(R_RQ_DB, {4'd0, 12'(q.qpn), 16'(q.rq_pi)});
            written.done = 1;
          end
        join_none
        while (!written.done && tb_cycle - t0 < COMMAND_BOUND) env.cycles(1);
        if (!written.done) begin
          $display("enable_hold: RQ doorbell %0d at B with enable clear not taken after %0d cycles", k, tb_cycle - t0);
          findings++;
        end
      end
    end

    // receive retirements: the oldest open receive message of each QP whose bytes have all landed
    deadline = t_back + COMMAND_BOUND;
    while (tb_cycle < deadline) env.cycles(64);
    foreach (qps[i]) begin
      jsl_tb_qp q = env.model.qps[1][qps[i].rqpn];
      if (q.exp_recv.size() == 0) continue;
      m = q.exp_recv[0];
      if (m.t_done != 0 && tb_cycle - m.t_done > COMMAND_BOUND) begin
        if (held == 0)
          $display("enable_hold: %s landed at cycle %0d, no receive CQE by cycle %0d with enable clear", m.describe(),
                   m.t_done, tb_cycle);
        held++;
      end
    end
    if (held > 0) begin
      $display("enable_hold: %0d QPs of B hold a receive retirement with enable clear", held);
      findings++;
    end

    // ENABLE SET AGAIN
    env.sw[1].apb.write(R_CTRL, 1);
    echoes.from = tb_cycle;
    wait_idle(env, 1, 100000, "enable_hold");
    env.wait_done();
    drain(env);
    env.sw[1].read_counter(int'(DROP_DISABLED), disabled1);
    env.sw[1].read_counter(CNT_ACK_FULL, full1);
    $display("enable_hold: B dropped %0d frames while disabled, discarded %0d NACKs and echoes on a full ACK queue and sent %0d echoes once enabled again",
             disabled1 - disabled0, full1 - full0, echoes.echoes);
    if (echoes.echoes + int'(full1 - full0) < ECHOES_MIN)
      tb_fail("enable_hold", $sformatf("only %0d CE-marked packets were left to check when B was disabled, at least %0d needed",
                                       echoes.echoes + int'(full1 - full0), ECHOES_MIN));
    foreach (qps[i]) for (int s = 0; s < 2; s++) env.sw[s].expect_state(qps[i].qpn, QPS_RTS);
    env.sw[1].expect_state(spare.qpn, QPS_RESET);
    if (findings > 0) tb_fail("enable_hold", $sformatf("%0d findings, listed above", findings));
    env.finish();
  endtask

  // HARDWARE ERROR OF AN OLD INCARNATION AGAINST THE LIVE ONE
  // The payload reads of the first incarnations of two QPs fail long after both QPs were moved to ERROR and
  // brought back. Before the failures come back, an MR_WRITE starts to wait for a slow placement write of a
  // helper QP, so the command engine stays busy past them, and the live incarnation of one QP raises its own
  // error from a failed WQE fetch, which waits in the engine. The old event of that QP, if one is raised, must
  // not take the place of its waiting live event, so the QP reaches ERROR with its own status once the engine
  // is free. The other QP has Writes open, their ACKs held, when its old read error comes back, and must stay
  // in RTS with every Write completing OK. The scheduler drops the failed packets of an old incarnation without
  // an event, so the generation filter of the error queue is reached only when those marks fail.
  task automatic test_hwerr_generation(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_qp quiet_a;
    jsl_tb_qp quiet_b;
    jsl_tb_qp helper_a;
    jsl_tb_qp helper_b;
    jsl_tb_qp fresh[2];
    jsl_tb_msg old_writes[$];
    jsl_tb_msg quiet_list[$];
    jsl_tb_msg m;
    jsl_tb_msg first;
    jsl_tb_msg helper_write;
    jsl_tb_msg helper_fail;
    jsl_tb_fault old_read;
    jsl_tb_fault quiet_read;
    jsl_tb_fault new_fetch;
    jsl_tb_fault helper_fetch;
    jsl_tests_loss_pkg::delay_acks quiet_acks = new();
    longint unsigned deadline;
    longint unsigned t_old_error;
    longint unsigned t_quiet_error;
    longint unsigned t_last_old;
    longint unsigned t_new_error;
    longint unsigned t_helper;
    longint unsigned t_busy;
    longint unsigned t_error = 0;
    longint unsigned writes_before;
    done_flag busy = new();
    int late = 0;
    start(env);
    quiet_acks.qpn = -1;
    quiet_acks.delay = QUIET_ACK_HOLD;
    env.fabric[1].hooks.push_back(quiet_acks);
    env.connect_pair(STALE_QPN, 24'h001100, 24'h002200, a, b);
    env.connect_pair(QUIET_QPN, 24'h003100, 24'h003200, quiet_a, quiet_b);
    helper_a = env.new_qp(0, BUSY_QPN, BUSY_QPN, 24'h003300, 24'h004400);
    helper_b = env.new_qp(1, BUSY_QPN, BUSY_QPN, 24'h004400, 24'h003300);
    env.connect(helper_a, helper_b);

    // FIRST INCARNATIONS, their payload reads slow and failing
    env.axi[1].rd_extra = OLD_READ_SLOW;
    for (int k = 0; k < 2; k++) begin
      int qpn = (k == 0) ? STALE_QPN : QUIET_QPN;
      env.sw[0].align_port(1);
      env.post(m, 0, qpn, OP_WRITE, 1024, 0, 0, 0);
      old_writes.push_back(m);
    end
    old_read = env.axi[1].add_fault(0, old_writes[0].local_va, old_writes[0].local_va + 1024, 0, 0);
    quiet_read = env.axi[1].add_fault(0, old_writes[1].local_va, old_writes[1].local_va + 1024, 0, 0);
    env.ring(0, STALE_QPN);
    env.ring(0, QUIET_QPN);
    deadline = tb_cycle + 20000;
    while (old_read.hits == 0 || quiet_read.hits == 0) begin
      if (tb_cycle >= deadline) tb_fail("hwerr_generation", "a payload read of a first incarnation never came");
      env.cycles(4);
    end
    t_old_error = old_read.t_first + env.cfg.host_lat + OLD_READ_SLOW;
    t_quiet_error = quiet_read.t_first + env.cfg.host_lat + OLD_READ_SLOW;
    t_last_old = ((t_old_error > t_quiet_error) ? t_old_error : t_quiet_error) + env.cfg.host_jitter;

    // both moved to ERROR by software while their reads are out, and brought back
    foreach (old_writes[k]) begin
      int qpn = old_writes[k].qpn;
      env.model.fail_sends(0, qpn, old_writes[k].msn, ST_FLUSH);
      env.sw[0].modify_error(env.model.qps[0][qpn]);
      env.sw[1].modify_error(env.model.qps[1][qpn]);
    end
    wait_sends(env, old_writes, 100000, "hwerr_generation");
    foreach (old_writes[k]) begin
      int qpn = old_writes[k].qpn;
      for (int s = 0; s < 2; s++) begin
        jsl_tb_qp old = env.model.qps[s][qpn];
        fresh[s] = env.new_qp(s, qpn, qpn, 24'h005500 + 24'(s * 24'h1100 + k * 24'h10000),
                              24'h006600 - 24'(s * 24'h1100 - k * 24'h10000));
        fresh[s].send_cq = old.send_cq;
        fresh[s].recv_cq = old.recv_cq;
      end
      if (qpn == STALE_QPN) begin
        fresh[0].sq_log2 = 6;
        fresh[0].sq_base = a.sq_base + 64'h4_0000;  // another page of host port 0
        a = fresh[0];
      end else begin
        quiet_a = fresh[0];
      end
      reset_pair(env, fresh);
    end
    for (int s = 0; s < 2; s++) env.sw[s].snapshot_counters();
    if (tb_cycle + NEW_FETCH_SLOW + 4000 >= t_old_error)
      tb_fail("hwerr_generation", $sformatf("new incarnations up at cycle %0d, too close to the old read error at %0d",
                                            tb_cycle, t_old_error));

    // QUIET QP: Writes open across its old read error, every ACK held
    quiet_acks.qpn = QUIET_QPN;
    for (int n = 0; n < HOLD_MSGS; n++) begin
      env.sw[0].align_port(0);
      env.post(m, 0, QUIET_QPN, OP_WRITE, 1024, 0, 0, n == HOLD_MSGS - 1);
      quiet_list.push_back(m);
    end

    // HELPER WRITE PLACED SLOWLY AT A, answered well after the old read errors
    while (tb_cycle < old_read.t_first + HELPER_LAG) env.cycles(16);
    if (tb_cycle + env.cfg.host_lat >= t_last_old + HELPER_MARGIN)
      tb_fail("hwerr_generation", $sformatf("helper Write posted at cycle %0d, too late for the old read errors at %0d",
                                            tb_cycle, t_last_old));
    for (int p = 0; p < 2; p++) env.axi[p].wr_extra = int'(t_last_old + HELPER_MARGIN + HELPER_SPAN - tb_cycle);
    writes_before = env.axi[0].wr_bursts + env.axi[1].wr_bursts;
    env.post(helper_write, 1, BUSY_QPN, OP_WRITE, 256, 0, 0);
    deadline = tb_cycle + 4000;
    while (env.axi[0].wr_bursts + env.axi[1].wr_bursts == writes_before) begin
      if (tb_cycle >= deadline) tb_fail("hwerr_generation", "the placement write of the helper QP never came");
      env.cycles(1);
    end
    t_helper = tb_cycle;
    env.cycles(HELPER_DATA);
    for (int p = 0; p < 2; p++) env.axi[p].wr_extra = 0;

    // LIVE INCARNATION, its WQE fetch failing while an MR_WRITE waits for the helper's write
    // The helper's own fetch fails first. Its event fills the output stage of the scheduler's error queue, so
    // the live event of the other QP waits in the queue itself, where a late event could replace it.
    helper_fetch = env.axi[0].add_fault(0, helper_a.sq_base, helper_a.sq_base + 4096, 0, 1);
    new_fetch = env.axi[0].add_fault(0, a.sq_base, a.sq_base + 4096, 0, 1);
    env.axi[0].rd_extra = NEW_FETCH_SLOW;
    env.post(helper_fail, 0, BUSY_QPN, OP_WRITE, 256, 0, 0, 0);
    helper_fail.unread = 1;
    for (int n = 0; n < 3; n++) begin
      env.post(m, 0, STALE_QPN, OP_WRITE, 1024, 0, 0, 0);
      m.unread = 1;
      if (n == 0) first = m;
    end
    env.model.fail_sends(0, BUSY_QPN, helper_fail.msn, ST_LOCAL_HOST);
    env.model.fail_sends(0, STALE_QPN, first.msn, ST_LOCAL_HOST);
    env.ring(0, BUSY_QPN);
    env.ring(0, STALE_QPN);
    fork
      begin
        env.sw[0].mr_write(MR_DATA, DATA_REGION, REGION_LEN, MR_PD, 3'b111, MR_DATA);
        busy.done = 1;
      end
    join_none
    deadline = tb_cycle + 20000;
    while (new_fetch.hits == 0 || helper_fetch.hits == 0) begin
      if (tb_cycle >= deadline) tb_fail("hwerr_generation", "the WQE fetch of the live incarnation or the helper never came");
      env.cycles(4);
    end
    if (helper_fetch.t_first >= new_fetch.t_first)
      tb_fail("hwerr_generation", $sformatf("the helper's WQE fetch at cycle %0d, not ahead of the live one at %0d",
                                            helper_fetch.t_first, new_fetch.t_first));
    t_new_error = new_fetch.t_first + env.cfg.host_lat + NEW_FETCH_SLOW + env.cfg.host_jitter;
    if (t_new_error >= t_old_error)
      tb_fail("hwerr_generation", $sformatf("live fetch error at cycle %0d, not ahead of the old read error at %0d",
                                            t_new_error, t_old_error));
    while (!busy.done) begin
      int state;
      bit [7:0] gen;
      env.sw[0].qp_query(STALE_QPN, state, gen);
      if (state == QPS_ERROR && t_error == 0) t_error = tb_cycle;
      env.cycles(256);
    end
    t_busy = tb_cycle;
    for (int p = 0; p < 2; p++) env.axi[p].rd_extra = 0;
    $display("hwerr_generation: helper write out at cycle %0d, live fetch error by %0d, old read errors at %0d and %0d, MR_WRITE done at %0d",
             t_helper, t_new_error, t_old_error, t_quiet_error, t_busy);
    if (t_error != 0)
      tb_fail("hwerr_generation", $sformatf("QP %0d in ERROR at cycle %0d, while the MR_WRITE still ran",
                                            STALE_QPN, t_error));
    if (t_busy <= t_last_old + HELPER_MARGIN)
      tb_fail("hwerr_generation", $sformatf("the MR_WRITE was done at cycle %0d, too soon after the old read errors at %0d",
                                            t_busy, t_last_old));

    // THE LIVE QP REACHES ERROR WITH ITS OWN STATUS
    wait_state(env, 0, STALE_QPN, QPS_ERROR, 20000, t_error);
    if (t_error == 0) begin
      int state;
      bit [7:0] gen;
      env.sw[0].qp_query(STALE_QPN, state, gen);
      tb_fail("hwerr_generation", $sformatf(
              "QP %0d in state %0d generation %0d, 20000 cycles after the engine was free; its WQE fetch failed by cycle %0d and a payload read of its previous incarnation failed at cycle %0d",
              STALE_QPN, state, gen, t_new_error, t_old_error));
    end
    env.sw[0].expect_qp_err(STALE_QPN, ST_LOCAL_HOST);
    env.sw[0].expect_irq_error(1);
    env.wait_done(200000);

    // THE QUIET QP UNTOUCHED, its Writes open when its old read error came
    foreach (quiet_list[i]) if (quiet_list[i].t_cqe[0] <= t_quiet_error + env.cfg.host_jitter) late++;
    if (late != 0)
      tb_fail("hwerr_generation", $sformatf("%0d Writes of QP %0d completed before its old read error at %0d", late,
                                            QUIET_QPN, t_quiet_error));
    env.sw[0].expect_state(QUIET_QPN, QPS_RTS);
    env.sw[0].expect_state(BUSY_QPN, QPS_ERROR);
    for (int k = 0; k < 2; k++) env.sw[1].expect_state(k == 0 ? STALE_QPN : QUIET_QPN, QPS_RTS);
    env.sw[1].expect_state(BUSY_QPN, QPS_RTS);
    env.sw[0].want_counter(CNT_QP_ERRORS, 2);
    env.sw[1].want_counter(CNT_QP_ERRORS, 0);
    for (int s = 0; s < 2; s++) env.sw[s].check_counters();
    if (old_read.hits == 0 || quiet_read.hits == 0 || new_fetch.hits == 0 || helper_fetch.hits == 0)
      tb_fail("hwerr_generation", "an injected read error never came");
    env.finish();
  endtask

  // FLUSH COMPLETIONS OF AN OLD INCARNATION
  // Slow placement writes of the busy pair's Writes from B hold every payload write ID of A. The ports keep the
  // added latency, so the caller decides when later writes are answered at the usual time again.
  task automatic hold_write_ids(jsl_tb_env env, string who);
    jsl_tb_msg m;
    longint unsigned deadline;
    for (int p = 0; p < 2; p++) env.axi[p].wr_extra = FLUSH_WRITE_SLOW;
    for (int n = 0; n < FLUSH_BUSY_MSGS; n++) env.post(m, 1, BUSY_QPN, OP_WRITE, FLUSH_BUSY_LEN, 0, 0);
    deadline = tb_cycle + FLUSH_WRITE_SLOW / 2;
    while (env.axi[0].wr_outstanding < AXI_WR_IDS - 8 || env.axi[1].wr_outstanding < AXI_WR_IDS - 8) begin
      if (tb_cycle >= deadline)
        tb_fail(who, $sformatf("only %0d and %0d placement writes outstanding at A", env.axi[0].wr_outstanding,
                               env.axi[1].wr_outstanding));
      env.cycles(4);
    end
  endtask

  // The old CQEs posted are a prefix of the old WQEs in MSN order, all written before software saw the command
  // done. Their status was checked by the model as they were written.
  task automatic check_old_prefix(jsl_tb_msg old_list[$], longint unsigned t_done, string what, string who,
                                  bit need_one);
    int flushed = 0;
    int after = 0;
    int gaps = 0;
    foreach (old_list[i]) begin
      if (!old_list[i].send_cqe_seen) continue;
      if (i != flushed) gaps++;
      flushed++;
      if (old_list[i].t_cqe[0] >= t_done) after++;
    end
    $display("%s: %0d of %0d old WQEs flushed, %0d after a gap, %0d written after the %s was done", who, flushed,
             old_list.size(), gaps, after, what);
    if (need_one && flushed == 0) tb_fail(who, "no FLUSH CQE of the old incarnation was posted");
    if (gaps != 0) tb_fail(who, $sformatf("%0d old FLUSH CQEs follow a gap in MSN order", gaps));
    if (after != 0)
      tb_fail(who, $sformatf("%0d old FLUSH CQEs written after software saw the %s done", after, what));
  endtask

  // every new WQE done by its own ACK, after the hold
  task automatic check_own_acks(jsl_tb_msg new_list[$], last_packets hook, string who);
    jsl_tb_msg m;
    int early = 0;
    foreach (new_list[i]) begin
      m = new_list[i];
      if (!hook.t_last.exists(m.msn)) begin
        $display("%s: %s never sent its last packet", who, m.describe());
        early++;
      end else if (m.t_cqe[0] < hook.t_last[m.msn] + ACK_HOLD) begin
        $display("%s: %s completed at cycle %0d, its last packet left at %0d and every ACK waits %0d", who,
                 m.describe(), m.t_cqe[0], hook.t_last[m.msn], ACK_HOLD);
        early++;
      end
    end
    if (early > 0) tb_fail(who, $sformatf("%0d WQEs of the new incarnation completed early", early));
  endtask

  // the new incarnation completes every WQE after its own ACK, stays in RTS and counts no QP error
  task automatic finish_new_incarnation(jsl_tb_env env, jsl_tb_msg new_list[$], last_packets hook, string who);
    env.wait_done(200000);
    check_own_acks(new_list, hook, who);
    for (int s = 0; s < 2; s++) env.sw[s].expect_state(FLUSH_QPN, QPS_RTS);
    for (int s = 0; s < 2; s++) env.sw[s].want_counter(CNT_QP_ERRORS, 0);
    for (int s = 0; s < 2; s++) env.sw[s].check_counters();
    env.finish();
  endtask

  // the same MSNs again on the QP of A, every ACK held back, and every CQE back
  task automatic resend_msns(jsl_tb_env env, last_packets hook, output jsl_tb_msg new_list[$], input string who);
    jsl_tb_msg m;
    hook.from = tb_cycle;
    for (int n = 0; n < FLUSH_MSGS; n++) begin
      env.post(m, 0, FLUSH_QPN, OP_WRITE, FLUSH_LEN, 0, 0, n == FLUSH_MSGS - 1);
      new_list.push_back(m);
    end
    wait_sends(env, new_list, 200000, who);
    drain(env, FLUSH_WRITE_SLOW);
  endtask

  // A QP in ERROR is rung, so its WQEs are fetched and flushed, while slow placement writes of another QP hold
  // every payload write ID of A. Only eight FLUSH CQEs find a write ID, and the rest wait for the placement
  // responses. The QP is reset and brought back at once on CQs of the other host port, and sends the same MSNs
  // with every ACK held back, so the old FLUSH completions drain while the new WQEs with those MSNs are open. A
  // RESET discards every completion of the QP not yet written, so the old CQEs that are posted are FLUSH CQEs of
  // a prefix of the old WQEs in MSN order, none is written once software sees the RESET done, and none may
  // complete a new WQE.
  task automatic test_reset_stale_flush(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_qp busy_a;
    jsl_tb_qp busy_b;
    jsl_tb_qp fresh[2];
    jsl_tb_msg m;
    jsl_tb_msg old_list[$];
    jsl_tb_msg new_list[$];
    jsl_tb_cq cq;
    jsl_tb_fault ring_reads;
    last_packets hook = new();
    longint unsigned deadline;
    longint unsigned t_flush;
    longint unsigned t_up;
    start(env);
    hook.qpn = FLUSH_QPN;
    hook.ack_delay = ACK_HOLD;
    for (int s = 0; s < 2; s++) env.fabric[s].hooks.push_back(hook);
    env.connect_pair(FLUSH_QPN, 24'h00A000, 24'h00B000, a, b);
    env.connect_pair(BUSY_QPN, 24'h003300, 24'h004400, busy_a, busy_b);
    env.sw[1].modify_error(b);
    env.sw[0].modify_error(a);

    // EVERY PAYLOAD WRITE ID OF A HELD
    hold_write_ids(env, "reset_stale_flush");
    for (int p = 0; p < 2; p++) env.axi[p].wr_extra = 0;

    // FIRST INCARNATION RUNG IN ERROR, its WQEs fetched and flushed
    ring_reads = env.axi[0].add_fault(0, a.sq_base, a.sq_base + 4096, 1_000_000, 1);  // counts, never fails
    for (int n = 0; n < FLUSH_MSGS; n++) begin
      env.post(m, 0, FLUSH_QPN, OP_WRITE, FLUSH_OLD_LEN, 0, 0, n == FLUSH_MSGS - 1);
      old_list.push_back(m);
    end
    env.model.fail_sends(0, FLUSH_QPN, old_list[0].msn, ST_FLUSH);
    env.model.cq_owner[0][a.send_cq] = a;
    deadline = tb_cycle + 20000;
    while (!old_list[0].send_cqe_seen || ring_reads.matched < 2 || ring_reads_open(env.axi[0], a.sq_base)) begin
      if (tb_cycle >= deadline) tb_fail("reset_stale_flush", "the QP rung in ERROR did not fetch and flush its WQEs");
      env.cycles(1);
    end
    t_flush = tb_cycle;

    // SECOND INCARNATION AT ONCE, on new CQs of the other host port
    for (int s = 0; s < 2; s++) begin
      fresh[s] = env.new_qp(s, FLUSH_QPN, FLUSH_QPN, 24'h00C000 + 24'(s * 24'h1000), 24'h00D000 - 24'(s * 24'h1000));
      fresh[s].send_cq = env.model.qps[s][FLUSH_QPN].send_cq;
      fresh[s].recv_cq = env.model.qps[s][FLUSH_QPN].recv_cq;
    end
    for (int k = 0; k < 2; k++) begin
      cq = env.new_cq(0);
      env.sw[0].cq_write(cq);
      jsl_tests_fail_pkg::move_cq(env, 0, cq.index, 1);
      env.sw[0].cq_list.push_back(cq.index);
      if (k == 0) fresh[0].send_cq = cq.index;
      else fresh[0].recv_cq = cq.index;
    end
    reset_pair(env, fresh);
    t_up = tb_cycle;
    for (int s = 0; s < 2; s++) env.sw[s].snapshot_counters();
    forget_sends(env, a);
    resend_msns(env, hook, new_list, "reset_stale_flush");

    // old CQEs posted: FLUSH (checked by the model as written), a prefix in MSN order, all before the RESET was done
    $display("reset_stale_flush: WQEs fetched in ERROR and first FLUSH CQE by cycle %0d, RESET seen done at %0d, new incarnation up at %0d",
             t_flush, reset_done[0], t_up);
    check_old_prefix(old_list, reset_done[0], "RESET", "reset_stale_flush", 1);
    finish_new_incarnation(env, new_list, hook, "reset_stale_flush");
  endtask

  // A QP in RTS with sixteen Writes posted, the eight that its send records allow fetched and sent and none
  // acknowledged, is destroyed while slow placement writes of another QP hold every payload write ID of A and its
  // CQE writes are answered just as late, so its FLUSH CQEs wait for write IDs. The eight WQEs never requested
  // get no CQE. The QP number is created again on both sides and sends the same MSNs with every ACK held back.
  // The old CQEs that are posted are FLUSH CQEs of a prefix of the Writes in MSN order, none is written once
  // software sees the destroy done, and none reaches the new incarnation, which completes each WQE only after
  // its own ACK.
  task automatic test_destroy_stale_flush(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_qp busy_a;
    jsl_tb_qp busy_b;
    jsl_tb_msg m;
    jsl_tb_msg old_list[$];
    jsl_tb_msg new_list[$];
    last_packets hook = new();
    longint unsigned deadline;
    longint unsigned t_sent;
    longint unsigned t_done;
    int written;
    jsl_tb_fault ring_reads;
    start(env);
    hook.qpn = FLUSH_QPN;
    hook.ack_delay = ACK_HOLD;
    for (int s = 0; s < 2; s++) env.fabric[s].hooks.push_back(hook);
    env.connect_pair(FLUSH_QPN, 24'h00A000, 24'h00B000, a, b);
    env.connect_pair(BUSY_QPN, 24'h003300, 24'h004400, busy_a, busy_b);

    // EVERY PAYLOAD WRITE ID OF A HELD, and CQE writes answered as late
    hold_write_ids(env, "destroy_stale_flush");

    // FIRST INCARNATION, as many Writes fetched and sent as its send records allow, none acknowledged
    hook.from = tb_cycle;
    ring_reads = env.axi[0].add_fault(0, a.sq_base, a.sq_base + 4096, 1_000_000, 1);  // counts, never fails
    for (int n = 0; n < FLUSH_MSGS; n++) begin
      env.post(m, 0, FLUSH_QPN, OP_WRITE, FLUSH_OLD_LEN, 0, 0, n == FLUSH_MSGS - 1);
      old_list.push_back(m);
    end
    deadline = tb_cycle + 20000;
    while (hook.t_last.size() < HOLD_MSGS || ring_reads_open(env.axi[0], a.sq_base)) begin
      if (tb_cycle >= deadline)
        tb_fail("destroy_stale_flush", $sformatf("%0d Writes sent their last packet", hook.t_last.size()));
      env.cycles(4);
    end
    t_sent = tb_cycle;
    written = 0;
    foreach (old_list[i]) if (old_list[i].send_cqe_seen) written++;
    if (written != 0)
      tb_fail("destroy_stale_flush", $sformatf("%0d Writes completed before the destroy with every ACK held", written));

    // DESTROYED WITH THE WRITES OPEN, so each completes with FLUSH or gets no CQE
    env.model.fail_sends(0, FLUSH_QPN, old_list[0].msn, ST_FLUSH);
    if (a.wire_gen < 0) a.wire_gen = a.gen;
    a.gen = a.gen + 8'd1;
    env.sw[0].destroy(FLUSH_QPN);
    t_done = tb_cycle;
    written = FLUSH_MSGS - a.exp_send.size();
    forget_sends(env, a);
    for (int p = 0; p < 2; p++) env.axi[p].wr_extra = 0;
    env.sw[1].destroy(FLUSH_QPN);
    for (int s = 0; s < 2; s++) env.model.qps[s].delete(FLUSH_QPN);
    $display("destroy_stale_flush: %0d WQEs posted, %0d fetched in %0d bursts and sent by cycle %0d, destroy seen done at %0d with %0d FLUSH CQEs written",
             FLUSH_MSGS, HOLD_MSGS, ring_reads.matched, t_sent, t_done, written);

    // SECOND INCARNATION UNDER THE SAME NUMBER, the same MSNs with every ACK held back
    hook.t_last.delete();
    env.connect_pair(FLUSH_QPN, 24'h00C000, 24'h00D000, a, b);
    for (int s = 0; s < 2; s++) env.sw[s].snapshot_counters();
    resend_msns(env, hook, new_list, "destroy_stale_flush");
    check_old_prefix(old_list, t_done, "destroy", "destroy_stale_flush", 0);
    finish_new_incarnation(env, new_list, hook, "destroy_stale_flush");
  endtask

  // READ JOBS THROUGH RESETS
  // Reads of A wait at B, whose payload reads are slow, when both QPs of a pair move to ERROR and come back through
  // RESET, round after round. Then every pair posts max_rd Reads while B's payload reads are held, so B holds one
  // read job record of its pool for each of them at once. Each Read must complete without a READ_JOBS refusal.
  task automatic test_read_jobs_reset(jsl_tb_env env);
    jsl_tests_loss_pkg::shared_cqs cqs = new();
    read_fill fill = new();
    jsl_tb_qp qps[$];
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_qp fresh[2];
    jsl_tb_msg m;
    bit [31:0] drops[2];
    bit [31:0] errors;
    int qpn;
    start(env);
    env.fabric[0].hooks.push_back(fill);
    env.fabric[1].hooks.push_back(fill);
    jsl_tests_loss_pkg::make_shared_cqs(env, cqs);
    for (int i = 0; i < JOBS_PAIRS; i++) begin
      a = env.new_qp(0, qpn_of(i), qpn_of(i), 24'h010000 + 24'(i), 24'h020000 + 24'(i));
      b = env.new_qp(1, qpn_of(i), qpn_of(i), 24'h020000 + 24'(i), 24'h010000 + 24'(i));
      jsl_tests_loss_pkg::connect_shared(env, cqs, a, b);
      qps.push_back(a);
    end
    $display("read_jobs_reset: %0d QPs up at cycle %0d", JOBS_PAIRS, tb_cycle);

    // RESETS WITH READS OUTSTANDING
    for (int p = 2; p < 4; p++) env.axi[p].rd_extra = JOBS_SLOW;
    for (int r = 0; r < JOBS_ROUNDS; r++) begin
      int first = (r * JOBS_RESET_QPS) % JOBS_PAIRS;
      for (int i = first; i < first + JOBS_RESET_QPS; i++) begin
        for (int n = 0; n < MAX_RD; n++) env.post(m, 0, qps[i].qpn, OP_READ_REQ, 1 + rnd(8192), rnd(64), rnd(64), 0);
        env.ring(0, qps[i].qpn);
      end
      env.cycles(300 + rnd(2000));
      for (int i = first; i < first + JOBS_RESET_QPS; i++) begin
        qpn = qps[i].qpn;
        env.model.may_fail_sends(0, qpn, ST_FLUSH);
        env.sw[0].modify_error(env.model.qps[0][qpn]);
        env.sw[1].modify_error(env.model.qps[1][qpn]);
      end
      for (int i = first; i < first + JOBS_RESET_QPS; i++) begin
        qpn = qps[i].qpn;
        fresh[0] = env.new_qp(0, qpn, qpn, 24'h100000 + 24'(r * 4096 + i), 24'h200000 + 24'(r * 4096 + i));
        fresh[1] = env.new_qp(1, qpn, qpn, 24'h200000 + 24'(r * 4096 + i), 24'h100000 + 24'(r * 4096 + i));
        for (int s = 0; s < 2; s++) begin
          fresh[s].send_cq = env.model.qps[s][qpn].send_cq;
          fresh[s].recv_cq = env.model.qps[s][qpn].recv_cq;
        end
        reset_pair(env, fresh);
        qps[i] = fresh[0];
      end
    end
    env.wait_done();
    $display("read_jobs_reset: %0d rounds of %0d resets with Reads outstanding done at cycle %0d", JOBS_ROUNDS,
             JOBS_RESET_QPS, tb_cycle);

    // ONE FULL POOL OF READ JOBS
    drain(env);
    for (int p = 2; p < 4; p++) env.axi[p].rd_extra = JOBS_HOLD;
    for (int s = 0; s < 2; s++) env.sw[s].read_counter(int'(DROP_READ_JOBS), drops[s]);
    fill.from = tb_cycle;
    foreach (qps[i]) begin
      for (int n = 0; n < MAX_RD; n++) env.post(m, 0, qps[i].qpn, OP_READ_REQ, 1 + rnd(4096), rnd(64), rnd(64), 0);
      env.ring(0, qps[i].qpn);
    end
    env.wait_done();
    $display("read_jobs_reset: %0d Reads at B before its first READ_RESP, all %0d done at cycle %0d", fill.asked.size(),
             JOBS_PAIRS * MAX_RD, tb_cycle);
    if (fill.asked.size() != JOBS_PAIRS * MAX_RD)
      tb_fail("read_jobs_reset", $sformatf("%0d Reads reached B before its first READ_RESP, expected %0d",
                                           fill.asked.size(), JOBS_PAIRS * MAX_RD));
    for (int s = 0; s < 2; s++) begin
      bit [31:0] now;
      env.sw[s].read_counter(int'(DROP_READ_JOBS), now);
      if (now != drops[s])
        tb_fail("read_jobs_reset", $sformatf("%s refused %0d READ_REQs for want of a read job record", side_name(s),
                                             now - drops[s]));
    end
    env.sw[0].read_counter(int'(CNT_QP_ERRORS), errors);
    if (errors != 0) tb_fail("read_jobs_reset", $sformatf("A moved %0d QPs to ERROR", errors));
    env.finish();
  endtask

  // RETIREMENTS HELD BY A FULL CQ
  // A's send CQ has two entries that software returns one at a time, each only once the next retirement has had
  // time to find the ring full. Every retirement past the first two is then held exactly once, so CQ_FULL moves
  // by the number of messages less the ring size at A and not at all at B.
  task automatic test_cq_full_count(jsl_tb_env env);
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    jsl_tb_msg sent[$];
    jsl_tb_cq cq;
    longint unsigned deadline;
    int ring_size;
    start(env);
    env.connect_pair(FULL_QPN, 24'h007700, 24'h008800, a, b);
    cq = env.model.cqs[0][a.send_cq];
    cq.log2 = FULL_LOG2;
    ring_size = 1 << FULL_LOG2;
    env.sw[0].cq_write(cq);
    env.sw[0].hold_cq[a.send_cq] = 1;
    for (int s = 0; s < 2; s++) env.sw[s].snapshot_counters();

    for (int n = 0; n < FULL_MSGS; n++) begin
      env.post(m, 0, FULL_QPN, n % 2 ? OP_SEND : OP_WRITE, 64 + 64 * n, 0, 0, 0);
      sent.push_back(m);
    end
    env.ring(0, FULL_QPN);

    // one entry returned per step, after the ring has filled again
    for (int n = 0; n <= FULL_MSGS - ring_size; n++) begin
      deadline = tb_cycle + 100000;
      while (cq.wr_count < cq.ci + ring_size && cq.wr_count < FULL_MSGS) begin
        if (tb_cycle >= deadline)
          tb_fail("cq_full_count", $sformatf("%0d CQEs written with %0d returned", cq.wr_count, cq.ci));
        env.cycles(64);
      end
      env.cycles(FULL_SETTLE);
      if (cq.wr_count > cq.ci + ring_size)
        tb_fail("cq_full_count", $sformatf("%0d CQEs written into a ring of %0d with %0d returned", cq.wr_count,
                                           ring_size, cq.ci));
      if (n < FULL_MSGS - ring_size) begin
        cq.ci++;
        env.sw[0].apb.write(R_CQ_DB, {1'b0, 7'd0, 8'(cq.index), 16'(cq.ci)});
      end
    end
    env.sw[0].hold_cq.delete(a.send_cq);
    wait_sends(env, sent, 100000, "cq_full_count");
    env.wait_done(100000);

    env.sw[0].want_counter(CNT_CQ_FULL, FULL_MSGS - ring_size);
    env.sw[1].want_counter(CNT_CQ_FULL, 0);
    for (int s = 0; s < 2; s++) env.sw[s].check_counters();
    env.finish();
  endtask

  // VERDICT SINKS HELD WITH TRAFFIC BEHIND THEM
  // Each test fills the verdict queue of one sink of one instance while the context pipeline still has verdicts
  // to broadcast, and the traffic must end with every byte and CQE as predicted. The cycles every sink held are
  // printed, and the sink the test is written for must have held.
  // A test that watched the hold also gives the frames taken meanwhile, and fails if there were none.
  task automatic sink_report(jsl_tb_env env, string who, int side, int sink, longint frames = -1);
    sink_hold_live = 0;
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 7; k++)
        $display("%s: %s %s held the broadcast for %0d cycles", who, side_name(s), sink_hold_name[k], sink_hold[s][k]);
    if (sink_hold[side][sink] == 0)
      tb_fail(who, $sformatf("the %s of %s never held the verdict broadcast", sink_hold_name[sink], side_name(side)));
    if (frames < 0) return;
    $display("%s: %s took %0d frames while its %s held", who, side_name(side), frames, sink_hold_name[sink]);
    if (frames == 0)
      tb_fail(who, $sformatf("%s took no frame while its %s held", side_name(side), sink_hold_name[sink]));
  endtask

  // frames that the side's MAC takes in cycles in which the sink holds, so their verdicts are still to be broadcast
  task automatic watch_hold(jsl_tb_env env, int side, int sink, int cycles, output longint frames);
    longint unsigned held = sink_hold[side][sink];
    longint unsigned taken = env.mac[side].rx_frames;
    frames = 0;
    repeat (cycles) begin
      env.cycles(1);
      if (sink_hold[side][sink] != held) frames += longint'(env.mac[side].rx_frames - taken);
      held = sink_hold[side][sink];
      taken = env.mac[side].rx_frames;
    end
  endtask

  // messages from A on every QP, SINK_MSGS each, rung once all are posted
  task automatic sink_writes(jsl_tb_env env, jsl_tb_qp qps[$], opcode_e op, int len);
    jsl_tb_msg m;
    for (int n = 0; n < SINK_MSGS; n++) foreach (qps[i]) env.post(m, 0, qps[i].qpn, op, len, 0, 0, 0);
    foreach (qps[i]) env.ring(0, qps[i].qpn);
  endtask

  // Slow write responses at B fill its placement queue while packets keep arriving, beside 1 % loss, CE marks and
  // MAC backpressure on both sides.
  task automatic test_bcast_fill(jsl_tb_env env);
    jsl_tb_qp qps[$];
    env.cfg.backpressure(40);
    env.cfg.host_ready_pct = 100;
    env.cfg.ecn_ppm = 200_000;
    env.cfg.loss_ppm = 10_000;
    start(env);
    connect_many(env, SINK_QPS, 24'h000900, 0, qps);
    for (int p = 2; p < 4; p++) env.axi[p].wr_extra = SINK_WRITE_SLOW;
    sink_hold_live = 1;
    traffic_both_ways(env, qps, SINK_MSGS, 16384);
    env.cycles(40000);
    for (int p = 2; p < 4; p++) env.axi[p].wr_extra = 0;
    env.cfg.backpressure(100);
    env.wait_done();
    sink_report(env, "bcast_fill", 1, SINK_PLACE);
    env.finish();
  endtask

  // Both write channels of B are held. B first sends a few zero-length WRITE_IMMs, whose send retirements wait
  // for their CQE writes and fill the completion window's retirement queue, so the window stops. Zero-length
  // WRITE_IMMs from A on many QPs then fill the tracker's verdict queue with their opens. Receive retirements alone
  // would never stop the window, because one without an event credit parks in the wait queue. B sends so few
  // messages that A's ACKs left behind the stopped window do not fill B's retransmission tracker first. The CQs
  // are shared and large, so none of them is full.
  task automatic test_bcast_fill_cmpl(jsl_tb_env env);
    jsl_tests_loss_pkg::shared_cqs cqs = new();
    jsl_tb_qp qps[$];
    jsl_tb_cq cq;
    jsl_tb_msg m;
    longint frames;
    start(env);
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < 2 * SINK_CQS; i++) begin
        cq = jsl_tests_loss_pkg::make_cq(env, s, SINK_CQ_LOG2);
        env.sw[s].cq_write(cq);
        env.sw[s].cq_list.push_back(cq.index);
        if (i % 2 == 0) cqs.send_cq[s].push_back(cq.index);
        else cqs.recv_cq[s].push_back(cq.index);
      end
    jsl_tests_loss_pkg::connect_shared_many(env, cqs, SINK_MANY_QPS, qps);
    for (int i = 0; i < SINK_B_MSGS; i++) env.post(m, 1, qps[i].qpn, OP_WRITE_IMM, 0, 0, 0, 0);
    for (int n = 0; n < SINK_MSGS; n++) foreach (qps[i]) env.post(m, 0, qps[i].qpn, OP_WRITE_IMM, 0, 0, 0, 0);
    sink_hold_live = 1;
    for (int p = 2; p < 4; p++) env.axi[p].wr_stop = 1;
    for (int i = 0; i < SINK_B_MSGS; i++) env.ring(1, qps[i].qpn);
    env.cycles(SINK_START);
    foreach (qps[i]) env.ring(0, qps[i].qpn);
    watch_hold(env, 1, SINK_CMPL, SINK_STOP, frames);
    for (int p = 2; p < 4; p++) env.axi[p].wr_stop = 0;
    env.wait_done();
    sink_report(env, "bcast_fill_cmpl", 1, SINK_CMPL, frames);
    env.finish();
  endtask

  // Writes with immediate from A whose payloads all go to pages of B's host port 1, while B's port 0, which carries
  // only B's CQE writes, is held. Placement holds because the write IDs of port 1 alone do not carry the line rate
  // in bursts of one packet, and it holds as long with port 0 free.
  task automatic test_bcast_fill_place_port(jsl_tb_env env);
    jsl_tb_qp qps[$];
    jsl_tb_msg m;
    longint frames;
    start(env);
    small_mtu_pairs(env, PORT_QPS, 200, qps);
    for (int n = 0; n < SINK_MSGS; n++)
      foreach (qps[i]) begin
        env.sw[1].align_port(1);
        env.post(m, 0, qps[i].qpn, OP_WRITE_IMM, PORT_LEN, 0, 0, 0);
        if (m.dst_addr[env.cfg.steer_bit] != 1'b1)
          tb_fail("bcast_fill_place_port", $sformatf("payload at 0x%0h is not on a page of port 1", m.dst_addr));
      end
    sink_hold_live = 1;
    foreach (qps[i]) env.ring(0, qps[i].qpn);
    env.cycles(SINK_START);
    env.axi[2].wr_stop = 1;
    watch_hold(env, 1, SINK_PLACE, SINK_STOP, frames);
    env.axi[2].wr_stop = 0;
    env.wait_done();
    sink_report(env, "bcast_fill_place_port", 1, SINK_PLACE, frames);
    env.finish();
  endtask

  // CE-marked Writes from A while B's transmit side is held, so its ECN echoes fill the ACK output queue
  task automatic test_bcast_fill_ack(jsl_tb_env env);
    jsl_tb_qp qps[$];
    start(env);
    small_mtu_pairs(env, SINK_QPS, 200, qps);
    for (int p = 0; p < 16; p++) void'(jsl_tests_path_pkg::add_fault(env, 0, p, 0, SINK_ECN_PPM, 1));
    sink_hold_live = 1;
    sink_writes(env, qps, OP_WRITE, SINK_LEN);
    env.cycles(SINK_START);
    env.mac[1].tx_stop = 1;
    env.cycles(SINK_STOP);
    env.mac[1].tx_stop = 0;
    env.wait_done();
    sink_report(env, "bcast_fill_ack", 1, SINK_ACK);
    env.finish();
  endtask

  // B acknowledges every packet and NACKs the losses of A's Writes, while A's CQE writes wait on its held write
  // channel, so the send retirements back up into the tracker's acknowledgments to the completion window.
  task automatic test_bcast_fill_retx(jsl_tb_env env);
    jsl_tb_qp qps[$];
    start(env);
    small_mtu_pairs(env, SINK_QPS, 200, qps);
    env.sw[1].apb.write(R_ACK_COUNT, 1);
    for (int p = 0; p < 16; p++) void'(jsl_tests_path_pkg::add_fault(env, 0, p, SINK_LOSS_PPM, 0, 1));
    sink_hold_live = 1;
    sink_writes(env, qps, OP_WRITE, SINK_LEN);
    env.cycles(SINK_START);
    env.axi[0].wr_stop = 1;
    env.cycles(SINK_STOP);
    env.axi[0].wr_stop = 0;
    env.wait_done();
    sink_report(env, "bcast_fill_retx", 0, SINK_RETX);
    env.finish();
  endtask

  // Data of A on one path is lost, so its GAP NACKs and LOSS events exclude the path on every QP, and the path's
  // PROBE_REPLYs from B are lost too, so it stays excluded. A then probes at every scan while B's transmit side is
  // held, so the PROBE_REPLYs fill B's probe queue behind A's Writes.
  task automatic test_bcast_fill_path(jsl_tb_env env);
    jsl_tb_qp qps[$];
    jsl_tb_path_fault lost;
    start(env);
    small_mtu_pairs(env, SINK_QPS, 200, qps);
    lost = jsl_tests_path_pkg::add_fault(env, 0, SINK_PATH_LOST, 1_000_000, 0, 1);
    void'(jsl_tests_path_pkg::add_fault(env, 1, SINK_PATH_LOST, 1_000_000, 0, 0));
    sink_writes(env, qps, OP_WRITE, SINK_LEN);
    env.wait_done();
    $display("bcast_fill_path: %0d data packets lost on path %0d, %0d LOSS events at A by cycle %0d", lost.dropped,
             SINK_PATH_LOST, env.rate.count(0, 1), tb_cycle);
    env.sw[0].apb.write(jsl_tests_path_pkg::R_PROBE_US, 1);
    sink_hold_live = 1;
    sink_writes(env, qps, OP_WRITE, SINK_LEN);
    env.cycles(SINK_START);
    env.mac[1].tx_stop = 1;
    env.cycles(SINK_STOP);
    env.mac[1].tx_stop = 0;
    env.wait_done();
    sink_report(env, "bcast_fill_path", 1, SINK_PATH);
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "enable_hold": test_enable_hold(env);
      "hwerr_generation": test_hwerr_generation(env);
      "reset_stale_flush": test_reset_stale_flush(env);
      "destroy_stale_flush": test_destroy_stale_flush(env);
      "read_jobs_reset": test_read_jobs_reset(env);
      "cq_full_count": test_cq_full_count(env);
      "bcast_fill": test_bcast_fill(env);
      "bcast_fill_cmpl": test_bcast_fill_cmpl(env);
      "bcast_fill_ack": test_bcast_fill_ack(env);
      "bcast_fill_retx": test_bcast_fill_retx(env);
      "bcast_fill_path": test_bcast_fill_path(env);
      "bcast_fill_place_port": test_bcast_fill_place_port(env);
      default: found = 0;
    endcase
  endtask

endpackage
