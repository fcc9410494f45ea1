package jsl_tests_load_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tests_pkg::*;
  import jsl_tests_loss_pkg::*;

  // LOAD OF ONE-PACKET WRITES
  localparam int LOAD_QPN = 100;
  localparam int LOAD_QPS = 32;
  localparam int LOAD_MAX_LEN = 24;  // a frame of at most 106 bytes, so the line carries a frame every cycle
  localparam int LOAD_STRIDE = 32;
  localparam int LOAD_DEPTH = 48;  // WQEs kept posted on each load QP
  localparam int LOAD_BYTES = 8 << 20;
  localparam int LOAD_HOST_LAT = 48;
  localparam int LOAD_HOST_JITTER = 16;
  localparam int LOAD_ACK_WAIT = 192;  // cycles the newest ACK of a load QP is kept before it goes to A

  // MR_WRITE UNDER LOAD
  localparam int MR_BASE = 100;  // first MR index under test at B
  localparam int MR_ENTRIES = 4;
  localparam int MR_ROUNDS = 4;
  localparam int MR_REGION = 65536;
  localparam int MR_HALF = MR_REGION / 2;
  localparam int MR_USER_QPN = 200;
  localparam int MR_POOL_QPN = 300;
  localparam int MR_WITNESS_QPS = 4;  // of each tag
  localparam int MR_WITNESS_MSGS = 6;
  localparam int MR_WITNESS_LEN = 64;
  localparam int MR_USER_MSGS = 8;
  localparam int MR_LEAD = 96;  // the first witness frame goes this long before the command
  localparam int MR_SPACING = 6;  // cycles between the old-key witness frames
  localparam int MR_NEW_LEAD = 24;  // the first new-key QP starts this long before the command
  localparam int MR_NEW_STEP = 16;  // and the others one after the other
  localparam int MR_GATHER = 1200;  // cycles of load gathered behind the gate before each round
  localparam int unsigned HOLD_FOREVER = 1 << 30;
  // The specification bounds the parts of an MR_WRITE's completion: an internal operation waits at most
  // 25 cycles for the receive pipeline, placement writes the entry at most 16 cycles after taking it (and
  // 16 more behind the MR_WRITE before it), and the command is done once the placement writes accepted
  // ahead of it have their responses. The allowance covers the pipeline's own loop, the drain of a full
  // placement job queue of one-beat bursts, and the engine presenting the command and collecting its done.
  localparam int MR_PIPE_WAIT = 25;
  localparam int MR_TABLE_WAIT = 16;
  localparam int MR_RUN_WAIT = 16;
  localparam int MR_ALLOWANCE = 16 + 64 + 64;
  localparam int MR_RUN_WRITE_SLOW = 200;  // cycles added to B's write responses during each run
  localparam int MR_RUN_LEAD = 16;  // the run starts this long after its burst
  localparam int MR_BOUND = MR_PIPE_WAIT + MR_TABLE_WAIT + MR_RUN_WAIT + LOAD_HOST_LAT + LOAD_HOST_JITTER +
      MR_RUN_WRITE_SLOW + MR_ALLOWANCE;
  localparam int MR_LIMIT = 20000;  // a command still busy after this never ends under the load

  // HOOKS
  // Holds the first copies of the watched QPs' data frames from A until the test lets them go, and, while the
  // gate is shut, the load's data frames too. Records the order in which frames reach B and the PROT NACKs
  // that B sends.
  class witness_hook extends jsl_tb_hook;
    bit watch[int];
    bit load[int];
    bit gate_shut;
    jsl_tb_frame held[$];
    jsl_tb_frame gated[$];
    longint unsigned delivered;
    longint unsigned data_to_b;
    longint unsigned order[longint];  // delivery index of each watched PSN
    longint unsigned t_arrive[longint];
    int copies[longint];
    int prot[int][$];  // PSNs named by PROT NACKs, by QP
    longint unsigned t_prot[int];  // last PROT NACK of each QP handed to A
    int prot_count;

    function longint key(int qpn, int psn);
      return (longint'(qpn) << 24) | longint'(psn & 24'hFF_FFFF);
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side == 1) begin
        if (f.opcode == OP_ACK && f.data[f.th+TH_OFF_ACK_NACK] == 8'(NACK_PROT)) begin
          prot[f.dqpn].push_back(f.psn);
          prot_count++;
        end
        return;
      end
      if (f.opcode > OP_READ_RESP || f.flags[FLAG_RETX]) return;
      if (watch.exists(f.dqpn)) begin
        f.extra_delay = HOLD_FOREVER;
        held.push_back(f);
      end else if (gate_shut && load.exists(f.dqpn)) begin
        f.extra_delay = HOLD_FOREVER;
        gated.push_back(f);
      end
    endfunction

    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
      longint k;
      if (fabric.src_side == 1) begin
        if (f.opcode == OP_ACK && f.data[f.th+TH_OFF_ACK_NACK] == 8'(NACK_PROT)) t_prot[f.dqpn] = tb_cycle;
        return;
      end
      delivered++;
      if (f.opcode <= OP_READ_RESP) data_to_b++;
      if (f.opcode > OP_READ_RESP || !watch.exists(f.dqpn)) return;
      k = key(f.dqpn, f.psn);
      copies[k] = copies.exists(k) ? copies[k] + 1 : 1;
      if (copies[k] > 1) return;
      order[k] = delivered;
      t_arrive[k] = tb_cycle;
    endfunction

    function bit refused(int qpn, int psn);
      if (!prot.exists(qpn)) return 0;
      foreach (prot[qpn][i]) if (prot[qpn][i] == psn) return 1;
      return 0;
    endfunction

    // the load frames gathered behind the gate go to B one a cycle from t on
    function void open_gate(longint unsigned t);
      foreach (gated[i]) gated[i].t_ready = t + longint'(i);
      gated.delete();
      gate_shut = 0;
    endfunction
  endclass

  // Keeps only the newest plain ACK of each load QP from B, let go once it has waited a while. Two ACKs of
  // every one-packet Write (its own and the credit's) would take more of A's receive pipeline than it has
  // beside A's sent packets, and A would drop the NACKs the test watches for lack of buffer room.
  class ack_thin extends jsl_tb_hook;
    bit load[int];
    jsl_tb_frame pending[int];
    longint unsigned t_first[int];
    longint unsigned thinned;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side != 1 || f.opcode != OP_ACK || !load.exists(f.dqpn)) return;
      if (f.data[f.th+TH_OFF_ACK_NACK] != 8'(NACK_NONE)) return;
      if (pending.exists(f.dqpn)) thinned++;
      else t_first[f.dqpn] = tb_cycle;
      pending[f.dqpn] = f.copy();
      f.drop = 1;
    endfunction

    task run(jsl_tb_fabric fabric, int unsigned wait_cycles);
      forever begin
        int due[$];
        repeat (16) @(posedge fabric.dst.vif.clk);
        foreach (pending[q]) if (tb_cycle >= t_first[q] + wait_cycles) due.push_back(q);
        foreach (due[i]) begin
          fabric.send(pending[due[i]], 1);
          pending.delete(due[i]);
        end
      end
    endtask
  endclass

  class load_ctl;
    bit stop;
    int posted;
    addr_t src;
    addr_t dst;
    int offset;
    ack_thin thin;
  endclass

  // COMMON STEPS
  // A loaded fabric with short paths and a fast host, so one-packet Writes from many QPs keep a check at B's
  // protection table in nearly every cycle.
  function automatic void load_fabric(jsl_tb_env env);
    env.cfg.host_lat = LOAD_HOST_LAT;
    env.cfg.host_jitter = LOAD_HOST_JITTER;
    env.cfg.path_delay = 24;
    env.cfg.path_jitter = 8;
    env.cfg.reorder_depth = 4;
    env.cfg.reorder_hold = 8;
  endfunction

  task automatic connect_range(jsl_tb_env env, int first, int count, ref jsl_tb_qp qps[$]);
    jsl_tb_qp a;
    jsl_tb_qp b;
    for (int i = 0; i < count; i++) begin
      a = new_pair(env, first + i, 24'($urandom), 24'($urandom), 200, 16, b);
      env.connect(a, b);
      qps.push_back(a);
    end
  endtask

  // keeps every load QP posted to LOAD_DEPTH with one-packet Writes from A, packed into one buffer
  task automatic load_feed(jsl_tb_env env, jsl_tb_qp qps[$], load_ctl ctl);
    jsl_tb_msg m;
    int len;
    while (!ctl.stop) begin
      foreach (qps[i]) begin
        int n = 0;
        while (qps[i].sq_busy < LOAD_DEPTH && !ctl.stop) begin
          if (ctl.offset + LOAD_STRIDE > LOAD_BYTES) tb_fail("load", "load buffer used up");
          len = 1 + rnd(LOAD_MAX_LEN);
          env.post(m, 0, qps[i].qpn, OP_WRITE, len, 0, 0, 0, ctl.dst + addr_t'(ctl.offset), PREDICT_PLACE, RKEY_DATA,
                   ctl.src + addr_t'(ctl.offset));
          ctl.offset += LOAD_STRIDE;
          ctl.posted++;
          n++;
        end
        if (n > 0) env.ring(0, qps[i].qpn);
      end
      env.cycles(8);
    end
  endtask

  task automatic load_start(jsl_tb_env env, jsl_tb_qp qps[$], load_ctl ctl);
    ack_thin thin = new();
    foreach (qps[i]) thin.load[qps[i].qpn] = 1;
    env.fabric[1].hooks.push_back(thin);
    ctl.thin = thin;
    ctl.src = env.sw[0].alloc(LOAD_BYTES, 0);
    ctl.dst = env.sw[1].alloc(LOAD_BYTES, 0);
    fork
      thin.run(env.fabric[1], LOAD_ACK_WAIT);
      load_feed(env, qps, ctl);
    join_none
  endtask

  longint unsigned burst_gathered;  // load frames let go in bursts
  longint unsigned burst_open;

  // the load gathered behind the gate for MR_GATHER cycles and then let go to B at a frame a cycle
  task automatic load_burst(jsl_tb_env env, witness_hook hook, int lead = MR_LEAD);
    hook.gate_shut = 1;
    env.cycles(MR_GATHER);
    burst_gathered += hook.gated.size();
    burst_open = tb_cycle + 8;
    hook.open_gate(burst_open);
    env.cycles(8 + lead);
  endtask

  // MR_WRITE UNDER LOAD
  function automatic int mr_tag(int entry, int round);
    return 18'h100 + 64 * entry + round;
  endfunction

  function automatic bit [31:0] mr_key(int entry, int round);
    return {18'(mr_tag(entry, round)), 14'(MR_BASE + entry)};
  endfunction

  class mr_entry;
    int index;
    bit valid = 1;
    int rights = 3'b111;
    int tag;
    addr_t base;
    addr_t len = MR_REGION;
  endclass

  task automatic mr_args(jsl_tb_env env, mr_entry e);
    jsl_tb_sw sw = env.sw[1];
    sw.apb.write(R_CMD_ARG0, {25'd0, 3'(e.rights), 3'd0, e.valid});
    sw.apb.write(R_CMD_ARG0 + 4, 32'(e.tag) & 32'h3FFFF);
    sw.apb.write(R_CMD_ARG0 + 8, 32'(MR_PD));
    sw.apb.write(R_CMD_ARG0 + 12, e.base[31:0]);
    sw.apb.write(R_CMD_ARG0 + 16, e.base[63:32]);
    sw.apb.write(R_CMD_ARG0 + 20, e.len[31:0]);
    sw.apb.write(R_CMD_ARG0 + 24, {16'd0, e.len[47:32]});
    sw.forget_args();
  endtask

  task automatic mr_issue(jsl_tb_env env, mr_entry e, output longint unsigned t_write);
    env.sw[1].apb.write(R_CMD, {2'b00, 14'(e.index), 12'd0, 4'(CMD_MR_WRITE)});
    t_write = tb_cycle;
  endtask

  task automatic mr_wait(jsl_tb_env env, mr_entry e, longint unsigned t_write, output longint unsigned t_done);
    bit [31:0] value;
    forever begin
      env.sw[1].apb.read(R_CMD_STATUS, value);
      if (!value[0]) break;
      if (tb_cycle - t_write > MR_LIMIT)
        tb_fail("mr_write_load", $sformatf("MR_WRITE of entry %0d written at cycle %0d still busy after %0d cycles",
                                           e.index, t_write, MR_LIMIT));
    end
    t_done = tb_cycle;
    if (value[7:4] != 0)
      tb_fail("mr_write_load", $sformatf("MR_WRITE of entry %0d returned result %0d", e.index, value[7:4]));
  endtask

  // a run of MR_WRITEs, each written once the one before is done, with its arguments written while that runs
  task automatic mr_run(jsl_tb_env env, mr_entry run[$], ref longint unsigned done_max, ref int commands);
    longint unsigned t_write;
    longint unsigned t_done;
    mr_args(env, run[0]);
    foreach (run[k]) begin
      mr_issue(env, run[k], t_write);
      if (k + 1 < run.size()) mr_args(env, run[k+1]);
      mr_wait(env, run[k], t_write, t_done);
      $display("mr_write_load: MR %0d tag 0x%05x valid %0d rights %0d length %0d written at %0d, done after %0d cycles",
               run[k].index, run[k].tag, run[k].valid, run[k].rights, run[k].len, t_write, t_done - t_write);
      if (t_done - t_write > done_max) done_max = t_done - t_write;
      commands++;
      if (t_done - t_write > MR_BOUND)
        tb_fail("mr_write_load", $sformatf("MR_WRITE of entry %0d done %0d cycles after its write, bound %0d",
                                           run[k].index, t_done - t_write, MR_BOUND));
    end
  endtask

  // one-packet Writes of one QP into an entry's region at B, from a packed source at A
  task automatic mr_post(jsl_tb_env env, jsl_tb_qp qp, int count, bit [31:0] rkey, addr_t dst, int mode,
                         ref jsl_tb_msg list[$]);
    jsl_tb_msg m;
    for (int i = 0; i < count; i++) begin
      env.post(m, 0, qp.qpn, OP_WRITE, MR_WITNESS_LEN - rnd(16), 0, 0, 0, dst + addr_t'(i * MR_WITNESS_LEN), mode, rkey);
      list.push_back(m);
    end
    env.ring(0, qp.qpn);
  endtask

  // The witness QPs write to entry 0 around its MR_WRITE, half of them with the old key and half with the new
  // one. Each packet is checked against the entry it finds, so an accepted old key and a refused new key were
  // ahead of the command, and the others behind it. Every packet ahead must reach B before every packet
  // behind, and both kinds must be seen.
  function automatic void witness_order(witness_hook hook, jsl_tb_qp old_qps[$], jsl_tb_qp new_qps[$],
                                        jsl_tb_msg msgs[$], longint unsigned t_write, longint unsigned t_done,
                                        int round);
    longint unsigned ahead_last = 0;
    longint unsigned behind_first = 64'hFFFF_FFFF_FFFF_FFFF;
    longint unsigned t_ahead = 0;
    longint unsigned t_behind = 0;
    int ahead = 0;
    int behind = 0;
    int unseen = 0;
    int new_behind = 0;
    bit is_old[int];
    string who = "mr_write_load";
    foreach (old_qps[i]) is_old[old_qps[i].qpn] = 1;
    foreach (new_qps[i]) is_old[new_qps[i].qpn] = 0;
    foreach (msgs[i]) begin
      jsl_tb_msg m = msgs[i];
      jsl_tb_qp qp;
      int psn;
      longint k;
      bit accepted;
      bit refused;
      bit early;
      foreach (old_qps[j]) if (old_qps[j].qpn == m.qpn) qp = old_qps[j];
      foreach (new_qps[j]) if (new_qps[j].qpn == m.qpn) qp = new_qps[j];
      psn = (int'(qp.send_psn) + m.msn) & 24'hFF_FFFF;
      k = hook.key(m.qpn, psn);
      accepted = m.bytes_seen > 0;
      refused = hook.refused(m.qpn, psn);
      if (accepted && refused) tb_fail(who, $sformatf("%s both placed and refused", m.describe()));
      if (accepted && m.bytes_seen != m.len)
        tb_fail(who, $sformatf("%s placed %0d of its %0d bytes", m.describe(), m.bytes_seen, m.len));
      if (!accepted && !refused) begin
        unseen++;
        continue;
      end
      if (!hook.order.exists(k)) tb_fail(who, $sformatf("%s has a verdict but never reached B", m.describe()));
      // a resend after a drop before the checks leaves open which copy had the verdict
      if (hook.copies[k] > 1) begin
        unseen++;
        continue;
      end
      early = (is_old[m.qpn] == accepted);
      if (early) begin
        ahead++;
        if (hook.order[k] > ahead_last) begin
          ahead_last = hook.order[k];
          t_ahead = hook.t_arrive[k];
        end
        if (hook.t_arrive[k] > t_done)
          tb_fail(who, $sformatf("%s checked against the old entry, reached B at %0d after the command was done at %0d",
                                 m.describe(), hook.t_arrive[k], t_done));
      end else begin
        behind++;
        if (!is_old[m.qpn]) new_behind++;
        if (hook.order[k] < behind_first) begin
          behind_first = hook.order[k];
          t_behind = hook.t_arrive[k];
        end
      end
    end
    foreach (hook.prot[q]) begin
      string text = "";
      foreach (hook.prot[q][i]) text = {text, $sformatf(" 0x%06x", hook.prot[q][i])};
      if (is_old.exists(q)) $display("mr_write_load: QP %0d refused%s", q, text);
    end
    $display("mr_write_load: round %0d, MR_WRITE of entry %0d at %0d done at %0d; %0d witness packets ahead (last reached B at %0d), %0d behind (first at %0d, %0d of them accepted under the new key), %0d without a verdict",
             round, MR_BASE, t_write, t_done, ahead, t_ahead, behind, t_behind, new_behind, unseen);
    if (ahead == 0 || behind == 0)
      tb_fail(who, $sformatf("the witness packets did not straddle the MR_WRITE of round %0d", round));
    if (ahead_last > behind_first)
      tb_fail(who, $sformatf("a packet that reached B at %0d saw the old entry after one that reached B at %0d saw the new one",
                             t_ahead, t_behind));
  endfunction

  task automatic expect_error_state(jsl_tb_env env, int qpn);
    env.sw[0].expect_state(qpn, QPS_ERROR, 256);
    env.sw[1].expect_state(qpn, QPS_ERROR, 256);
  endtask

  task automatic read_prot(jsl_tb_env env, output bit [31:0] value[4]);
    drop_e causes[4] = '{DROP_KEY, DROP_PD, DROP_ACCESS, DROP_BOUNDS};
    foreach (causes[i]) env.sw[1].read_counter(int'(causes[i]), value[i]);
  endtask

  // Every refused Write ends REMOTE_PROT after its PROT NACK, and wrote nothing.
  task automatic expect_refused(jsl_tb_env env, witness_hook hook, jsl_tb_msg list[$], string who);
    foreach (list[i]) begin
      jsl_tb_msg m = list[i];
      jsl_tb_qp qp = env.model.qps[0][m.qpn];
      int psn = (int'(qp.send_psn) + m.msn) & 24'hFF_FFFF;
      if (!hook.refused(m.qpn, psn)) tb_fail(who, $sformatf("no PROT NACK for %s", m.describe()));
      if (m.cqe_status[0] != int'(ST_REMOTE_PROT))
        tb_fail(who, $sformatf("%s completed with status %0d at %0d, its PROT NACK reached A at %0d",
                                           m.describe(), m.cqe_status[0], m.t_cqe[0], hook.t_prot[m.qpn]));
      if (m.bytes_seen != 0) tb_fail(who, $sformatf("%s refused, but wrote %0d bytes", m.describe(), m.bytes_seen));
    end
  endtask

  task automatic test_mr_write_load(jsl_tb_env env);
    witness_hook hook = new();
    load_ctl ctl = new();
    jsl_tb_qp load_qps[$];
    jsl_tb_qp users[$];
    jsl_tb_qp pool[$];
    mr_entry entries[MR_ENTRIES];
    int user_off[MR_ENTRIES];
    longint unsigned done_max = 0;
    int commands = 0;
    longint unsigned t_load0;
    longint unsigned data0;
    longint unsigned burst_cycles = 0;
    int next_pool = 0;
    int pool_size = MR_ROUNDS * (2 * MR_WITNESS_QPS + 2);
    bit [31:0] prot0[4];
    bit [31:0] prot1[4];
    int want[4];
    int prot_seen0;

    load_fabric(env);
    start(env);
    env.fabric[0].hooks.push_back(hook);
    env.fabric[1].hooks.push_back(hook);
    for (int e = 0; e < MR_ENTRIES; e++) begin
      entries[e] = new();
      entries[e].index = MR_BASE + e;
      entries[e].tag = mr_tag(e, 0);
      entries[e].base = env.sw[1].alloc(MR_REGION, 0);
      env.sw[1].mr_write(entries[e].index, entries[e].base, MR_REGION, MR_PD, 3'b111, entries[e].tag);
      user_off[e] = 0;
    end
    connect_range(env, LOAD_QPN, LOAD_QPS, load_qps);
    connect_range(env, MR_USER_QPN, MR_ENTRIES, users);
    connect_range(env, MR_POOL_QPN, pool_size, pool);
    foreach (load_qps[i]) hook.load[load_qps[i].qpn] = 1;
    load_start(env, load_qps, ctl);
    env.cycles(4000);
    t_load0 = tb_cycle;
    data0 = hook.data_to_b;

    for (int round = 1; round <= MR_ROUNDS; round++) begin
      jsl_tb_qp old_qps[$];
      jsl_tb_qp new_qps[$];
      jsl_tb_msg witness[$];
      jsl_tb_msg later[$];
      jsl_tb_msg bad[$];
      jsl_tb_qp bad_qps[$];
      mr_entry run[$];
      longint unsigned t_write;
      longint unsigned t_done;
      longint unsigned t_start;
      longint unsigned burst0;

      read_prot(env, prot0);
      prot_seen0 = hook.prot_count;
      hook.gate_shut = 1;

      // WITNESSES OF ENTRY 0, held in the fabric
      for (int i = 0; i < MR_WITNESS_QPS; i++) begin
        old_qps.push_back(pool[next_pool++]);
        new_qps.push_back(pool[next_pool++]);
      end
      foreach (old_qps[i]) begin
        hook.watch[old_qps[i].qpn] = 1;
        hook.watch[new_qps[i].qpn] = 1;
      end
      foreach (old_qps[i]) begin
        mr_post(env, old_qps[i], MR_WITNESS_MSGS, mr_key(0, round - 1), entries[0].base + addr_t'(user_off[0]),
                PREDICT_ALLOW, witness);
        user_off[0] += MR_WITNESS_MSGS * MR_WITNESS_LEN;
        mr_post(env, new_qps[i], MR_WITNESS_MSGS, mr_key(0, round), entries[0].base + addr_t'(user_off[0]),
                PREDICT_ALLOW, witness);
        user_off[0] += MR_WITNESS_MSGS * MR_WITNESS_LEN;
      end
      // The verdicts come from the bytes placed and the PROT NACKs, so a witness may end OK, FLUSH or
      // REMOTE_PROT. A packet that B drops before its checks leaves its WQE to FLUSH.
      foreach (old_qps[i]) begin
        env.model.may_fail_sends(0, old_qps[i].qpn, ST_REMOTE_PROT);
        env.model.may_fail_sends(0, new_qps[i].qpn, ST_REMOTE_PROT);
      end
      foreach (witness[i]) witness[i].any_end = 1;
      while (hook.held.size() < witness.size() || tb_cycle < t_load0 + longint'(round) * 100 + MR_GATHER)
        env.cycles(16);

      // WITNESSED MR_WRITE
      // The old-key QPs send every MR_SPACING cycles in turn from MR_LEAD cycles before the command, and
      // the new-key QPs start one after the other around it. Each QP's own frames stay in PSN order, so a
      // refused PSN is the first of its QP that does not complete OK. The gathered load reaches B at one
      // frame a cycle meanwhile.
      entries[0].tag = mr_tag(0, round);
      mr_args(env, entries[0]);
      t_start = tb_cycle + 8;
      begin
        jsl_tb_frame by_qp[int][$];
        foreach (hook.held[i]) by_qp[hook.held[i].dqpn].push_back(hook.held[i]);
        foreach (old_qps[i])
          foreach (by_qp[old_qps[i].qpn][j])
            by_qp[old_qps[i].qpn][j].t_ready = t_start + longint'(MR_SPACING * (i + MR_WITNESS_QPS * j));
        foreach (new_qps[i])
          foreach (by_qp[new_qps[i].qpn][j])
            by_qp[new_qps[i].qpn][j].t_ready = t_start + longint'(MR_LEAD - MR_NEW_LEAD + MR_NEW_STEP * i +
                                                                   MR_SPACING * MR_WITNESS_QPS * j);
      end
      burst0 = hook.delivered;
      burst_gathered += hook.gated.size();
      hook.open_gate(t_start);
      env.cycles(int'(t_start + MR_LEAD - tb_cycle));
      mr_issue(env, entries[0], t_write);
      mr_wait(env, entries[0], t_write, t_done);
      $display("mr_write_load: MR %0d tag 0x%05x written at %0d, done after %0d cycles", entries[0].index,
               entries[0].tag, t_write, t_done - t_write);
      if (t_done - t_write > done_max) done_max = t_done - t_write;
      commands++;
      if (t_done - t_write > MR_BOUND)
        tb_fail("mr_write_load", $sformatf("witnessed MR_WRITE done %0d cycles after its write, bound %0d",
                                           t_done - t_write, MR_BOUND));
      env.cycles(MR_LEAD);
      burst_cycles += tb_cycle - t_start;
      $display("mr_write_load: round %0d, %0d frames reached B in the %0d cycles of the witnessed burst", round,
               hook.delivered - burst0, tb_cycle - t_start);

      wait_sends(env, witness, 40000, "mr_write_load");
      hook.held.delete();
      witness_order(hook, old_qps, new_qps, witness, t_write, t_done, round);
      foreach (old_qps[i]) begin
        hook.watch.delete(old_qps[i].qpn);
        hook.watch.delete(new_qps[i].qpn);
        if (hook.prot.exists(old_qps[i].qpn)) expect_error_state(env, old_qps[i].qpn);
        if (hook.prot.exists(new_qps[i].qpn)) expect_error_state(env, new_qps[i].qpn);
      end

      // BACK-TO-BACK RUN ON THE OTHER ENTRIES, in a second burst
      // The witnesses' errors have run by now. A command that waits behind a hardware error starts late and
      // samples its arguments then, so the next command's arguments are written early only while none waits.
      for (int e = 1; e < MR_ENTRIES; e++) begin
        entries[e].tag = mr_tag(e, round);
        entries[e].len = MR_REGION;
        entries[e].rights = 3'b111;
        entries[e].valid = 1;
      end
      case (round)
        2: entries[1].len = MR_HALF;
        3: entries[2].rights = 3'b101;
        4: entries[3].valid = 0;
        default: ;
      endcase
      for (int e = 1; e < MR_ENTRIES; e++) run.push_back(entries[e]);
      // B's write responses are slowed for the run, so no receive message retires in the burst's first
      // cycles and B's protection check is read in every cycle while the first command arrives.
      burst0 = hook.delivered;
      for (int p = 2; p < 4; p++) env.axi[p].wr_extra = MR_RUN_WRITE_SLOW;
      load_burst(env, hook, MR_RUN_LEAD);
      mr_run(env, run, done_max, commands);
      for (int p = 2; p < 4; p++) env.axi[p].wr_extra = 0;
      burst_cycles += tb_cycle - burst_open;
      $display("mr_write_load: round %0d, %0d frames reached B in the %0d cycles from the run's burst to its end",
               round, hook.delivered - burst0, tb_cycle - burst_open);

      // LATER WRITES ON THE NEW ENTRIES
      for (int e = 0; e < MR_ENTRIES; e++) begin
        if (!entries[e].valid || entries[e].rights != 3'b111) continue;
        mr_post(env, users[e], MR_USER_MSGS, mr_key(e, round), entries[e].base + addr_t'(user_off[e]), PREDICT_PLACE,
                later);
        user_off[e] += MR_USER_MSGS * MR_WITNESS_LEN;
      end
      foreach (later[i]) later[i].any_end = 1;

      // REFUSED WRITES, with nothing written
      foreach (want[i]) want[i] = 0;
      bad_qps.push_back(pool[next_pool++]);
      mr_post(env, bad_qps[$], 1, mr_key(0, round - 1), entries[0].base + addr_t'(user_off[0]), PREDICT_NONE, bad);
      user_off[0] += MR_WITNESS_LEN;
      want[0]++;
      case (round)
        2: begin
          bad_qps.push_back(pool[next_pool++]);
          mr_post(env, bad_qps[$], 1, mr_key(1, round), entries[1].base + addr_t'(MR_HALF - 16), PREDICT_NONE, bad);
          want[3]++;
        end
        3: begin
          bad_qps.push_back(pool[next_pool++]);
          mr_post(env, bad_qps[$], 1, mr_key(2, round), entries[2].base + addr_t'(user_off[2]), PREDICT_NONE, bad);
          want[2]++;
        end
        4: begin
          bad_qps.push_back(pool[next_pool++]);
          mr_post(env, bad_qps[$], 1, mr_key(3, round - 1), entries[3].base + addr_t'(user_off[3]), PREDICT_NONE, bad);
          want[0]++;
        end
        default: ;
      endcase
      foreach (bad[i]) begin
        bad[i].send_status = ST_REMOTE_PROT;
        bad[i].any_end = 1;
        env.model.qps[0][bad[i].qpn].fail_status = ST_REMOTE_PROT;
      end
      wait_sends(env, later, 200000, "mr_write_load");
      wait_sends(env, bad, 200000, "mr_write_load");
      foreach (later[i]) begin
        jsl_tb_msg m = later[i];
        string nacks = "";
        if (hook.prot.exists(m.qpn)) foreach (hook.prot[m.qpn][k]) nacks = {nacks, $sformatf(" 0x%06x", hook.prot[m.qpn][k])};
        if (m.cqe_status[0] != int'(ST_OK) || m.bytes_seen != m.len)
          tb_fail("mr_write_load", $sformatf("%s under the entry's new key completed with status %0d and placed %0d of %0d bytes, PROT NACKs of its QP:%s",
                                             m.describe(), m.cqe_status[0], m.bytes_seen, m.len, nacks));
      end
      expect_refused(env, hook, bad, "mr_write_load");
      foreach (bad_qps[i]) expect_error_state(env, bad_qps[i].qpn);

      // PROTECTION DROPS AT B, the witnesses' refusals counted as KEY
      read_prot(env, prot1);
      want[0] += hook.prot_count - prot_seen0 - bad.size();
      foreach (want[i]) begin
        if (prot1[i] - prot0[i] != want[i])
          tb_fail("mr_write_load", $sformatf("round %0d: protection drop counter %0d of B moved by %0d, expected %0d",
                                             round, i, prot1[i] - prot0[i], want[i]));
      end
    end

    begin
      longint unsigned span = tb_cycle - t_load0;
      real rate = real'(hook.data_to_b - data0) / real'(span);
      bit [31:0] no_buf;
      bit [31:0] a_no_buf;
      ctl.stop = 1;
      env.sw[1].read_counter(int'(DROP_NO_BUF), no_buf);
      env.sw[0].read_counter(int'(DROP_NO_BUF), a_no_buf);
      $display("mr_write_load: %0d load Writes posted, %0d MR_WRITEs, %0d load ACKs thinned, NO_BUF drops %0d at A and %0d at B",
               ctl.posted, commands, ctl.thin.thinned, a_no_buf, no_buf);
      $display("FIGURE mr_write_done_max=%0d cycles, bound %0d (make test ONLY=mr_write_load)", done_max, MR_BOUND);
      $display("FIGURE mr_write_load_rate=%0.3f data packets per cycle into B over the run, %0d gathered frames in %0d burst cycles (make test ONLY=mr_write_load)",
               rate, burst_gathered, burst_cycles);
    end
    env.wait_done();
    env.finish();
  endtask

  // ARGUMENTS REWRITTEN WHILE AN MR_WRITE RUNS
  // The arguments of an MR_WRITE are taken with its CMD write, so a rewrite while it is busy leaves its entry
  // alone. Each round writes an entry's new tag and at once the arguments of another entry (other region,
  // length and rights), during a burst of load. A Write under the new tag must be placed in the entry's
  // region, and one under the same key into the other region refused.
  task automatic test_mr_write_args(jsl_tb_env env);
    witness_hook hook = new();
    jsl_tb_qp pool[$];
    mr_entry e = new();
    mr_entry other = new();
    jsl_tb_msg good[$];
    jsl_tb_msg bad[$];
    longint unsigned t_write;
    longint unsigned t_done;
    int next_pool = 0;
    load_ctl ctl = new();
    jsl_tb_qp load_qps[$];
    load_fabric(env);
    start(env);
    env.fabric[0].hooks.push_back(hook);
    env.fabric[1].hooks.push_back(hook);
    e.index = MR_BASE;
    e.base = env.sw[1].alloc(MR_REGION, 0);
    other.index = MR_BASE + 1;
    other.base = env.sw[1].alloc(MR_REGION, 0);
    other.len = 4096;
    other.rights = 3'b101;
    env.sw[1].mr_write(e.index, e.base, MR_REGION, MR_PD, 3'b111, mr_tag(0, 0));
    connect_range(env, LOAD_QPN, LOAD_QPS, load_qps);
    connect_range(env, MR_POOL_QPN, 2 * MR_ROUNDS, pool);
    foreach (load_qps[i]) hook.load[load_qps[i].qpn] = 1;
    load_start(env, load_qps, ctl);
    for (int round = 1; round <= MR_ROUNDS; round++) begin
      jsl_tb_qp ok_qp = pool[next_pool++];
      jsl_tb_qp bad_qp = pool[next_pool++];
      e.tag = mr_tag(0, round);
      other.tag = mr_tag(1, round);
      load_burst(env, hook);
      mr_args(env, e);
      mr_issue(env, e, t_write);
      mr_args(env, other);
      mr_wait(env, e, t_write, t_done);
      $display("mr_write_args: MR %0d tag 0x%05x written at %0d, arguments rewritten by %0d, done at %0d", e.index,
               e.tag, t_write, t_write + 21, t_done);
      mr_post(env, ok_qp, 2, mr_key(0, round), e.base + addr_t'(round * 1024), PREDICT_PLACE, good);
      mr_post(env, bad_qp, 1, mr_key(0, round), other.base + addr_t'(round * 1024), PREDICT_NONE, bad);
      bad[$].send_status = ST_REMOTE_PROT;
      bad[$].any_end = 1;
      env.model.qps[0][bad_qp.qpn].fail_status = ST_REMOTE_PROT;
      wait_sends(env, good, 100000, "mr_write_args");
      wait_sends(env, bad, 100000, "mr_write_args");
      foreach (good[i]) begin
        if (good[i].bytes_seen != good[i].len)
          tb_fail("mr_write_args", $sformatf("%s placed %0d of %0d bytes", good[i].describe(), good[i].bytes_seen,
                                             good[i].len));
      end
    end
    expect_refused(env, hook, bad, "mr_write_args");
    ctl.stop = 1;
    env.wait_done();
    env.finish();
  endtask

  // A PROT NACK completes the refused Write with REMOTE_PROT, whatever moves its QP to ERROR at the same time.
  task automatic test_prot_nack_status(jsl_tb_env env);
    witness_hook hook = new();
    jsl_tb_qp pool[$];
    jsl_tb_msg bad[$];
    load_ctl ctl = new();
    jsl_tb_qp load_qps[$];
    load_fabric(env);
    start(env);
    env.fabric[0].hooks.push_back(hook);
    env.fabric[1].hooks.push_back(hook);
    connect_range(env, LOAD_QPN, LOAD_QPS, load_qps);
    connect_range(env, MR_POOL_QPN, 64, pool);
    foreach (load_qps[i]) hook.load[load_qps[i].qpn] = 1;
    load_start(env, load_qps, ctl);
    foreach (pool[i]) begin
      if (i % 8 == 0) load_burst(env, hook);
      mr_post(env, pool[i], 1, {18'h3FFFF, 14'(MR_DATA)}, DATA_REGION + 64'h100_0000 + addr_t'(i * 256), PREDICT_NONE,
              bad);
      bad[$].send_status = ST_REMOTE_PROT;
      bad[$].any_end = 1;
      env.model.qps[0][pool[i].qpn].fail_status = ST_REMOTE_PROT;
      env.cycles(rnd(64));
    end
    wait_sends(env, bad, 200000, "prot_nack_status");
    begin
      int flushed = 0;
      foreach (bad[i]) if (bad[i].cqe_status[0] != int'(ST_REMOTE_PROT)) flushed++;
      $display("prot_nack_status: %0d of %0d refused Writes did not complete REMOTE_PROT", flushed, bad.size());
    end
    expect_refused(env, hook, bad, "prot_nack_status");
    ctl.stop = 1;
    env.wait_done();
    env.finish();
  endtask

  // HOLE PROBES BESIDE LINE-RATE TRAFFIC
  // Reduced from the full QP count: HOLE_QPS QPs (+HOLES) keep one hole each for the whole run, and the
  // goodput figure's 64 QPs send four 64 KB Writes each at line rate beside them. A hole costs one hole probe. The ACK timer
  // probes its QP only while an ACK is owed, which each of the wave's later packets can start once, so a
  // hole and its wave cost at most HOLE_WAVE probes until the GAP NACK. A probe every ACK_DELAY while the
  // hole waits would cost about R + 1 ticks over ACK_DELAY, nine at this reorder time.
  localparam int HOLE_QPN = 3000;  // above the goodput QPs
  localparam int HOLE_QPS = 256;
  localparam int HOLE_REORDER_US = 16;
  localparam int HOLE_WAVE = 3;  // one-packet Writes a wave, the first one lost
  localparam int HOLE_LEN = 8;
  localparam int GOOD_QPS = 64;
  localparam int GOOD_MSGS = 4;
  localparam int GOOD_LEN = 65536;
  localparam real GOOD_REQUIRED_PCT = 93.0;
  localparam int HOLE_US_CYCLES = 384;
  localparam int HOLE_ACK_DELAY = 768;

  class hole_rec;
    int qpn;
    int psn;
    longint unsigned t_open;  // first later PSN of the QP reached B
    longint unsigned t_nack;  // GAP NACK naming the hole left B
    longint unsigned probes_open;
    longint unsigned probes_nack;
    int nacks;
  endclass

  // Drops the first copy of the first PSN of each wave, and notes when the hole opened, when its GAP NACK
  // left B, and B's ACK probes of the QP at both moments.
  class hole_hook extends jsl_tb_hook;
    hole_rec holes[longint];
    hole_rec open_of[int];  // the hole each QP waits on
    int other_nacks;
    longint unsigned wire_t[$];  // line time the hole QPs' frames to B took, by cycle of delivery
    int wire_bytes[$];

    function longint key(int qpn, int psn);
      return (longint'(qpn) << 24) | longint'(psn & 24'hFF_FFFF);
    endfunction

    function longint unsigned probes(int qpn);
      return jsl_tb_pkg::probe_ops[1].exists(qpn) ? jsl_tb_pkg::probe_ops[1][qpn] : 0;
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      longint k;
      hole_rec h;
      if (fabric.src_side == 1) begin
        if (f.opcode != OP_ACK || f.data[f.th+TH_OFF_ACK_NACK] != 8'(NACK_GAP)) return;
        k = key(f.dqpn, f.psn);
        if (!holes.exists(k)) begin
          if (open_of.exists(f.dqpn)) other_nacks++;
          return;
        end
        h = holes[k];
        h.nacks++;
        if (h.nacks == 1) begin
          h.t_nack = tb_cycle;
          h.probes_nack = probes(f.dqpn);
        end
        return;
      end
      if (f.opcode > OP_READ_RESP || f.flags[FLAG_RETX]) return;
      k = key(f.dqpn, f.psn);
      if (holes.exists(k) && holes[k].t_open == 0) f.drop = 1;
    endfunction

    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
      hole_rec h;
      if (fabric.src_side == 0 && open_of.exists(f.dqpn)) begin
        wire_t.push_back(tb_cycle);
        wire_bytes.push_back(f.data.size() + WIRE_OVERHEAD);
      end
      if (fabric.src_side != 0 || f.opcode > OP_READ_RESP || f.flags[FLAG_RETX] || !open_of.exists(f.dqpn)) return;
      h = open_of[f.dqpn];
      if (h.t_open != 0 || f.psn == h.psn) return;
      h.t_open = tb_cycle;
      h.probes_open = probes(f.dqpn);
    endfunction
  endclass

  class hole_ctl;
    bit stop;
    int waves;
  endclass

  // a new wave on every hole QP whose last one has completed
  task automatic hole_feed(jsl_tb_env env, jsl_tb_qp qps[$], hole_hook hook, hole_ctl ctl);
    jsl_tb_msg m;
    addr_t src = env.sw[0].alloc(HOLE_QPS * 4096, 0);
    addr_t dst = env.sw[1].alloc(HOLE_QPS * 4096, 0);
    int offset = 0;
    while (!ctl.stop) begin
      foreach (qps[i]) begin
        jsl_tb_qp qp = qps[i];
        hole_rec h;
        if (qp.sq_busy != 0 || ctl.stop) continue;
        if (offset + HOLE_WAVE * 16 > HOLE_QPS * 4096) tb_fail("hole_probe_load", "hole buffer used up");
        h = new();
        h.qpn = qp.qpn;
        h.psn = (int'(qp.send_psn) + qp.next_msn) & 24'hFF_FFFF;
        hook.holes[hook.key(h.qpn, h.psn)] = h;
        hook.open_of[h.qpn] = h;
        for (int n = 0; n < HOLE_WAVE; n++) begin
          env.post(m, 0, qp.qpn, OP_WRITE, HOLE_LEN, 0, 0, 0, dst + addr_t'(offset), PREDICT_PLACE, RKEY_DATA,
                   src + addr_t'(offset));
          offset += 16;
        end
        env.ring(0, qp.qpn);
        ctl.waves++;
      end
      env.cycles(64);
    end
  endtask

  task automatic test_hole_probe_load(jsl_tb_env env);
    hole_hook hook = new();
    hole_ctl ctl = new();
    shared_cqs cqs = new();
    jsl_tb_qp holes[$];
    jsl_tb_qp good[$];
    jsl_tb_msg m;
    int hole_qps = HOLE_QPS;
    longint unsigned t_start;
    longint unsigned probes0;
    real pct;
    real hole_share;
    real required;
    void'($value$plusargs("HOLES=%d", hole_qps));
    figure_fabric(env);
    start(env);
    env.fabric[0].hooks.push_back(hook);
    env.fabric[1].hooks.push_back(hook);
    make_shared_cqs(env, cqs);
    for (int i = 0; i < hole_qps; i++) begin
      jsl_tb_qp a = env.new_qp(0, HOLE_QPN + i, HOLE_QPN + i, 24'($urandom), 24'($urandom));
      jsl_tb_qp b = env.new_qp(1, HOLE_QPN + i, HOLE_QPN + i, a.recv_psn, a.send_psn);
      a.reorder_us = HOLE_REORDER_US;
      b.reorder_us = HOLE_REORDER_US;
      a.timeout_us = 1000;
      b.timeout_us = 1000;
      connect_shared(env, cqs, a, b);
      holes.push_back(a);
    end
    connect_many(env, GOOD_QPS, 24'h000100, 0, good, 1000, 64);
    $display("hole_probe_load: %0d hole QPs and %0d QPs for the goodput up at cycle %0d", hole_qps, GOOD_QPS, tb_cycle);

    // HOLES FIRST, then the line-rate Writes beside them
    fork
      hole_feed(env, holes, hook, ctl);
    join_none
    env.cycles(4 * HOLE_REORDER_US * HOLE_US_CYCLES);
    t_start = tb_cycle;
    probes0 = jsl_tb_pkg::probe_total[1];
    env.model.trace_side = 1;
    env.model.trace_marked = 1;
    env.model.traced_bytes = 0;
    env.model.trace_total = longint'(GOOD_QPS * GOOD_MSGS) * GOOD_LEN;
    for (int n = 0; n < GOOD_MSGS; n++) begin
      foreach (good[i]) begin
        env.post(m, 0, good[i].qpn, OP_WRITE, GOOD_LEN, 0, 0, 0);
        m.traced = 1;
      end
    end
    foreach (good[i]) env.ring(0, good[i].qpn);
    while (env.model.traced_bytes < env.model.trace_total) env.cycles(256);
    ctl.stop = 1;
    if (env.model.t_hi <= env.model.t_lo) tb_fail("hole_probe_load", "no goodput window was traced");
    pct = 100.0 * real'(env.model.trace_total - 2 * (env.model.trace_total / 10)) /
        (real'(env.model.t_hi - env.model.t_lo) * real'(LINE_MILLIBYTES) / 1000.0);
    // The hole QPs' own frames take part of the line from the 64 QPs, so the figure's 93 % applies to the
    // share of the line they leave.
    begin
      longint unsigned hole_wire = 0;
      foreach (hook.wire_t[i])
        if (hook.wire_t[i] >= env.model.t_lo && hook.wire_t[i] < env.model.t_hi) hole_wire += hook.wire_bytes[i];
      hole_share = 100.0 * real'(hole_wire) / (real'(env.model.t_hi - env.model.t_lo) * real'(LINE_MILLIBYTES) / 1000.0);
      required = GOOD_REQUIRED_PCT * (100.0 - hole_share) / 100.0;
    end
    $display("FIGURE hole_goodput_pct=%0.2f of 400 Gb/s on %0d QPs beside %0d hole QPs, whose frames took %0.2f %% of the line; at least %0.2f required (make test ONLY=hole_probe_load)",
             pct, GOOD_QPS, hole_qps, hole_share, required);
    env.wait_done();
    drain(env);

    // PROBES PER HOLE
    begin
      int counted = 0;
      int unnacked = 0;
      longint unsigned total = 0;
      longint unsigned most = 0;
      longint unsigned wait_most = 0;
      int over = 0;
      int bound = HOLE_WAVE;
      // one cycle for each hole timer entry that comes round beside this one
      longint unsigned nack_late = longint'(HOLE_REORDER_US + 1) * HOLE_US_CYCLES + HOLE_ACK_DELAY + NACK_LATENCY +
          hole_qps;
      int late = 0;
      foreach (hook.holes[k]) begin
        hole_rec h = hook.holes[k];
        longint unsigned n;
        if (h.t_open == 0) continue;
        if (h.nacks == 0) begin
          unnacked++;
          continue;
        end
        if (h.nacks > 1) tb_fail("hole_probe_load", $sformatf("hole at PSN 0x%06x of QP %0d NACKed %0d times", h.psn, h.qpn, h.nacks));
        n = h.probes_nack - h.probes_open;
        counted++;
        total += n;
        if (n > most) most = n;
        if (h.t_nack - h.t_open > wait_most) wait_most = h.t_nack - h.t_open;
        if (h.t_nack - h.t_open > nack_late) late++;
        if (h.t_nack - h.t_open < longint'(HOLE_REORDER_US) * HOLE_US_CYCLES)
          tb_fail("hole_probe_load", $sformatf("hole at PSN 0x%06x of QP %0d NACKed %0d cycles after it opened", h.psn,
                                               h.qpn, h.t_nack - h.t_open));
        if (n > bound) over++;
      end
      if (counted == 0) tb_fail("hole_probe_load", "no hole was NACKed");
      $display("hole_probe_load: %0d hole QPs, %0d waves, %0d holes NACKed, %0d repaired otherwise, %0d other GAP NACKs of hole QPs",
               hole_qps, ctl.waves, counted, unnacked, hook.other_nacks);
      $display("hole_probe_load: B handed %0d ACK probes to its context pipeline during the traced Writes, %0.3f a cycle",
               jsl_tb_pkg::probe_total[1] - probes0, real'(jsl_tb_pkg::probe_total[1] - probes0) / real'(tb_cycle - t_start));
      $display("FIGURE hole_probes_per_hole=%0.2f mean, %0d most, bound %0d; longest wait for a GAP NACK %0d cycles (make test ONLY=hole_probe_load)",
               real'(total) / real'(counted), most, bound, wait_most);
      if (over > 0) tb_fail("hole_probe_load", $sformatf("%0d holes took more than %0d probes each", over, bound));
      if (late > 0)
        tb_fail("hole_probe_load", $sformatf("%0d GAP NACKs came more than %0d cycles after their hole opened", late,
                                             nack_late));
      if (pct < required)
        tb_fail("hole_probe_load", $sformatf("%0.2f%% of 400 Gb/s beside the holes, at least %0.2f%% required", pct,
                                             required));
    end
    env.finish();
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "mr_write_load": test_mr_write_load(env);
      "mr_write_args": test_mr_write_args(env);
      "prot_nack_status": test_prot_nack_status(env);
      "hole_probe_load": test_hole_probe_load(env);
      default: found = 0;
    endcase
  endtask

endpackage
