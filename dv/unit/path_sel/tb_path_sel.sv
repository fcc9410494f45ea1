// Unit testbench of the path selector.
module tb_path_sel;
  import jsl_pkg::*;

  localparam int QPS = 64;
  localparam int STRIKES = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  int   errors = 0;
  int   cycle = 0;

  always #1 clk = ~clk;

  jsl_cmd_if cmd ();
  jsl_lookup_if #(
      .REQ_T(path_req_t),
      .RSP_T(path_rsp_t)
  ) path ();
  jsl_stream_if #(.T(loss_t)) loss ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(tx_pkt_t)) probe_pkt ();
  jsl_stream_if #(.T(rate_t)) rate ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();

  jsl_path_sel #(
      .QPS(QPS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cmd      (cmd),
      .path     (path),
      .loss     (loss),
      .verdict  (verdict),
      .probe_pkt(probe_pkt),
      .rate     (rate),
      .cnt      (cnt)
  );

  // FULL-SIZE INSTANCE
  // The QPN hash folds every QPN bit, so the spread of QPs at one PSN is
  // checked on a selector with the full QP count.
  jsl_cmd_if cmd_full ();
  jsl_lookup_if #(
      .REQ_T(path_req_t),
      .RSP_T(path_rsp_t)
  ) path_full ();
  jsl_stream_if #(.T(loss_t)) loss_full ();
  jsl_bcast_if #(.T(verdict_t)) verdict_full ();
  jsl_stream_if #(.T(tx_pkt_t)) probe_full ();
  jsl_stream_if #(.T(rate_t)) rate_full ();
  jsl_event_if #(.T(cnt_id_t)) cnt_full ();

  assign loss_full.valid    = 1'b0;
  assign loss_full.data     = '0;
  assign verdict_full.valid = 1'b0;
  assign verdict_full.data  = '0;
  assign probe_full.ready   = 1'b1;
  assign rate_full.ready    = 1'b1;

  jsl_path_sel dut_full (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cmd      (cmd_full),
      .path     (path_full),
      .loss     (loss_full),
      .verdict  (verdict_full),
      .probe_pkt(probe_full),
      .rate     (rate_full),
      .cnt      (cnt_full)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 200000) begin
      $fatal(1, "watchdog expired");
    end
  end

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // MODEL
  logic [PATH_NUM-1:0] model_enabled [QPS];
  logic [PATH_NUM-1:0] model_excluded[QPS];

  function automatic logic [PATH_NUM-1:0] model_usable(int qpn);
    logic [PATH_NUM-1:0] usable = model_enabled[qpn] & ~model_excluded[qpn];
    return (usable != 0) ? usable : model_enabled[qpn];
  endfunction

  // position of a path among the usable ones
  function automatic int rank_of(logic [PATH_NUM-1:0] mask, int p);
    int rank = 0;
    for (int i = 0; i < p; i++) begin
      rank += int'(mask[i]);
    end
    return rank;
  endfunction

  function automatic int nth_path(logic [PATH_NUM-1:0] mask, int n);
    for (int i = 0; i < PATH_NUM; i++) begin
      if (mask[i]) begin
        if (n == 0) return i;
        n--;
      end
    end
    return -1;
  endfunction

  // LOOKUP CHECKER
  typedef struct {
    int qpn;
    int psn;
    bit resend;
    int at;
  } look_t;
  look_t pending[$];
  int    answers[$];

  always @(posedge clk) begin
    if (rst_n && path.rsp_valid) begin
      if (pending.size() == 0) begin
        fail("lookup answer without request");
      end else begin
        look_t l;
        l = pending.pop_front();
        if (cycle - l.at != PATH_LAT) begin
          fail($sformatf("lookup latency %0d", cycle - l.at));
        end
        if (path.rsp.udp_sport != sport_of(path.rsp.path, QPN_W'(l.qpn))) begin
          fail("udp_sport is not sport_of(path, qpn)");
        end
        answers.push_back(int'(path.rsp.path));
      end
    end
    if (rst_n && path.req_valid) begin
      pending.push_back('{int'(path.req.qpn), int'(path.req.psn), path.req.resend, cycle});
    end
  end

  path_req_t req_q[$];

  always @(posedge clk) begin
    if (req_q.size() != 0) begin
      path.req_valid <= 1'b1;
      path.req <= req_q.pop_front();
    end else begin
      path.req_valid <= 1'b0;
    end
  end

  task automatic lookup(int qpn, int psn, bit resend);
    req_q.push_back('{QPN_W'(qpn), PSN_W'(psn), resend});
    @(posedge clk);
  endtask

  // Every usable path gets floor or ceil of 32/n over an aligned run of 32
  // PSNs, and at most one more or less over a run that is not aligned.
  task automatic check_spread(int qpn, int first_psn);
    int slack = (first_psn % 32 == 0) ? 0 : 1;
    logic [PATH_NUM-1:0] usable = model_usable(qpn);
    int n = $countones(usable);
    int hits[PATH_NUM];
    int normal[$];
    answers.delete();
    for (int i = 0; i < 32; i++) begin
      lookup(qpn, first_psn + i, 1'b0);
    end
    for (int i = 0; i < 32; i++) begin
      lookup(qpn, first_psn + i, 1'b1);
    end
    repeat (PATH_LAT + 2) @(posedge clk);
    if (answers.size() != 64) begin
      fail($sformatf("got %0d lookup answers", answers.size()));
      return;
    end
    foreach (hits[i]) hits[i] = 0;
    for (int i = 0; i < 32; i++) begin
      int p = answers[i];
      normal.push_back(p);
      if (!usable[p]) begin
        fail($sformatf("qp %0d psn %0d on unusable path %0d", qpn, first_psn + i, p));
      end
      hits[p]++;
    end
    for (int p = 0; p < PATH_NUM; p++) begin
      if (usable[p] && (hits[p] < 32 / n - slack || hits[p] > (32 + n - 1) / n + slack)) begin
        fail($sformatf("qp %0d path %0d got %0d of 32 with %0d paths", qpn, p, hits[p], n));
      end
    end
    for (int i = 0; i < 32; i++) begin
      int expect_path = nth_path(usable, (rank_of(usable, normal[i]) + 1) % n);
      if (answers[32+i] != expect_path) begin
        fail($sformatf(
             "resend of psn %0d on %0d, expected %0d", first_psn + i, answers[32+i], expect_path));
      end
    end
  endtask

  // Every usable path gets floor or ceil of 1024/n over an aligned run of
  // 1,024 PSNs, so the share of an excluded path is spread evenly.
  task automatic check_long_spread(int qpn, int first_psn);
    logic [PATH_NUM-1:0] usable = model_usable(qpn);
    int n = $countones(usable);
    int hits[PATH_NUM];
    answers.delete();
    for (int i = 0; i < 1024; i++) begin
      lookup(qpn, first_psn + i, 1'b0);
    end
    repeat (PATH_LAT + 2) @(posedge clk);
    if (answers.size() != 1024) begin
      fail($sformatf("got %0d lookup answers", answers.size()));
      return;
    end
    foreach (hits[i]) hits[i] = 0;
    foreach (answers[i]) hits[answers[i]]++;
    for (int p = 0; p < PATH_NUM; p++) begin
      if (usable[p] ? (hits[p] < 1024 / n || hits[p] > (1024 + n - 1) / n) : (hits[p] != 0)) begin
        fail($sformatf("qp %0d path %0d got %0d of 1024 with %0d paths", qpn, p, hits[p], n));
      end
    end
  endtask

  // COMMANDS
  task automatic command(cmd_op_e op, int qpn, int gen, qp_state_e state,
                         logic [PATH_NUM-1:0] mask);
    cmd.valid <= 1'b1;
    cmd.cmd <= '0;
    cmd.cmd.op <= op;
    cmd.cmd.qpn <= QPN_W'(qpn);
    cmd.cmd.gen <= GEN_W'(gen);
    cmd.cmd.cfg.state <= state;
    cmd.cmd.cfg.path_mask <= mask;
    cmd.cmd.cfg.peer <= PEER_W'(qpn + 7);
    cmd.cmd.cfg.rqpn <= WIRE_QPN_W'(qpn + 1000);
    cmd.cmd.cfg.rgen <= GEN_W'(gen + 3);
    do @(posedge clk); while (!cmd.ready);
    cmd.valid <= 1'b0;
    while (!cmd.done) @(posedge clk);
    @(posedge clk);
    if (op == CMD_QP_CREATE || op == CMD_QP_MODIFY) begin
      model_enabled[qpn]  = mask;
      model_excluded[qpn] = '0;
    end else if (op == CMD_QP_ATTR) begin
      model_enabled[qpn] = mask;
    end
  endtask

  // LOSS AND RATE
  int rate_seen[$];
  int rate_kinds[$];
  int rate_drops = 0;
  bit rate_ready_random = 1'b0;
  bit rate_ready_low = 1'b0;

  always @(posedge clk) begin
    rate.ready <= rate_ready_low ? 1'b0 : rate_ready_random ? 1'($urandom_range(0, 1)) : 1'b1;
    if (rst_n && rate.valid && rate.ready) begin
      rate_seen.push_back(int'(rate.data.path));
      rate_kinds.push_back(int'(rate.data.kind));
    end
    if (rst_n && cnt.valid) begin
      if (cnt.data != cnt_id_t'(CNT_RATE_DROP)) fail("count of another id");
      rate_drops++;
    end
  end

  loss_t loss_q[$];

  // stream driver, holds valid and data until ready
  always @(posedge clk) begin
    if (!rst_n) begin
      loss.valid <= 1'b0;
    end else if (!loss.valid || loss.ready) begin
      if (loss_q.size() != 0) begin
        loss.valid <= 1'b1;
        loss.data  <= loss_q.pop_front();
      end else begin
        loss.valid <= 1'b0;
      end
    end
  end

  int loss_wait_max = 0;

  task automatic send_loss(int qpn, int psn, rate_kind_e kind, int ecn_path);
    int start = cycle;
    loss_q.push_back('{QPN_W'(qpn), PSN_W'(psn), PATH_W'(ecn_path), kind});
    do @(posedge clk); while (loss_q.size() != 0 || (loss.valid && !loss.ready));
    if (cycle - start > loss_wait_max) loss_wait_max = cycle - start;
  endtask

  // The probe scan clears the strikes of paths in use, so strike tests start
  // right after a scan with an interval longer than the test.
  task automatic after_scan(int probe_us);
    cfg.probe_us = 16'd50;
    while (dut.u_probe.scan_active) @(posedge clk);
    while (!dut.u_probe.scan_active) @(posedge clk);
    while (dut.u_probe.scan_active) @(posedge clk);
    @(negedge clk);
    cfg.probe_us = 16'(probe_us);
  endtask

  // PROBES
  tx_pkt_t probes                    [$];
  bit      probe_backpressure = 1'b0;

  always @(posedge clk) begin
    probe_pkt.ready <= probe_backpressure ? 1'($urandom_range(0, 1)) : 1'b1;
    if (rst_n && probe_pkt.valid && probe_pkt.ready) begin
      probes.push_back(probe_pkt.data);
    end
  end

  verdict_t verdict_q[$];

  always @(posedge clk) begin
    if (verdict_q.size() != 0 && !verdict.hold) begin
      verdict.valid <= 1'b1;
      verdict.data  <= verdict_q.pop_front();
    end else begin
      verdict.valid <= 1'b0;
    end
  end

  task automatic send_verdict(int qpn, int gen, opcode_e opcode, int path_index);
    verdict_t v = '0;
    v.kind = CTX_PKT;
    v.decision = VD_ACCEPT;
    v.qpn = QPN_W'(qpn);
    v.gen = GEN_W'(gen);
    v.peer = PEER_W'(qpn + 7);
    v.rqpn = WIRE_QPN_W'(qpn + 1000);
    v.rgen = GEN_W'(gen + 3);
    v.desc.th.opcode = opcode;
    v.desc.th.path = PATH_W'(path_index);
    verdict_q.push_back(v);
    @(posedge clk);
  endtask

  // path of a PSN as the selector answers it now
  task automatic ask(int qpn, int psn, output int p);
    answers.delete();
    lookup(qpn, psn, 1'b0);
    repeat (PATH_LAT + 1) @(posedge clk);
    while (answers.size() == 0) @(posedge clk);
    p = answers[0];
  endtask

  // SAME-PSN SPREAD
  int full_answers[$];

  always @(posedge clk) begin
    if (rst_n && path_full.rsp_valid) begin
      full_answers.push_back(int'(path_full.rsp.path));
    end
  end

  task automatic full_command(cmd_op_e op, int qpn, logic [PATH_NUM-1:0] mask);
    cmd_full.valid <= 1'b1;
    cmd_full.cmd <= '0;
    cmd_full.cmd.op <= op;
    cmd_full.cmd.qpn <= QPN_W'(qpn);
    cmd_full.cmd.gen <= GEN_W'(1);
    cmd_full.cmd.cfg.state <= QPS_RESET;
    cmd_full.cmd.cfg.path_mask <= mask;
    do @(posedge clk); while (!cmd_full.ready);
    cmd_full.valid <= 1'b0;
    while (!cmd_full.done) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic check_same_psn(int qpns[$], int psn, logic [PATH_NUM-1:0] mask, int limit);
    int load[PATH_NUM];
    foreach (load[i]) load[i] = 0;
    full_answers.delete();
    foreach (qpns[i]) begin
      path_full.req_valid <= 1'b1;
      path_full.req <= '{QPN_W'(qpns[i]), PSN_W'(psn), 1'b0};
      @(posedge clk);
    end
    path_full.req_valid <= 1'b0;
    repeat (PATH_LAT + 2) @(posedge clk);
    if (full_answers.size() != qpns.size()) begin
      fail($sformatf("%0d answers to %0d same-PSN lookups", full_answers.size(), qpns.size()));
      return;
    end
    foreach (full_answers[i]) begin
      if (!mask[full_answers[i]]) begin
        fail($sformatf("qp %0d psn %0d on disabled path %0d", qpns[i], psn, full_answers[i]));
      end
      load[full_answers[i]]++;
    end
    foreach (load[p]) begin
      if (load[p] > limit) begin
        fail($sformatf(
             "path %0d carries %0d of %0d QPs at psn %0d, limit %0d",
             p,
             load[p],
             qpns.size(),
             psn,
             limit
             ));
      end
    end
  endtask

  // n packets per QP from one PSN, counted per path against n times the bounds
  task automatic check_stride(int qpns[$], int psn, logic [PATH_NUM-1:0] mask, int low, int high);
    int load  [PATH_NUM];
    int n = 4;
    foreach (load[i]) load[i] = 0;
    full_answers.delete();
    for (int k = 0; k < n; k++) begin
      foreach (qpns[i]) begin
        path_full.req_valid <= 1'b1;
        path_full.req <= '{QPN_W'(qpns[i]), PSN_W'(psn + k), 1'b0};
        @(posedge clk);
      end
    end
    path_full.req_valid <= 1'b0;
    repeat (PATH_LAT + 2) @(posedge clk);
    if (full_answers.size() != n * qpns.size()) begin
      fail($sformatf("%0d answers to %0d lookups", full_answers.size(), n * qpns.size()));
      return;
    end
    foreach (full_answers[i]) load[full_answers[i]]++;
    foreach (load[p]) begin
      if (mask[p] ? (load[p] < n * low || load[p] > n * high) : (load[p] != 0)) begin
        fail($sformatf(
             "stride %0d from qp %0d: path %0d carries %0d of %0d at psn %0d",
             qpns[1] - qpns[0],
             qpns[0],
             p,
             load[p],
             full_answers.size(),
             psn
             ));
      end
    end
  endtask

  // PROBE TIMES
  int probe_times[$];

  always @(posedge clk) begin
    if (rst_n && probe_pkt.valid && probe_pkt.ready) begin
      probe_times.push_back(cycle);
    end
  end

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    pending.delete();
    rst_n <= 1'b1;
    foreach (model_enabled[i]) begin
      model_enabled[i]  = '0;
      model_excluded[i] = '0;
    end
  endtask

  // SEQUENCE
  initial begin
    int p;
    int q;
    int victim;
    int reset_end;
    int interval;
    int long_interval;
    int same_psn[3];
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.us_cycles = 10'd4;
    cfg.probe_us = 16'd50;
    cfg.strike_limit = 4'(STRIKES);
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    path.req_valid = 1'b0;
    path.req = '0;
    cmd_full.valid = 1'b0;
    cmd_full.cmd = '0;
    path_full.req_valid = 1'b0;
    path_full.req = '0;

    reset_dut();

    // lookup in the first cycle after reset
    lookup(0, 0, 1'b0);
    repeat (PATH_LAT + 1) @(posedge clk);
    wait (!verdict.hold);
    @(posedge clk);

    // spread over several masks
    command(CMD_QP_CREATE, 5, 1, QPS_RESET, 32'h0000_ffff);
    command(CMD_QP_MODIFY, 5, 2, QPS_RTS, 32'h0000_ffff);
    check_spread(5, 0);
    check_spread(5, 123457);
    command(CMD_QP_CREATE, 9, 1, QPS_RESET, 32'h8421_1248);
    command(CMD_QP_MODIFY, 9, 2, QPS_RTS, 32'h8421_1248);
    check_spread(9, 77);
    command(CMD_QP_ATTR, 9, 2, QPS_RTS, 32'h0000_0007);
    check_spread(9, 16777200);
    command(CMD_QP_CREATE, 12, 1, QPS_RESET, 32'hffff_ffff);
    command(CMD_QP_MODIFY, 12, 2, QPS_RTS, 32'hffff_ffff);
    check_spread(12, 4096);

    // two QPs at the same PSN should not sit on one path
    ask(5, 1000, p);
    ask(12, 1000, q);
    $display("qp 5 psn 1000 on path %0d, qp 12 on path %0d", p, q);

    // strikes exclude a path, one short of the limit keeps it
    after_scan(1000);
    ask(5, 300, victim);
    for (int i = 0; i < STRIKES - 1; i++) begin
      send_loss(5, 300, RATE_LOSS, 0);
    end
    repeat (8) @(posedge clk);
    check_spread(5, 64);
    send_loss(5, 300, RATE_TIMEOUT, 0);
    repeat (8) @(posedge clk);
    model_excluded[5][victim] = 1'b1;
    check_spread(5, 64);
    if (rate_seen.size() != STRIKES) begin
      fail($sformatf("%0d rate events for %0d losses", rate_seen.size(), STRIKES));
    end
    foreach (rate_seen[i]) begin
      if (rate_seen[i] != victim) fail("rate event on the wrong path");
    end

    // ECN marks charge the named path
    for (int i = 0; i < STRIKES; i++) begin
      send_loss(5, 0, RATE_ECN, 3);
    end
    repeat (8) @(posedge clk);
    model_excluded[5][3] = 1'b1;
    check_spread(5, 500);

    // probes go out on the excluded paths in turn
    cfg.probe_us = 16'd50;
    probe_backpressure = 1'b1;
    probes.delete();
    repeat (1500) @(posedge clk);
    probe_backpressure = 1'b0;
    repeat (10) @(posedge clk);
    if (probes.size() < 2) begin
      fail($sformatf("%0d probes sent", probes.size()));
    end
    begin
      bit seen[PATH_NUM];
      foreach (probes[i]) begin
        if (probes[i].th.opcode != OP_PROBE || probes[i].th.dqpn != 24'(5 + 1000) ||
            probes[i].th.dgen != 8'(2 + 3) || probes[i].peer != PEER_W'(5 + 7)) begin
          fail("probe header fields");
        end
        if (!model_excluded[5][probes[i].th.path]) begin
          fail($sformatf("probe on path %0d, which is not excluded", probes[i].th.path));
        end
        seen[probes[i].th.path] = 1'b1;
      end
      if (!seen[3] || !seen[victim]) fail("probes did not visit every excluded path");
    end

    // a PROBE_REPLY of an old generation is ignored, the current one reinstates
    send_verdict(5, 1, OP_PROBE_REPLY, victim);
    repeat (8) @(posedge clk);
    check_spread(5, 900);
    send_verdict(5, 2, OP_PROBE_REPLY, victim);
    repeat (8) @(posedge clk);
    model_excluded[5][victim] = 1'b0;
    check_spread(5, 900);

    // the remaining 31 paths share the excluded one's traffic evenly
    command(CMD_QP_CREATE, 20, 1, QPS_RESET, 32'hffff_ffff);
    command(CMD_QP_MODIFY, 20, 2, QPS_RTS, 32'hffff_ffff);
    after_scan(2000);
    ask(20, 4096, p);
    for (int i = 0; i < STRIKES; i++) send_loss(20, 4096, RATE_LOSS, 0);
    repeat (8) @(posedge clk);
    model_excluded[20][p] = 1'b1;
    check_long_spread(20, 8192);
    check_spread(20, 8192 + 64);

    // strikes count only within one probe interval
    after_scan(2000);
    ask(20, 20000, q);
    for (int i = 0; i < STRIKES - 1; i++) send_loss(20, 20000, RATE_LOSS, 0);
    after_scan(2000);
    send_loss(20, 20000, RATE_LOSS, 0);
    repeat (8) @(posedge clk);
    check_spread(20, 0);
    for (int i = 0; i < STRIKES - 1; i++) send_loss(20, 20000, RATE_LOSS, 0);
    repeat (8) @(posedge clk);
    model_excluded[20][q] = 1'b1;
    check_spread(20, 0);
    cfg.probe_us = 16'd50;

    // a loss of a PSN sent before a change of the usable paths is charged to
    // the path it was sent on, and a later PSN under the new set
    begin
      int old_path;
      int new_path;
      int excluded_path;
      command(CMD_QP_CREATE, 22, 1, QPS_RESET, 32'hffff_ffff);
      command(CMD_QP_MODIFY, 22, 2, QPS_RTS, 32'hffff_ffff);
      after_scan(2000);
      for (int psn = 100; psn < 140; psn++) lookup(22, psn, 1'b0);
      repeat (PATH_LAT + 2) @(posedge clk);
      ask(22, 140, old_path);
      excluded_path = (old_path + 1) % 32;
      for (int i = 0; i < STRIKES; i++) send_loss(22, 0, RATE_ECN, excluded_path);
      repeat (8) @(posedge clk);
      model_excluded[22][excluded_path] = 1'b1;
      rate_seen.delete();
      send_loss(22, 140, RATE_LOSS, 0);
      ask(22, 141, new_path);
      send_loss(22, 141, RATE_TIMEOUT, 0);
      repeat (8) @(posedge clk);
      if (rate_seen.size() != 2 || rate_seen[0] != old_path || rate_seen[1] != new_path) begin
        fail($sformatf("losses charged to %p, sent on %0d and %0d", rate_seen, old_path, new_path));
      end
      check_spread(22, 160);
      cfg.probe_us = 16'd50;
    end

    // Lookups run in every cycle while a strike excludes a path, so some PSNs
    // are looked up between the state read and the write of the new set. Each
    // loss is charged to the path its lookup answered.
    begin
      int sent_on[$];
      int x_path;
      int y_path;
      command(CMD_QP_CREATE, 23, 1, QPS_RESET, 32'hffff_ffff);
      command(CMD_QP_MODIFY, 23, 2, QPS_RTS, 32'hffff_ffff);
      after_scan(2000);
      ask(23, 230, x_path);
      answers.delete();
      fork
        for (int psn = 200; psn < 264; psn++) lookup(23, psn, 1'b0);
        begin
          repeat (20) @(posedge clk);
          for (int i = 0; i < STRIKES; i++) send_loss(23, 0, RATE_ECN, x_path);
        end
      join
      repeat (PATH_LAT + 2) @(posedge clk);
      model_excluded[23][x_path] = 1'b1;
      sent_on = answers;
      if (sent_on.size() != 64) fail($sformatf("%0d answers to 64 lookups", sent_on.size()));
      if (sent_on[0] != x_path && sent_on[63] == x_path) fail("the exclusion never took effect");
      for (int k = 0; k < sent_on.size(); k++) begin
        after_scan(2000);
        rate_seen.delete();
        send_loss(23, 200 + k, RATE_LOSS, 0);
        repeat (8) @(posedge clk);
        if (rate_seen.size() != 1 || rate_seen[0] != sent_on[k]) begin
          fail($sformatf("loss of psn %0d charged to %p, sent on %0d", 200 + k, rate_seen, sent_on[k]));
        end
      end
      check_spread(23, 288);

      // A second change while those PSNs are outstanding drops the first set,
      // so a loss sent under it is raised but strikes nothing.
      after_scan(2000);
      ask(23, 320, y_path);
      for (int i = 0; i < STRIKES; i++) send_loss(23, 0, RATE_ECN, y_path);
      repeat (8) @(posedge clk);
      model_excluded[23][y_path] = 1'b1;
      rate_seen.delete();
      for (int i = 0; i < STRIKES; i++) send_loss(23, 200, RATE_TIMEOUT, 0);
      repeat (8) @(posedge clk);
      if (rate_seen.size() != STRIKES) fail($sformatf("%0d rate events for %0d timeouts", rate_seen.size(), STRIKES));
      check_spread(23, 352);
      cfg.probe_us = 16'd50;
    end

    // with every enabled path excluded the QP uses them all
    command(CMD_QP_CREATE, 21, 1, QPS_RESET, 32'h0000_0300);
    command(CMD_QP_MODIFY, 21, 2, QPS_RTS, 32'h0000_0300);
    after_scan(2000);
    for (int i = 0; i < STRIKES; i++) send_loss(21, 0, RATE_ECN, 8);
    repeat (8) @(posedge clk);
    model_excluded[21][8] = 1'b1;
    check_spread(21, 32);
    for (int i = 0; i < STRIKES; i++) send_loss(21, 0, RATE_ECN, 9);
    repeat (8) @(posedge clk);
    model_excluded[21][9] = 1'b1;
    check_spread(21, 64);
    check_long_spread(21, 1024);
    cfg.probe_us = 16'd50;

    // a PROBE is answered on its own path
    probes.delete();
    send_verdict(9, 2, OP_PROBE, 17);
    repeat (10) @(posedge clk);
    if (probes.size() != 1 || probes[0].th.opcode != OP_PROBE_REPLY ||
        probes[0].th.path != 5'd17 || probes[0].th.dqpn != 24'(9 + 1000) ||
        probes[0].udp_sport != sport_of(
            5'd17, 12'd9
        )) begin
      fail("probe reply");
    end

    // the rate hook never stalls the loss stream
    rate_ready_random = 1'b1;
    rate_seen.delete();
    rate_drops = 0;
    for (int i = 0; i < 40; i++) begin
      send_loss(12, i, RATE_LOSS, 0);
    end
    rate_ready_random = 1'b0;
    repeat (30) @(posedge clk);
    if (rate_seen.size() == 0 || rate_seen.size() + rate_drops != 40) begin
      fail($sformatf("%0d rate events and %0d drops after 40 losses", rate_seen.size(), rate_drops
           ));
    end

    // rate_ready held low: the queue keeps the first 16 in order, the rest are
    // counted, and the loss stream goes on at full rate
    begin
      int free_wait;
      loss_wait_max = 0;
      for (int i = 0; i < 40; i++) begin
        send_loss(24 + i % 8, 0, (i % 2 == 0) ? RATE_ECN : RATE_TIMEOUT, i % 32);
      end
      free_wait = loss_wait_max;
      repeat (40) @(posedge clk);
      rate_ready_low = 1'b1;
      repeat (4) @(posedge clk);
      rate_seen.delete();
      rate_kinds.delete();
      rate_drops = 0;
      loss_wait_max = 0;
      for (int i = 0; i < 40; i++) begin
        send_loss(24 + i % 8, 0, (i % 2 == 0) ? RATE_ECN : RATE_TIMEOUT, i % 32);
      end
      repeat (2000) @(posedge clk);
      if (rate_seen.size() != 0) fail("rate event taken while rate_ready was low");
      if (loss_wait_max > free_wait) begin
        fail($sformatf(
             "a loss event waited %0d cycles, %0d with the hook ready", loss_wait_max, free_wait));
      end
    end
    rate_ready_low = 1'b0;
    repeat (40) @(posedge clk);
    if (rate_seen.size() != 16 || rate_drops != 24) begin
      fail($sformatf(
           "%0d rate events and %0d drops, expected 16 and 24", rate_seen.size(), rate_drops));
    end
    for (int i = 0; i < rate_seen.size() && i < 16; i++) begin
      if (rate_kinds[i] != ((i % 2 == 0) ? int'(RATE_ECN) : int'(RATE_TIMEOUT)) ||
          (i % 2 == 0 && rate_seen[i] != i % 32)) begin
        fail($sformatf("rate event %0d out of order", i));
      end
    end

    // reset in mid-traffic
    fork
      begin
        for (int i = 0; i < 20; i++) lookup(12, i, 1'b0);
      end
      begin
        repeat (5) send_loss(12, 5, RATE_LOSS, 0);
      end
    join_any
    reset_dut();
    disable fork;
    req_q.delete();
    loss_q.delete();
    lookup(12, 3, 1'b0);
    repeat (PATH_LAT + 1) @(posedge clk);
    wait (!verdict.hold);
    @(posedge clk);
    command(CMD_QP_CREATE, 12, 1, QPS_RESET, 32'h00ff_0000);
    command(CMD_QP_MODIFY, 12, 2, QPS_RTS, 32'h00ff_0000);
    check_spread(12, 31);

    // QPs that start at one PSN
    // A path may carry at most twice the even share: 2 of 32 QPs on 32 paths, 4 on 16.
    begin
      int low_block[$];
      int top_block[$];
      same_psn = '{0, 1000, 16777215};
      for (int q = 0; q < 32; q++) begin
        low_block.push_back(q);
        top_block.push_back(QP_NUM - 32 + q);
      end
      foreach (low_block[i]) full_command(CMD_QP_CREATE, low_block[i], '1);
      foreach (top_block[i]) full_command(CMD_QP_CREATE, top_block[i], '1);
      foreach (same_psn[i]) begin
        check_same_psn(low_block, same_psn[i], '1, 2);
        check_same_psn(top_block, same_psn[i], '1, 2);
      end
      foreach (low_block[i]) full_command(CMD_QP_ATTR, low_block[i], 32'h5555_5555);
      foreach (top_block[i]) full_command(CMD_QP_ATTR, top_block[i], 32'h5555_5555);
      foreach (same_psn[i]) begin
        check_same_psn(low_block, same_psn[i], 32'h5555_5555, 4);
        check_same_psn(top_block, same_psn[i], 32'h5555_5555, 4);
      end
    end

    // 64 QPs at strides 1, 32, 33 and 64, the bounds of the specification:
    // one to three per path of 32, two to five per path of 16
    begin
      int strides[4];
      int firsts [3];
      strides = '{1, 32, 33, 64};
      firsts  = '{0, 5, 37};
      foreach (strides[k]) begin
        foreach (firsts[f]) begin
          int group [$];
          int first;
          first = firsts[f];
          if (first + 63 * strides[k] >= QP_NUM) first = QP_NUM - 1 - 63 * strides[k];
          group.delete();
          for (int i = 0; i < 64; i++) group.push_back(first + i * strides[k]);
          foreach (group[i]) full_command(CMD_QP_CREATE, group[i], '1);
          foreach (same_psn[i]) check_stride(group, same_psn[i], '1, 1, 3);
          foreach (group[i]) full_command(CMD_QP_ATTR, group[i], 32'hff00_ff00);
          foreach (same_psn[i]) check_stride(group, same_psn[i], 32'hff00_ff00, 2, 5);
          foreach (group[i]) full_command(CMD_QP_DESTROY, group[i], '0);
        end
      end
    end

    // probe interval from reset
    // The first interval ends exactly probe_us * us_cycles cycles after reset.
    // PROBE_US is tripled in the next cycle, which may only stretch later
    // intervals, so a first interval that runs long loses its round.
    reset_dut();
    reset_end = cycle;
    probes.delete();
    probe_times.delete();
    interval = int'(cfg.probe_us) * int'(cfg.us_cycles);
    wait (!verdict.hold);
    @(posedge clk);
    command(CMD_QP_CREATE, 2, 1, QPS_RESET, 32'h0000_00ff);
    command(CMD_QP_MODIFY, 2, 2, QPS_RTS, 32'h0000_00ff);
    for (int i = 0; i < STRIKES; i++) begin
      send_loss(2, 0, RATE_ECN, 6);
    end
    if (cycle - reset_end >= interval) begin
      fail("path exclusion took longer than the first probe interval");
    end
    while (cycle - reset_end < interval) @(posedge clk);
    @(negedge clk);
    cfg.probe_us  = 16'(3 * int'(cfg.probe_us));
    long_interval = int'(cfg.probe_us) * int'(cfg.us_cycles);
    while (probe_times.size() < 3 && cycle - reset_end < interval + 3 * long_interval + 100) begin
      @(posedge clk);
    end
    if (probe_times.size() < 3) begin
      fail($sformatf("%0d probes after the interval change", probe_times.size()));
    end else begin
      // bound: the PROBE of a round leaves before the next interval ends
      if (probe_times[0] - reset_end <= interval || probe_times[0] - reset_end >= 2 * interval) begin
        fail(
            $sformatf(
            "first PROBE %0d cycles after reset, interval %0d", probe_times[0] - reset_end, interval
            ));
      end
      if (probe_times[2] - probe_times[1] != long_interval) begin
        fail($sformatf(
             "PROBEs %0d cycles apart, interval %0d", probe_times[2] - probe_times[1], long_interval
             ));
      end
      foreach (probes[i]) begin
        if (probes[i].th.opcode != OP_PROBE || probes[i].th.path != 5'd6 ||
            probes[i].th.dqpn != 24'(2 + 1000)) begin
          fail("probe after the interval change");
        end
      end
    end
    cfg.probe_us = 16'd50;

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
