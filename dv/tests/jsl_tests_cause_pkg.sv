package jsl_tests_cause_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tests_pkg::*;

  localparam int CAUSE_QPN = 60;
  localparam int CAUSE_MTU_LOG2 = 10;  // B's MTU on the QP that gets a longer packet
  localparam int HOLD_WRITE_CYCLES = 20000;  // B's host write channels held this long
  localparam int HOLD_QPS = 8;
  localparam int HOLD_MSGS = 6;
  localparam int RESTART_QPN = 70;
  localparam int FORGE_DELAY = 4096;  // cycles a forged later packet is held, past the fabric's reordering

  // HOOKS
  // Changes the first copy of one packet of each forged QP, as a peer that breaks the message rules would.
  class forge_hook extends jsl_tb_hook;
    drop_e want[int];  // by QP
    int moff[int];  // offset of the packet to change
    int forged[int];

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 0 || f.opcode > OP_READ_RESP || f.flags[FLAG_RETX] || !want.exists(f.dqpn)) return;
      if (forged.exists(f.dqpn) || f.moff != longint'(moff[f.dqpn])) return;
      case (want[f.dqpn])
        DROP_MSG_RANGE: f.put32(f.th + TH_OFF_MLEN, f.mlen / 2);
        DROP_MSG_LEN: f.put32(f.th + TH_OFF_MLEN, f.mlen + 1);
        DROP_OPCODE_ROLE: f.data[f.th+TH_OFF_OPCODE] = 8'(OP_WRITE_IMM);
        DROP_MSG_WINDOW: f.data[f.th+TH_OFF_MSN+2] = f.data[f.th+TH_OFF_MSN+2] + 8'd8;
        default: ;
      endcase
      f.fix_crc();
      void'(f.parse());
      // A later packet that overtook the first would open the message itself and be taken as a
      // well-formed one, so it is held back until the first has arrived.
      if (f.moff != 0) f.extra_delay = FORGE_DELAY;
      forged[f.dqpn] = 1;
    endfunction
  endclass

  // drops every ACK of the listed QPs from B
  class ack_sink extends jsl_tb_hook;
    bit qpns[int];
    int dropped;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 1 || f.opcode != OP_ACK || !qpns.exists(f.dqpn)) return;
      f.drop = 1;
      dropped++;
    endfunction
  endclass

  task automatic cause_moves(jsl_tb_env env, int side, drop_e cause, bit [31:0] start_value, int want, string who);
    bit [31:0] value;
    env.sw[side].read_counter(int'(cause), value);
    if (value - start_value != want)
      tb_fail(who, $sformatf("%s counts %0d drops of %s, expected %0d", side_name(side), value - start_value, cause.name(),
                             want));
    $display("%s: %s counted %0d drops of %s", who, side_name(side), value - start_value, cause.name());
  endtask

  // FORGED AND MISMATCHED PACKETS
  // Each cause on its own pair: a payload over B's MTU from a QP whose own MTU is larger, a packet whose
  // offset and payload pass its message length, a later packet whose length differs from the first one's,
  // a Write packet turned into a WRITE_IMM in the middle of its message, and a packet whose MSN lies 8
  // ahead of its message. The first four are fatal and end their Write REMOTE_INV; the last is refused with
  // RESOURCE and its Write completes after the timeout resends it.
  task automatic test_forged_causes(jsl_tb_env env);
    forge_hook hook = new();
    drop_e causes[5] = '{DROP_PAY_MTU, DROP_MSG_RANGE, DROP_MSG_LEN, DROP_OPCODE_ROLE, DROP_MSG_WINDOW};
    int lens[5] = '{2048, 200, 6000, 6000, 300};
    bit [31:0] counts0[5];
    bit [31:0] retx0;
    bit [31:0] retx1;
    jsl_tb_msg msgs[$];
    jsl_tb_msg m;
    start(env);
    env.fabric[0].hooks.push_back(hook);
    foreach (causes[i]) begin
      jsl_tb_qp a;
      jsl_tb_qp b;
      int qpn = CAUSE_QPN + i;
      a = new_pair(env, qpn, 24'(32'h1000 * (i + 1)), 24'(32'h2000 * (i + 1)), 20, 16, b);
      if (causes[i] == DROP_PAY_MTU) b.mtu_log2 = CAUSE_MTU_LOG2;
      else if (causes[i] != DROP_MSG_WINDOW) begin
        hook.want[qpn] = causes[i];
        hook.moff[qpn] = (lens[i] > 4096) ? 4096 : 0;
      end else begin
        hook.want[qpn] = causes[i];
        hook.moff[qpn] = 0;
      end
      env.connect(a, b);
      env.sw[1].read_counter(int'(causes[i]), counts0[i]);
    end
    env.sw[0].read_counter(int'(CNT_RETX_NACK), retx0);
    foreach (causes[i]) begin
      int qpn = CAUSE_QPN + i;
      bit fatal = (causes[i] != DROP_MSG_WINDOW);
      env.post(m, 0, qpn, OP_WRITE, lens[i], 0, 0, 1, 0, fatal ? ((lens[i] > 4096) ? PREDICT_ALLOW : PREDICT_NONE) :
                                                                  PREDICT_PLACE);
      if (fatal) m.send_status = ST_REMOTE_INV;
      msgs.push_back(m);
    end
    wait_sends(env, msgs, 400000, "forged_causes");
    foreach (causes[i]) begin
      int qpn = CAUSE_QPN + i;
      cause_moves(env, 1, causes[i], counts0[i], 1, "forged_causes");
      if (causes[i] != DROP_MSG_WINDOW) begin
        env.sw[0].expect_state(qpn, QPS_ERROR);
        env.sw[1].expect_state(qpn, QPS_ERROR);
      end else begin
        env.sw[0].expect_state(qpn, QPS_RTS);
        env.sw[1].expect_state(qpn, QPS_RTS);
      end
    end
    env.sw[0].read_counter(int'(CNT_RETX_NACK), retx1);
    if (retx1 - retx0 != 1)
      tb_fail("forged_causes", $sformatf("A resent %0d refused PSNs, expected the one of the forged MSN", retx1 - retx0));
    env.wait_done(400000);
    env.finish();
  endtask

  // RECEIVE BUFFER FULL
  // B's host write channels are held while A streams multi-packet Writes, so placement stops draining the
  // RX buffer and frames are dropped NO_BUF. Once the channels are let go, the loss repair completes every
  // Write with every byte in place.
  task automatic test_no_buf_hold(jsl_tb_env env);
    jsl_tb_qp qps[$];
    jsl_tb_msg m;
    bit [31:0] no_buf0;
    bit [31:0] no_buf1;
    start(env);
    connect_many(env, HOLD_QPS, 24'h000300, 0, qps, 100, 16);
    env.sw[1].read_counter(int'(DROP_NO_BUF), no_buf0);
    for (int p = 2; p < 4; p++) env.axi[p].wr_stop = 1;
    for (int n = 0; n < HOLD_MSGS; n++) foreach (qps[i]) env.post(m, 0, qps[i].qpn, OP_WRITE, 16384, 0, 0);
    env.cycles(HOLD_WRITE_CYCLES);
    env.sw[1].read_counter(int'(DROP_NO_BUF), no_buf1);
    for (int p = 2; p < 4; p++) env.axi[p].wr_stop = 0;
    $display("no_buf_hold: B dropped %0d frames NO_BUF while its write channels were held", no_buf1 - no_buf0);
    if (no_buf1 == no_buf0) tb_fail("no_buf_hold", "no frame was dropped NO_BUF");
    env.wait_done();
    foreach (qps[i]) env.sw[0].expect_state(qps[i].qpn, QPS_RTS);
    env.finish();
  endtask

  // RESTARTS WITH PSNS IN FLIGHT
  // Every ACK of two QPs is dropped, so their Writes stay unacknowledged at A once B has placed them. One QP
  // is destroyed at A while it is in RTS, the other moved to ERROR and then to RESET. The destroyed QP's
  // WQEs get no CQE, the other's complete FLUSH, and both numbers are used again.
  task automatic test_restart_in_flight(jsl_tb_env env);
    ack_sink sink = new();
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg list[$];
    jsl_tb_msg m;
    bit [7:0] gen;
    int dqpn = RESTART_QPN;
    int rqpn = RESTART_QPN + 1;
    start(env);
    env.fabric[1].hooks.push_back(sink);
    sink.qpns[dqpn] = 1;
    sink.qpns[rqpn] = 1;
    for (int k = 0; k < 2; k++) begin
      a = new_pair(env, RESTART_QPN + k, 24'h00A000, 24'h00B000, 1000, 16, b);
      env.connect(a, b);
    end
    for (int n = 0; n < 4; n++) begin
      env.post(m, 0, dqpn, OP_WRITE, 5000, 0, 0);
      list.push_back(m);
      env.post(m, 0, rqpn, OP_WRITE, 5000, 0, 0);
      list.push_back(m);
    end
    while (env.model.unplaced() > 0) env.cycles(64);
    env.cycles(1000);
    foreach (list[i]) if (list[i].send_cqe_seen) tb_fail("restart_in_flight", $sformatf("%s acknowledged", list[i].describe()));
    if (sink.dropped == 0) tb_fail("restart_in_flight", "no ACK was dropped");

    // DESTROY IN RTS
    begin
      jsl_tb_qp qa = env.model.qps[0][dqpn];
      env.model.pending_cqes -= qa.exp_send.size();
      qa.exp_send.delete();
      env.sw[0].destroy(dqpn);
      env.model.qps[0].delete(dqpn);
      env.sw[1].destroy(dqpn);
      env.model.qps[1].delete(dqpn);
    end

    // ERROR, AND RESET ONCE THE FLUSH CQES ARE IN
    // A move to RESET discards the CQEs not yet retired, so the FLUSH CQEs are awaited first.
    foreach (env.model.qps[0][rqpn].exp_send[i]) env.model.qps[0][rqpn].exp_send[i].send_status = ST_FLUSH;
    env.sw[0].modify_error(env.model.qps[0][rqpn]);
    begin
      jsl_tb_msg flushed[$];
      foreach (list[i]) if (list[i].qpn == rqpn) flushed.push_back(list[i]);
      wait_sends(env, flushed, 100000, "restart_in_flight");
    end
    env.sw[0].qp_args(env.model.qps[0][rqpn], QPS_RESET);
    env.sw[0].command_ok(CMD_QP_MODIFY, rqpn, 13, gen);
    env.wait_done(200000);
    env.sw[0].destroy(rqpn);
    env.model.qps[0].delete(rqpn);
    env.sw[1].destroy(rqpn);
    env.model.qps[1].delete(rqpn);

    // BOTH NUMBERS AGAIN
    sink.qpns.delete();
    list.delete();
    for (int k = 0; k < 2; k++) begin
      env.connect_pair(RESTART_QPN + k, 24'h00C000, 24'h00D000, a, b);
      for (int n = 0; n < 3; n++) env.post(m, 0, RESTART_QPN + k, OP_WRITE, 3000, 0, 0);
    end
    env.wait_done(400000);
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "forged_causes": test_forged_causes(env);
      "no_buf_hold": test_no_buf_hold(env);
      "restart_in_flight": test_restart_in_flight(env);
      default: found = 0;
    endcase
  endtask

endpackage
