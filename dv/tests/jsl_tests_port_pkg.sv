package jsl_tests_port_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;
  import jsl_tests_pkg::*;

  // RESET OUTPUTS
  localparam int RESET_QPS = 4;
  localparam int RESET_CYCLES = 8;  // rst_n low this long at each reset
  localparam int RESET_SEND_LEN = 8192;  // Writes from A
  localparam int RESET_PLACE_LEN = 4096;  // Writes from B, placed at A
  localparam int RESET_MSGS = 3;
  localparam int RESET_POINT_LIMIT = 100000;  // cycles to wait for the traffic to reach a reset point
  localparam int STRAY_BYTES = 300;  // frame offered in the first cycle after reset
  localparam int SWEEP_LIMIT = 40000;
  localparam int FAULT_LINES = 40;

  // MAC ERROR FLAG
  localparam int USER_CLEAN = 0;  // rx_tuser low throughout
  localparam int USER_EARLY = 1;  // high on every beat but the last
  localparam int USER_LAST = 2;  // high on the last beat
  localparam int USER_QPS = 12;
  localparam int USER_EARLY_QPS = 6;
  localparam int USER_LAST_QPS = 3;
  localparam int USER_FRAME_MIN = 400;
  localparam int USER_FRAME_MAX = 3300;
  localparam int WRITE_FRAME_BYTES = 82;  // Ethernet, IPv4, UDP, WRITE header and CRC around the payload
  localparam int USER_TIMEOUT_US = 50;  // resends come well after the counters are read
  localparam int USER_SETTLE = 4000;

  // ACKS PER PACKET
  localparam int ACK_QPN = 120;
  localparam int ACK_SPACED = 12;
  localparam int ACK_SPACING = 400;
  localparam int ACK_BURST = 24;  // three times the message credit
  localparam int ACK_DELAY_RESET = 768;
  localparam int ACK_BURST_LIMIT = 30000;  // well inside the 200 us timeout, so no ACK_REQ is needed

  // SMALL-MESSAGE RATE
  localparam int RATE_QPS = 10;
  localparam int RATE_MSGS = 160;
  localparam int RATE_LEN = 64;
  localparam int RATE_STRIDE = 128;  // one host beat per buffer
  localparam int RATE_HOST_LAT = 2;
  localparam real RATE_MIN = 0.9;

  // IMMEDIATE PEER
  localparam int ACK_BYTES = 36;  // ACK transport header without a SACK bitmap
  localparam int ACK_OFF_CUM = 25;
  localparam int ACK_OFF_CREDIT = 29;
  localparam int ACK_OFF_NACK = 32;
  localparam int ACK_OFF_FLAGS = 34;
  localparam int PEER_SETTLE = 1000;  // room for a stray resend or ACK_REQ after the last CQE
  localparam int DROP_ID_FIRST = 1;  // drop counters of A, none of which may move
  localparam int DROP_ID_LAST = 37;
  localparam int TX_PKTS_ID = 53;
  localparam int PEER_QUIET[5] = '{int'(CNT_RETX_NACK), int'(CNT_RETX_TIMEOUT), int'(CNT_TIMEOUTS),
                                   int'(CNT_ACK_REQ), int'(DROP_ACK_WINDOW)};  // counters of A that stay still

  // FORGED ACKS AND ACK LOAD
  localparam int FORGE_NONE = 0;
  localparam int FORGE_AFTER = 1;  // forged ACK in the frame after the real one
  localparam int FORGE_BEFORE = 2;  // forged ACK in the frame before the real one
  localparam int FORGE_PCT = 20;
  localparam int FORGE_OFFSET = 1 << 20;  // added to the real cumulative PSN
  localparam int FORGE_QPS = 10;
  localparam int FORGE_MSGS = 80;
  localparam int LOAD_QPS = 48;  // default of +QPS
  localparam int LOAD_MSGS = 30;
  localparam int LOAD_TIMEOUT_US = 20;  // far above the peer's round trip, short enough to show a lost ACK
  localparam int LOAD_LIMIT = 200000;
  localparam int STEADY_LO_PCT = 10;
  localparam int STEADY_HI_PCT = 80;
  localparam int LOAD_QUIET[4] = '{int'(CNT_RETX_NACK), int'(CNT_RETX_TIMEOUT), int'(CNT_TIMEOUTS), int'(CNT_ACK_REQ)};
  localparam string LOAD_QUIET_NAMES[4] = '{"RETX_NACK", "RETX_TIMEOUT", "TIMEOUTS", "ACK_REQ"};

  // CE MARKS UNDER ACK LOAD
  localparam int MARK_TIMEOUT_US = 16;
  localparam int MARK_PCT = 20;  // one first send in five marked
  localparam int MARK_HALF_PCT = 50;

  // OUTPUTS THAT MUST BE LOW IN RESET
  function automatic void add_high(ref string names[$], input string name, input logic value);
    if (value !== 1'b0) names.push_back(name);
  endfunction

  function automatic void high_outputs(jsl_tb_env env, int side, ref string names[$]);
    virtual jsl_tb_mac_if mac = env.mac_vif[side];
    virtual jsl_tb_apb_if apb = env.apb_vif[side];
    add_high(names, "rx_tready", mac.rx_tready);
    add_high(names, "tx_tvalid", mac.tx_tvalid);
    add_high(names, "pready", apb.pready);
    add_high(names, "rate_valid", apb.rate_valid);
    for (int port = 0; port < 2; port++) begin
      virtual jsl_tb_axi_if axi = env.axi_vif[2*side+port];
      string m = $sformatf("m%0d_", port);
      add_high(names, {m, "awvalid"}, axi.awvalid);
      add_high(names, {m, "wvalid"}, axi.wvalid);
      add_high(names, {m, "bready"}, axi.bready);
      add_high(names, {m, "arvalid"}, axi.arvalid);
      add_high(names, {m, "rready"}, axi.rready);
    end
  endfunction

  // Samples both instances on the falling edge, half a cycle from every change, so the first cycle of a
  // reset is the one right after the edge that drove rst_n low.
  class reset_watch;
    jsl_tb_env env;
    virtual jsl_tb_apb_if vif;  // clock of both instances
    string round = "power-on reset";
    longint unsigned cycle;
    longint unsigned low_cycles[2];
    int low_run[2];  // cycles of the present reset so far
    longint unsigned ready_rise[2];  // first cycle with rx_tready high since the last reset, 0 before
    int high_cycles[string];  // reset cycles in which each output of either instance was high
    int high_first[string];  // of those, first cycles of a reset
    string faults[$];
    int fault_count;

    function new(jsl_tb_env env);
      this.env = env;
      vif = env.apb_vif[0];
    endfunction

    // Clock events stay in class methods on the class's own interface handle, because Verilator evaluates
    // an event on a task argument's members before the argument exists.
    task fall();
      @(negedge vif.clk);
    endtask

    task run();
      forever begin
        fall();
        cycle++;
        for (int s = 0; s < 2; s++) sample(s);
      end
    endtask

    function void sample(int s);
      string names[$];
      string list = "";
      if (env.apb_vif[s].rst_n !== 1'b0) begin
        low_run[s] = 0;
        if (ready_rise[s] == 0 && env.mac_vif[s].rx_tready === 1'b1) ready_rise[s] = cycle;
        return;
      end
      low_run[s]++;
      low_cycles[s]++;
      ready_rise[s] = 0;
      high_outputs(env, s, names);
      if (names.size() == 0) return;
      fault_count++;
      foreach (names[i]) begin
        string name = {side_name(s), " ", names[i]};
        high_cycles[name] = high_cycles.exists(name) ? high_cycles[name] + 1 : 1;
        if (!high_first.exists(name)) high_first[name] = 0;
        if (low_run[s] == 1) high_first[name]++;
        list = {list, " ", names[i]};
      end
      if (faults.size() < FAULT_LINES)
        faults.push_back($sformatf("%s, instance %s, reset cycle %0d of %0d:%s", round, side_name(s), low_run[s],
                                   RESET_CYCLES, list));
    endfunction

    function string summary();
      string text = "";
      foreach (high_cycles[name])
        text = {text, $sformatf("\n    %s high in %0d reset cycles, %0d of them first cycles", name, high_cycles[name],
                                high_first[name])};
      return text;
    endfunction
  endclass

  // TRAFFIC FOR THE RESET POINTS
  // Software returns no CQE while a reset point is awaited, so the APB port is idle when rst_n falls.
  task automatic reset_traffic(jsl_tb_env env, ref jsl_tb_qp qps[$]);
    jsl_tb_msg m;
    qps.delete();
    connect_many(env, RESET_QPS, 24'h000800, 0, qps);
    for (int s = 0; s < 2; s++) foreach (env.sw[s].cq_list[i]) env.sw[s].hold_cq[env.sw[s].cq_list[i]] = 1;
    for (int n = 0; n < RESET_MSGS; n++) begin
      foreach (qps[i]) begin
        env.post(m, 0, qps[i].qpn, OP_WRITE, RESET_SEND_LEN, 0, 0, 0);
        env.post(m, 1, qps[i].qpn, OP_WRITE, RESET_PLACE_LEN, 0, 0, 0);
      end
    end
    foreach (qps[i]) begin
      env.ring(0, qps[i].qpn);
      env.ring(1, qps[i].qpn);
    end
  endtask

  // Returns on the rising edge after the cycle in which the point was seen, so the reset that starts there
  // meets the transfer still under way.
  task automatic await_point(jsl_tb_env env, reset_watch watch, int point, output string seen);
    longint unsigned deadline = tb_cycle + RESET_POINT_LIMIT;
    seen = "";
    if (point == 2) begin
      env.cycles(500 + rnd(3000));
      seen = "a random cycle of the traffic";
      return;
    end
    while (seen == "") begin
      watch.fall();
      if (tb_cycle > deadline) tb_fail("reset_outputs", $sformatf("traffic never reached reset point %0d", point));
      if (point == 0) begin
        for (int port = 0; port < 2; port++) begin
          virtual jsl_tb_axi_if axi = env.axi_vif[port];
          if (axi.wvalid === 1'b1 && axi.wlast === 1'b0 && seen == "")
            seen = $sformatf("A's m%0d_wvalid inside a payload burst", port);
        end
      end else if (env.mac_vif[0].tx_tvalid === 1'b1 && env.mac_vif[0].tx_tlast === 1'b0 &&
                   env.mac[0].tx_bytes.size() > 0) begin
        seen = $sformatf("A's tx_tvalid after %0d bytes of a frame", env.mac[0].tx_bytes.size());
      end
    end
    env.cycles(1);
  endtask

  // A frame to the instance, whatever its content, since it must be dropped DISABLED.
  function automatic jsl_tb_frame stray_frame(jsl_tb_env env, int side);
    jsl_tb_frame f = new();
    f.data = new[STRAY_BYTES];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    for (int i = 0; i < 6; i++) begin
      f.data[i] = env.sw[side].mac[47-8*i-:8];
      f.data[6+i] = env.sw[1-side].mac[47-8*i-:8];
    end
    f.data[12] = 8'h08;
    f.data[13] = 8'h00;
    f.src_side = 1 - side;
    return f;
  endfunction

  // RESET AND THE FIRST CYCLE AFTER IT
  // rst_n is low for RESET_CYCLES. A frame waits at each MAC from the last reset cycle, so its first beat
  // is offered in the first cycle after reset, and an APB read of ID has its setup phase in that cycle.
  // pready is sampled on the falling edge of the access phase, which both simulators see alike.
  task automatic reset_and_release(jsl_tb_env env, reset_watch watch);
    env.reset_both(RESET_CYCLES - 2);
    for (int s = 0; s < 2; s++) env.mac[s].rx_q.push_back(stray_frame(env, s));
    env.cycles(1);
    for (int s = 0; s < 2; s++) begin
      env.apb_vif[s].rst_n <= 1'b1;
      env.apb_vif[s].psel <= 1'b1;
      env.apb_vif[s].penable <= 1'b0;
      env.apb_vif[s].pwrite <= 1'b0;
      env.apb_vif[s].paddr <= R_ID;
    end
    env.cycles(1);
    for (int s = 0; s < 2; s++) env.apb_vif[s].penable <= 1'b1;
    watch.fall();
    for (int s = 0; s < 2; s++) begin
      $display("reset_outputs: %s in the access phase after reset: rst_n %b psel %b penable %b pready %b",
               side_name(s), env.apb_vif[s].rst_n, env.apb_vif[s].psel, env.apb_vif[s].penable, env.apb_vif[s].pready);
      if (env.apb_vif[s].pready !== 1'b1)
        tb_fail("reset_outputs", $sformatf("%s: pready %b in the access phase of the first APB read after reset",
                                           side_name(s), env.apb_vif[s].pready));
      if (env.apb_vif[s].pslverr !== 1'b0 || env.apb_vif[s].prdata !== ID_VALUE)
        tb_fail("reset_outputs", $sformatf("%s: first APB read after reset gave 0x%08x with pslverr %b",
                                           side_name(s), env.apb_vif[s].prdata, env.apb_vif[s].pslverr));
    end
    env.cycles(1);
    for (int s = 0; s < 2; s++) begin
      env.apb_vif[s].psel <= 1'b0;
      env.apb_vif[s].penable <= 1'b0;
    end
    for (int s = 0; s < 2; s++) begin
      env.apb[s].lock.put();
      env.sw[s].hold_cq.delete();
    end
  endtask

  // rx_tready stays low while STATUS[0] reads 0 and rises with it. Two cycles are allowed between the two,
  // for a read whose data is taken in its setup phase.
  task automatic await_sweep(jsl_tb_env env, reset_watch watch, int side);
    bit [31:0] value;
    for (int tries = 0;; tries++) begin
      env.sw[side].apb.read(R_STATUS, value);
      if (value[0]) break;
      if (watch.ready_rise[side] != 0 && watch.cycle - watch.ready_rise[side] > 2)
        tb_fail("reset_outputs", $sformatf("%s: rx_tready high %0d cycles before STATUS[0] after reset",
                                           side_name(side), watch.cycle - watch.ready_rise[side]));
      if (tries * 8 > SWEEP_LIMIT) tb_fail("reset_outputs", $sformatf("%s: STATUS[0] still clear", side_name(side)));
      env.cycles(8);
    end
    for (int i = 0; watch.ready_rise[side] == 0; i++) begin
      if (i > 64)
        tb_fail("reset_outputs", $sformatf("%s: rx_tready still low 64 cycles after STATUS[0]", side_name(side)));
      env.cycles(1);
    end
  endtask

  // The frame offered at once is taken when rx_tready rises, before software sets CTRL.enable.
  task automatic expect_stray_dropped(jsl_tb_env env, int side);
    bit [31:0] value;
    for (int i = 0; i < 64; i++) begin
      env.sw[side].read_counter(int'(DROP_DISABLED), value);
      if (value != 0) break;
      env.cycles(64);
    end
    if (value != 1)
      tb_fail("reset_outputs", $sformatf("%s counts %0d DISABLED drops after reset, expected 1 for the frame %s",
                                         side_name(side), value, "offered in the first cycle"));
  endtask

  // TESTS
  // Traffic both ways (A sends 8 KB Writes and places B's 4 KB Writes), then a reset of both instances
  // inside a payload burst's W beats at A, in the middle of a frame on A's transmit stream, and at a random
  // point. Every valid and ready output must be low in every reset cycle, the first included.
  task automatic test_reset_outputs(jsl_tb_env env);
    reset_watch watch = new(env);
    string point_name[3] = '{"W beats", "transmit frame", "random point"};
    jsl_tb_qp qps[$];
    jsl_tb_msg m;
    string seen;
    fork
      watch.run();
    join_none
    start(env);
    for (int point = 0; point < 3; point++) begin
      reset_traffic(env, qps);
      await_point(env, watch, point, seen);
      watch.round = $sformatf("reset at %s (%s)", point_name[point], seen);
      $display("reset_outputs: reset at cycle %0d, %s", tb_cycle, watch.round);
      reset_and_release(env, watch);
      fork
        await_sweep(env, watch, 0);
        await_sweep(env, watch, 1);
      join
      env.bring_up();
      for (int s = 0; s < 2; s++) expect_stray_dropped(env, s);
    end

    foreach (watch.faults[i]) $display("reset_outputs: %s", watch.faults[i]);
    for (int s = 0; s < 2; s++) begin
      if (watch.low_cycles[s] < 3 * RESET_CYCLES)
        tb_fail("reset_outputs", $sformatf("only %0d reset cycles of %s were checked", watch.low_cycles[s],
                                           side_name(s)));
    end
    if (watch.fault_count != 0)
      tb_fail("reset_outputs", $sformatf("%0d reset cycles with a valid or ready output high, expected none:%s",
                                         watch.fault_count, watch.summary()));
    $display("reset_outputs: %0d and %0d reset cycles checked", watch.low_cycles[0], watch.low_cycles[1]);

    // clean run after the last reset
    qps.delete();
    connect_many(env, RESET_QPS, 24'h000900, 0, qps);
    foreach (qps[i]) begin
      env.post(m, 0, qps[i].qpn, OP_WRITE, RESET_SEND_LEN, 0, 0);
      env.post(m, 1, qps[i].qpn, OP_WRITE, RESET_PLACE_LEN, 0, 0);
    end
    env.wait_done();
    env.finish();
  endtask

  // Marks the first copy of each watched QP's WRITE with its rx_tuser pattern.
  class user_hook extends jsl_tb_hook;
    int kind[int];  // by QP
    int frames[3];
    int beats_min = 1 << 30;
    int beats_max;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      int beats;
      if (fabric.src_side != 0 || f.opcode != OP_WRITE || f.flags[FLAG_RETX] || !kind.exists(f.dqpn)) return;
      beats = (f.data.size() + MAC_KW - 1) / MAC_KW;
      if (beats < beats_min) beats_min = beats;
      if (beats > beats_max) beats_max = beats;
      if (kind[f.dqpn] == USER_EARLY) f.user_early = 1;
      if (kind[f.dqpn] == USER_LAST) f.mac_err = 1;
      frames[kind[f.dqpn]]++;
    endfunction
  endclass

  // Twelve one-packet Writes of 2 to 13 beats, one per QP: six with rx_tuser high on every beat but the
  // last, three with it low throughout and three with it high on the last beat. Only those three are
  // MAC_ERR drops. The counters are read before the timeout resends the dropped ones.
  task automatic test_mac_user_last(jsl_tb_env env);
    user_hook hook = new();
    jsl_tb_qp qps[$];
    jsl_tb_msg msgs[$];
    jsl_tb_msg m;
    int kinds[$];
    longint unsigned deadline;
    bit placed;
    int mac_err;
    int accepted;
    start(env);
    env.fabric[0].hooks.push_back(hook);
    connect_many(env, USER_QPS, 24'h000600, 0, qps, USER_TIMEOUT_US);
    for (int i = 0; i < USER_QPS; i++)
      kinds.push_back(i < USER_EARLY_QPS ? USER_EARLY : (i < USER_EARLY_QPS + USER_LAST_QPS ? USER_LAST : USER_CLEAN));
    kinds.shuffle();
    foreach (qps[i]) hook.kind[qps[i].qpn] = kinds[i];
    env.sw[1].snapshot_counters();

    foreach (qps[i]) begin
      int len = USER_FRAME_MIN - WRITE_FRAME_BYTES + rnd(USER_FRAME_MAX - USER_FRAME_MIN + 1);
      env.post(m, 0, qps[i].qpn, OP_WRITE, len, rnd(AXI_SW), rnd(AXI_SW), 0);
      msgs.push_back(m);
    end
    foreach (qps[i]) env.ring(0, qps[i].qpn);

    // first copies delivered and the nine placed
    deadline = tb_cycle + 40000;
    while (hook.frames[USER_CLEAN] + hook.frames[USER_EARLY] + hook.frames[USER_LAST] < USER_QPS) begin
      if (tb_cycle > deadline) tb_fail("mac_user_last", "not every Write left A");
      env.cycles(16);
    end
    wait_delivered(env, 1);
    deadline = tb_cycle + USER_SETTLE;
    do begin
      env.cycles(16);
      placed = 1;
      foreach (msgs[i]) if (kinds[i] != USER_LAST && msgs[i].bytes_acked != msgs[i].len) placed = 0;
    end while (!placed && tb_cycle < deadline);
    $display("mac_user_last: frames of %0d to %0d beats, %0d clean, %0d with rx_tuser before the last beat, %0d %s",
             hook.beats_min, hook.beats_max, hook.frames[USER_CLEAN], hook.frames[USER_EARLY], hook.frames[USER_LAST],
             "on the last");
    if (hook.beats_min < 2) tb_fail("mac_user_last", "a watched frame has a single beat");
    env.sw[1].counter_moves(int'(DROP_MAC_ERR), mac_err);
    env.sw[1].counter_moves(int'(CNT_RX_PKTS), accepted);
    $display("mac_user_last: B counted %0d MAC_ERR drops and %0d accepted packets", mac_err, accepted);
    if (mac_err != USER_LAST_QPS || accepted != USER_QPS - USER_LAST_QPS)
      tb_fail("mac_user_last", $sformatf("B counted MAC_ERR %0d and RX_PKTS %0d, expected %0d and %0d", mac_err,
                                         accepted, USER_LAST_QPS, USER_QPS - USER_LAST_QPS));
    foreach (msgs[i]) begin
      if (kinds[i] == USER_LAST && msgs[i].bytes_seen != 0)
        tb_fail("mac_user_last", $sformatf("%0d bytes of %s placed from a frame with rx_tuser on its last beat",
                                           msgs[i].bytes_seen, msgs[i].describe()));
      if (kinds[i] != USER_LAST && msgs[i].bytes_acked != msgs[i].len)
        tb_fail("mac_user_last", $sformatf("%0d of %0d bytes of %s placed within %0d cycles of delivery (rx_tuser %s)",
                                           msgs[i].bytes_acked, msgs[i].len, msgs[i].describe(), USER_SETTLE,
                                           kinds[i] == USER_EARLY ? "before the last beat" : "low"));
    end

    // the three dropped Writes are resent at the timeout
    env.wait_done();
    env.finish();
  endtask

  // Sets the ACK request flag on every second data packet of one QP and clears it on the others, and counts
  // the ACKs of the QP from B.
  class ack_request_hook extends jsl_tb_hook;
    int qpn;
    int data_packets;
    int flagged;
    int acks;

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (f.dqpn != qpn) return;
      if (fabric.src_side == 1) begin
        if (f.opcode == OP_ACK) acks++;
        return;
      end
      if (f.opcode > OP_READ_RESP) return;
      data_packets++;
      if (data_packets % 2 == 0) begin
        f.data[f.th+TH_OFF_FLAGS][FLAG_ACKREQ] = 1'b1;
        flagged++;
      end else begin
        f.data[f.th+TH_OFF_FLAGS][FLAG_ACKREQ] = 1'b0;
      end
      f.fix_crc();
      void'(f.parse());
    endfunction
  endclass

  task automatic ack_check(jsl_tb_env env, ack_request_hook hook, int packets, int acks_before, string phase);
    int acks;
    env.cycles(4 * ACK_DELAY_RESET);
    acks = hook.acks - acks_before;
    $display("ack_per_packet: %s, %0d data packets, %0d with the ACK request flag, %0d ACKs from B", phase, packets,
             hook.flagged, acks);
    if (acks > packets)
      tb_fail("ack_per_packet", $sformatf("%s: B sent %0d ACKs for %0d accepted one-packet Writes, %s", phase, acks,
                                          packets, "at most one per packet"));
    if (acks == 0) tb_fail("ack_per_packet", $sformatf("%s: B sent no ACK", phase));
  endtask

  // One-packet Writes 400 cycles apart, every second with the ACK request flag, then three times the message
  // credit posted at once. B sends at most one ACK per accepted packet, and its credit still reaches A, so
  // the burst completes without an ACK_REQ.
  task automatic test_ack_per_packet(jsl_tb_env env);
    ack_request_hook hook = new();
    jsl_tb_qp a;
    jsl_tb_qp b;
    jsl_tb_msg m;
    int packets;
    int acks_before;
    hook.qpn = ACK_QPN;
    hooked_pair(env, 0, hook, ACK_QPN, 24'h00C000, 24'h00D000, a, b);
    env.fabric[1].hooks.push_back(hook);
    env.sw[1].snapshot_counters();
    env.sw[1].want_counter(int'(CNT_RX_PKTS), ACK_SPACED);

    // SPACED WRITES
    for (int n = 0; n < ACK_SPACED; n++) begin
      env.post(m, 0, ACK_QPN, OP_WRITE, 1 + rnd(4096), rnd(AXI_SW), rnd(AXI_SW));
      env.cycles(ACK_SPACING);
    end
    env.wait_done(100000);
    ack_check(env, hook, hook.data_packets, 0, "spaced Writes");
    if (hook.data_packets != ACK_SPACED)
      tb_fail("ack_per_packet", $sformatf("%0d data packets for %0d one-packet Writes", hook.data_packets, ACK_SPACED));
    env.sw[1].check_counters();

    // BURST BEYOND THE CREDIT
    packets = hook.data_packets;
    acks_before = hook.acks;
    env.sw[0].snapshot_counters();
    env.sw[0].want_counter(int'(CNT_ACK_REQ), 0);
    env.sw[0].want_counter(int'(CNT_TIMEOUTS), 0);
    for (int n = 0; n < ACK_BURST; n++) env.post(m, 0, ACK_QPN, OP_WRITE, 1 + rnd(4096), rnd(AXI_SW), rnd(AXI_SW), 0);
    env.ring(0, ACK_QPN);
    env.wait_done(ACK_BURST_LIMIT);
    ack_check(env, hook, hook.data_packets - packets, acks_before, "Writes beyond the credit");
    env.sw[0].check_counters();
    if (env.fabric[0].data_retx != 0)
      tb_fail("ack_per_packet", $sformatf("A resent %0d packets", env.fabric[0].data_retx));
    env.finish();
  endtask

  // First sends from A, in the order they leave its MAC.
  class send_times extends jsl_tb_hook;
    longint unsigned t[$];

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (fabric.src_side == 0 && f.opcode <= OP_READ_RESP && !f.flags[FLAG_RETX]) t.push_back(tb_cycle);
    endfunction
  endclass

  // Stands in for A's peer. A's data packets are taken off the fabric and never reach B, and every ack_every-th
  // first send of a QP, and its last, is answered at once with an ACK from a responder that has retired every
  // message it accepted. B only holds the other end of each connection and must stay silent.
  class immediate_peer extends jsl_tb_hook;
    jsl_tb_env env;
    int ack_every;
    int per_qp;  // first sends expected on each QP
    int next_psn[int];  // by A's QPN
    int credit[int];
    int sends[int];
    longint unsigned sent_t[int][int];  // first send of each message, by A's QPN and MSN
    int acks;
    int answers;  // ACKs for a resend or an ACK_REQ
    int b_frames;
    int a_other;  // frames of A that are neither data nor ACK_REQ
    string faults[$];
    bit sending;
    int forge_mode = FORGE_NONE;
    int forged;
    int mark_pct;  // first sends taken as CE-marked, each answered by an echo ahead of its ACK
    int echoes;
    int echo_keys[longint];  // echoes by A's QPN and path
    int probes;  // PROBEs of A passed to B, and B's PROBE_REPLYs passed back
    int probe_replies;

    function new(jsl_tb_env env, int ack_every, int per_qp);
      this.env = env;
      this.ack_every = ack_every;
      this.per_qp = per_qp;
    endfunction

    function void fault(string text);
      if (faults.size() < 8) faults.push_back(text);
      else faults[7] = {"and more, last: ", text};
    endfunction

    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
      if (sending) return;

      // Marks strike paths, so A may exclude one and probe it. B answers the probes, because it holds the QP.
      if (mark_pct > 0 && fabric.src_side == 0 && f.opcode == OP_PROBE) begin
        probes++;
        return;
      end
      if (mark_pct > 0 && fabric.src_side == 1 && f.opcode == OP_PROBE_REPLY) begin
        probe_replies++;
        return;
      end

      f.drop = 1;
      if (fabric.src_side == 1) begin
        if (b_frames == 0) fault($sformatf("B sent a frame although it receives none: %s", f.describe()));
        b_frames++;
      end else if (f.opcode <= OP_READ_RESP || f.opcode == OP_ACK_REQ) begin
        answer(f);
      end else begin
        if (a_other == 0) fault($sformatf("A sent a frame that is neither data nor ACK_REQ: %s", f.describe()));
        a_other++;
      end
    endfunction

    function void answer(jsl_tb_frame f);
      jsl_tb_qp qp_a = env.model.sender_of(0, f.dqpn);
      int qpn;
      int credit_before;
      bit first;
      if (qp_a == null) tb_fail("immediate peer", $sformatf("A sent to QPN %0d, which no QP of A sends to", f.dqpn));
      qpn = qp_a.qpn;
      if (!next_psn.exists(qpn)) begin
        next_psn[qpn] = int'(qp_a.send_psn);
        credit[qpn] = 0;
        sends[qpn] = 0;
      end

      // first sends move the cumulative PSN, resends and ACK_REQ are answered with the present state
      first = f.opcode <= OP_READ_RESP && !f.flags[FLAG_RETX];
      if (first) begin
        if (f.psn != next_psn[qpn])
          fault($sformatf("QP %0d sent PSN 0x%06x first, expected 0x%06x", qpn, f.psn, next_psn[qpn]));
        next_psn[qpn] = (f.psn + 1) & 24'hFF_FFFF;
        credit_before = credit[qpn];
        if (f.flags[FLAG_LAST]) credit[qpn] = (f.msn + 1) & 24'hFF_FFFF;
        sent_t[qpn][f.msn] = tb_cycle;
        sends[qpn]++;

        // the echo of a marked packet leaves at once, before its message retires
        if (mark_pct > 0 && chance(mark_pct)) begin
          longint key = (longint'(qpn) << 8) | longint'(f.path);
          echoes++;
          echo_keys[key] = echo_keys.exists(key) ? echo_keys[key] + 1 : 1;
          send_ack(f, qp_a, next_psn[qpn], credit_before, 1);
        end
        if (sends[qpn] % ack_every != 0 && sends[qpn] != per_qp) return;
        acks++;
      end else begin
        answers++;
      end

      // A forged copy of the QP and generation, its cumulative PSN far beyond next, goes right before or
      // after the real ACK.
      if (first && forge_mode != FORGE_NONE && chance(FORGE_PCT)) begin
        int cum_forged = (next_psn[qpn] + FORGE_OFFSET) & 24'hFF_FFFF;
        forged++;
        if (forge_mode == FORGE_BEFORE) send_ack(f, qp_a, cum_forged, credit[qpn]);
        send_ack(f, qp_a, next_psn[qpn], credit[qpn]);
        if (forge_mode == FORGE_AFTER) send_ack(f, qp_a, cum_forged, credit[qpn]);
        return;
      end
      send_ack(f, qp_a, next_psn[qpn], credit[qpn]);
    endfunction

    function void send_ack(jsl_tb_frame f, jsl_tb_qp qp_a, int cum, int credit_value, bit echo = 0);
      jsl_tb_frame ack = build(f, qp_a, cum, credit_value, echo);
      check_format(ack, qp_a, cum, credit_value, echo ? f.path : -1);
      sending = 1;
      env.fabric[1].accept(ack);
      sending = 0;
    endfunction

    // ACK of B's QP on the packet's path, the headers mirrored from the packet
    function jsl_tb_frame build(jsl_tb_frame f, jsl_tb_qp qp_a, int cum, int credit_value, bit echo = 0);
      jsl_tb_frame r = new();
      int ip_len = f.ipv6 ? 40 : 20;
      int th = f.l3 + ip_len + 8;
      int len = th + ACK_BYTES + 4;
      int bqpn = f.dqpn;
      r.data = new[len];

      // ETHERNET AND IP
      for (int i = 0; i < 6; i++) begin
        r.data[i] = f.data[6+i];
        r.data[6+i] = f.data[i];
      end
      for (int i = 12; i < f.l3; i++) r.data[i] = f.data[i];
      if (f.ipv6) begin
        for (int i = 0; i < 4; i++) r.data[f.l3+i] = f.data[f.l3+i];
        r.put16(f.l3 + 4, len - f.l3 - ip_len);
        r.data[f.l3+6] = 8'd17;
        r.data[f.l3+7] = 8'(env.fabric[1].ttl);
        for (int i = 0; i < 16; i++) begin
          r.data[f.l3+8+i] = f.data[f.l3+24+i];
          r.data[f.l3+24+i] = f.data[f.l3+8+i];
        end
      end else begin
        r.data[f.l3] = 8'h45;
        r.data[f.l3+1] = 8'h02;
        r.put16(f.l3 + 2, len - f.l3);
        r.put16(f.l3 + 6, 16'h4000);
        r.data[f.l3+8] = 8'(env.fabric[1].ttl);
        r.data[f.l3+9] = 8'd17;
        for (int i = 0; i < 4; i++) begin
          r.data[f.l3+12+i] = f.data[f.l3+16+i];
          r.data[f.l3+16+i] = f.data[f.l3+12+i];
        end
      end

      // UDP
      r.put16(f.l3 + ip_len, {2'b11, 9'(bqpn) ^ {6'b0, 3'(bqpn >> 9)}, 5'(f.path)});
      r.put16(f.l3 + ip_len + 2, int'(env.fabric[1].udp_dport));
      r.put16(f.l3 + ip_len + 4, len - f.l3 - ip_len);

      // TRANSPORT HEADER
      r.data[th+TH_OFF_VER] = TH_VERSION;
      r.data[th+TH_OFF_OPCODE] = 8'(OP_ACK);
      r.data[th+TH_OFF_PATH] = 8'(f.path);
      if (echo) begin
        r.data[th+TH_OFF_FLAGS] = 8'(1 << FLAG_ECN_ECHO);
        r.data[th+TH_OFF_ACK_ECN_PATH] = 8'(f.path);
      end
      r.data[th+TH_OFF_DGEN] = qp_a.gen;
      for (int i = 0; i < 3; i++) begin
        r.data[th+TH_OFF_DQPN+i] = 8'(qp_a.qpn >> (16 - 8 * i));
        r.data[th+TH_OFF_PSN+i] = 8'(f.psn >> (16 - 8 * i));
        r.data[th+ACK_OFF_CUM+i] = 8'(cum >> (16 - 8 * i));
        r.data[th+ACK_OFF_CREDIT+i] = 8'(credit_value >> (16 - 8 * i));
      end
      r.src_side = 1;
      void'(r.parse());
      r.fix_ip4_csum();
      r.fix_crc();
      return r;
    endfunction

    // Ethernet, IP, UDP, source port, dgen and CRC are checked as the fabric takes the frame, the ACK fields
    // here at the offsets of the opcode table
    function void check_format(jsl_tb_frame ack, jsl_tb_qp qp_a, int cum, int credit_value, int echo_path = -1);
      bit [7:0] want_flags = (echo_path >= 0) ? 8'(1 << FLAG_ECN_ECHO) : 8'd0;
      int want_path = (echo_path >= 0) ? echo_path : 0;
      if (ack.opcode != OP_ACK || ack.dqpn != qp_a.qpn || ack.dgen != qp_a.gen || ack.pay_len() != 0 ||
          ack.data.size() != ack.th + ACK_BYTES + 4 || ack.get24(ack.th + ACK_OFF_CUM) != cum ||
          ack.get24(ack.th + ACK_OFF_CREDIT) != credit_value || ack.data[ack.th+ACK_OFF_NACK] != 0 ||
          ack.data[ack.th+ACK_OFF_FLAGS] != 0 || ack.flags != want_flags ||
          int'(ack.data[ack.th+TH_OFF_ACK_ECN_PATH]) != want_path)
        fault($sformatf("ACK to QP %0d with cumulative PSN 0x%06x and credit %0d is not in the ACK format: %s",
                        qp_a.qpn, cum, credit_value, ack.describe()));
    endfunction
  endclass

  // Cycle in which A asked for each WQE, from the read requests of its SQ rings.
  class fetch_watch;
    jsl_tb_env env;
    virtual jsl_tb_apb_if vif;
    longint unsigned asked[int][int];  // by QPN and ring index

    function new(jsl_tb_env env);
      this.env = env;
      vif = env.apb_vif[0];
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        for (int port = 0; port < 2; port++) sample(env.axi_vif[port]);
      end
    endtask

    function void sample(virtual jsl_tb_axi_if axi);
      addr_t addr = addr_t'(axi.araddr);
      if (axi.arvalid !== 1'b1 || axi.arready !== 1'b1 || addr < SQ_REGION || addr >= SQ_REGION + REGION_LEN) return;
      for (int i = 0; i < (int'(axi.arlen) + 1) * AXI_DW / 8 / WQE_BYTES; i++) begin
        addr_t slot = addr - SQ_REGION + addr_t'(i * WQE_BYTES);
        int qpn = int'(slot >> 20);
        int first = env.model.qps[0].exists(qpn) ? int'(env.model.qps[0][qpn].sq_base[19:0]) : 0;
        asked[qpn][(int'(slot[19:0]) - first) / WQE_BYTES] = tb_cycle;
      end
    endfunction
  endclass

  // SMALL-MESSAGE LOAD
  // The fabric has no delay, no reordering and no line limit, because frames of 146 bytes at 0.9 a cycle are
  // above the 400 Gb/s line, and a line-rate fabric would hold back the ACKs and so A's credit.
  function automatic void rate_config(jsl_tb_env env);
    env.cfg.host_lat = RATE_HOST_LAT;
    env.cfg.host_jitter = 0;
    env.cfg.tx_pace = 0;
    env.cfg.path_delay = 0;
    env.cfg.path_jitter = 0;
    env.cfg.reorder_depth = 1;
    env.cfg.line_millibytes = 1000 * MAC_KW;
  endfunction

  // one-beat Writes from A, posted at once and rung together
  task automatic pack_writes(jsl_tb_env env, jsl_tb_qp qps[$], int per_qp, int mode);
    jsl_tb_msg m;
    addr_t src;
    addr_t dst;
    int total = qps.size() * per_qp;

    // buffers packed one host beat apart, so consecutive pages alternate between the managers
    src = env.sw[0].alloc(total * RATE_STRIDE, 0);
    dst = env.sw[1].alloc(total * RATE_STRIDE, 0);
    for (int n = 0; n < per_qp; n++) begin
      foreach (qps[i]) begin
        addr_t off = addr_t'((n * qps.size() + i) * RATE_STRIDE);
        env.post(m, 0, qps[i].qpn, OP_WRITE, RATE_LEN, 0, 0, 0, dst + off, mode, RKEY_DATA, src + off);
      end
    end
    foreach (qps[i]) env.ring(0, qps[i].qpn);
  endtask

  task automatic rate_post(jsl_tb_env env, ref jsl_tb_qp qps[$], input int mode = PREDICT_PLACE);
    connect_many(env, RATE_QPS, 24'h000A00, 0, qps);
    pack_writes(env, qps, RATE_MSGS, mode);
  endtask

  // first sends per cycle from the 10 % to the 90 % mark
  function automatic real rate_figure(string name, send_times hook);
    int total = RATE_QPS * RATE_MSGS;
    int lo = total / 10;
    int hi = total - total / 10 - 1;
    real rate;
    if (hook.t.size() != total)
      tb_fail(name, $sformatf("%0d first sends for %0d one-packet Writes", hook.t.size(), total));
    rate = real'(hi - lo) / real'(hook.t[hi] - hook.t[lo]);
    $display("FIGURE %s=%0.3f first sends per cycle from packet %0d to %0d on %0d QPs, at least %0.1f required (make test ONLY=%s)",
             name, rate, lo, hi, RATE_QPS, RATE_MIN, name);
    return rate;
  endfunction

  // Ten QPs with 160 one-beat Writes each, posted at once. The host answers in 2 cycles and tx_tready stays
  // high.
  task automatic test_small_msg_rate(jsl_tb_env env);
    send_times hook = new();
    jsl_tb_qp qps[$];
    int total = RATE_QPS * RATE_MSGS;
    real rate;
    rate_config(env);
    start(env);
    env.fabric[0].hooks.push_back(hook);
    rate_post(env, qps);
    env.wait_done();

    rate = rate_figure("small_msg_rate", hook);
    $display("small_msg_rate: %0d frames from B for %0d Writes, first sends from cycle %0d to %0d",
             env.fabric[1].frames, total, hook.t[0], hook.t[total-1]);
    if (rate < RATE_MIN)
      tb_fail("small_msg_rate", $sformatf("%0.3f packets per cycle, at least %0.1f required", rate, RATE_MIN));
    env.finish();
  endtask

  // The load of small_msg_rate against a peer that keeps up, so the figure is the rate of A alone. Every
  // send CQE of A is checked by the model, and A must resend nothing.
  task automatic peer_rate(jsl_tb_env env, string name, int ack_every);
    send_times hook = new();
    immediate_peer peer = new(env, ack_every, RATE_MSGS);
    fetch_watch fetches;
    jsl_tb_qp qps[$];
    int total = RATE_QPS * RATE_MSGS;
    int acks_per_qp = RATE_MSGS / ack_every + ((RATE_MSGS % ack_every != 0) ? 1 : 0);
    int sends_ok = 0;
    longint unsigned cqe_sum = 0;
    longint unsigned cqe_max = 0;
    longint unsigned fetch_sum = 0;
    int fetched = 0;
    real rate;
    rate_config(env);
    start(env);
    env.fabric[0].hooks.push_back(hook);
    fetches = new(env);
    fork
      fetches.run();
    join_none
    env.fabric[0].hooks.push_back(peer);
    env.fabric[1].hooks.push_back(peer);
    env.sw[0].snapshot_counters();
    foreach (PEER_QUIET[i]) env.sw[0].want_counter(PEER_QUIET[i], 0);
    for (int id = DROP_ID_FIRST; id <= DROP_ID_LAST; id++) env.sw[0].want_counter(id, 0);
    env.sw[0].want_counter(TX_PKTS_ID, total);
    rate_post(env, qps, PREDICT_NONE);
    env.wait_done();
    env.cycles(PEER_SETTLE);

    rate = rate_figure(name, hook);
    $display("%s: %0d ACKs for %0d first sends, %0d answers to resends or ACK_REQ, %0d frames from B", name,
             peer.acks, hook.t.size(), peer.answers, peer.b_frames);
    foreach (peer.faults[i]) $display("%s: %s", name, peer.faults[i]);
    if (peer.faults.size() != 0)
      tb_fail(name, $sformatf("%0d faults at the peer, first: %s", peer.faults.size(), peer.faults[0]));
    if (env.fabric[0].data_retx != 0) tb_fail(name, $sformatf("A resent %0d packets", env.fabric[0].data_retx));
    if (peer.acks != RATE_QPS * acks_per_qp)
      tb_fail(name, $sformatf("%0d ACKs for %0d one-packet Writes, expected %0d", peer.acks, total,
                              RATE_QPS * acks_per_qp));
    env.sw[0].check_counters();

    // every send CQE of A with status OK, and the last ACK past the last message
    foreach (env.model.msgs[i]) begin
      jsl_tb_msg m = env.model.msgs[i];
      if (m.side != 0 || !m.send_cqe_seen || m.cqe_status[0] != ST_OK || !peer.sent_t[m.qpn].exists(m.msn)) continue;
      sends_ok++;
      if (fetches.asked.exists(m.qpn) && fetches.asked[m.qpn].exists(m.msn)) begin
        fetch_sum += peer.sent_t[m.qpn][m.msn] - fetches.asked[m.qpn][m.msn];
        fetched++;
      end
      cqe_sum += m.t_cqe[0] - peer.sent_t[m.qpn][m.msn];
      if (m.t_cqe[0] - peer.sent_t[m.qpn][m.msn] > cqe_max) cqe_max = m.t_cqe[0] - peer.sent_t[m.qpn][m.msn];
    end
    if (sends_ok > 0 && fetched > 0)
      $display("%s: on average the first send %0.1f cycles after the WQE read request and %s %0.1f %s %0d", name,
               real'(fetch_sum) / real'(fetched), "the send CQE", real'(cqe_sum) / real'(sends_ok),
               "cycles after the first send, at most", cqe_max);
    if (sends_ok != total)
      tb_fail(name, $sformatf("%0d send CQEs of A with status OK for %0d Writes", sends_ok, total));
    foreach (qps[i]) begin
      int qpn = qps[i].qpn;
      int last_psn = int'((qps[i].send_psn + 24'(RATE_MSGS)) & 24'hFF_FFFF);
      if (!peer.credit.exists(qpn) || peer.credit[qpn] != qps[i].next_msn || peer.next_psn[qpn] != last_psn)
        tb_fail(name, $sformatf("QP %0d ends at PSN 0x%06x and credit %0d, expected 0x%06x and %0d", qpn,
                                peer.next_psn.exists(qpn) ? peer.next_psn[qpn] : -1,
                                peer.credit.exists(qpn) ? peer.credit[qpn] : -1, last_psn, qps[i].next_msn));
    end

    if (rate < RATE_MIN) tb_fail(name, $sformatf("%0.3f packets per cycle, at least %0.1f required", rate, RATE_MIN));
    env.finish();
  endtask

  task automatic test_small_msg_rate_peer(jsl_tb_env env);
    peer_rate(env, "small_msg_rate_peer", 1);
  endtask

  // the peer ACKs every eighth first send of each QP and its last
  task automatic test_small_msg_rate_peer8(jsl_tb_env env);
    peer_rate(env, "small_msg_rate_peer8", 8);
  endtask

  // SPREAD HOST LAYOUT
  // Every QP of a side shares two CQs, used for sends and receives alike, so the reduced tables hold them.
  // The second CQ and the send rings of odd QPs start on a page of the other manager.
  task automatic connect_spread(jsl_tb_env env, int count, ref jsl_tb_qp qps[$],
                                input int timeout_us = LOAD_TIMEOUT_US);
    jsl_tb_qp q[2];
    int cq_index[2][2];
    for (int s = 0; s < 2; s++) begin
      for (int c = 0; c < 2; c++) begin
        jsl_tb_cq cq = new();
        cq.side = s;
        cq.index = env.next_cq[s]++;
        cq.base = CQ_REGION + addr_t'(cq.index + 256 * env.epoch) * 64'h10_0000 + (addr_t'(c) << env.cfg.steer_bit);
        env.model.cqs[s][cq.index] = cq;
        env.model.mark_cq(s, cq);
        env.sw[s].cq_write(cq);
        env.sw[s].cq_list.push_back(cq.index);
        cq_index[s][c] = cq.index;
      end
    end
    for (int i = 0; i < count; i++) begin
      q[0] = new_pair(env, qpn_of(i), 24'h000B00 + 24'($urandom), 24'h000B00 + 24'($urandom), timeout_us, -1, q[1]);
      for (int s = 0; s < 2; s++) begin
        q[s].cq_given = 1;
        q[s].send_cq = cq_index[s][i%2];
        q[s].recv_cq = cq_index[s][i%2];
        q[s].sq_base += addr_t'(i % 2) << env.cfg.steer_bit;
      end
      env.connect(q[0], q[1]);
      qps.push_back(q[0]);
    end
  endtask

  // first sends per cycle between two marks of A's first sends
  function automatic real steady_rate(send_times hook, int total, output int lo, output int hi);
    lo = total * STEADY_LO_PCT / 100;
    hi = total * STEADY_HI_PCT / 100;
    if (hook.t.size() <= hi || hook.t[hi] == hook.t[lo]) return 0.0;
    return real'(hi - lo) / real'(hook.t[hi] - hook.t[lo]);
  endfunction

  // PEER LOAD
  // One-beat Writes on count QPs, per_qp each, posted at once against the immediate peer, with the host
  // layout of connect_spread. The peer ACKs every ack_every-th first send of each QP and its last, and may
  // forge an ACK beside one in five of them. Every drop counter of A stays still but ACK_WINDOW, which
  // counts exactly the forged ACKs. Nothing is resent, no timer expires and every Write completes OK. With
  // mark_pct, that share of first sends is taken as CE-marked and echoed ahead of its ACK, and A's rate hook
  // presents one ECN event per echo.
  task automatic peer_load(jsl_tb_env env, string name, int count, int per_qp, int ack_every, int forge_mode,
                           bit rate_test, input int mark_pct = 0, input int timeout_us = LOAD_TIMEOUT_US);
    send_times hook = new();
    immediate_peer peer = new(env, ack_every, per_qp);
    jsl_tb_qp qps[$];
    int total = count * per_qp;
    int acks_per_qp = per_qp / ack_every + ((per_qp % ack_every != 0) ? 1 : 0);
    string faults[$];
    string text;
    longint unsigned t_post;
    longint unsigned deadline;
    int moves;
    int sends_ok = 0;
    int short_qps = 0;
    int lo;
    int hi;
    real rate;
    string drop_text = "";
    int drops = 0;
    int timeouts = 0;
    peer.forge_mode = forge_mode;
    peer.mark_pct = mark_pct;
    rate_config(env);
    start(env);
    env.fabric[0].hooks.push_back(hook);
    env.fabric[0].hooks.push_back(peer);
    env.fabric[1].hooks.push_back(peer);
    connect_spread(env, count, qps, timeout_us);
    env.sw[0].snapshot_counters();
    t_post = tb_cycle;
    pack_writes(env, qps, per_qp, PREDICT_NONE);

    // a lost ACK shows as a timeout within the limit, so the run ends either way
    deadline = tb_cycle + LOAD_LIMIT;
    while (env.model.pending_cqes > 0 && tb_cycle < deadline) env.cycles(64);
    env.cycles(PEER_SETTLE);
    rate = steady_rate(hook, total, lo, hi);
    $display("%s: %0d QPs, %0d one-beat Writes posted from cycle %0d, %0d first sends, %0d ACKs, %0d forged%s", name,
             count, total, t_post, hook.t.size(), peer.acks, peer.forged,
             forge_mode == FORGE_BEFORE ? " before the real one" : (forge_mode == FORGE_AFTER ? " after the real one" : ""));
    $display("%s: %0d answers to resends or ACK_REQ, %0d frames from B, %0d packets resent, %0.3f %s", name,
             peer.answers, peer.b_frames, env.fabric[0].data_retx, rate, "first sends per cycle in steady state");
    if (rate_test)
      $display("FIGURE %s=%0.3f first sends per cycle from packet %0d to %0d on %0d QPs, at least %0.1f required (make test ONLY=%s)",
               name, rate, lo, hi, count, RATE_MIN, name);

    // COUNTERS OF A
    for (int id = DROP_ID_FIRST; id <= DROP_ID_LAST; id++) begin
      env.sw[0].counter_moves(id, moves);
      if (id == int'(DROP_ACK_WINDOW)) begin
        $display("%s: ACK_WINDOW counted %0d for %0d forged ACKs", name, moves, peer.forged);
        if (moves != peer.forged)
          faults.push_back($sformatf("ACK_WINDOW counted %0d, expected %0d, one per forged ACK", moves, peer.forged));
      end else if (moves != 0) begin
        drop_e cause = drop_e'(id);
        faults.push_back($sformatf("%s counted %0d, expected 0", cause.name(), moves));
        drop_text = {drop_text, $sformatf(" %s %0d", cause.name().substr(5, cause.name().len() - 1), moves)};
        drops += moves;
      end
    end
    foreach (LOAD_QUIET[i]) begin
      env.sw[0].counter_moves(LOAD_QUIET[i], moves);
      if (moves != 0) faults.push_back($sformatf("%s counted %0d, expected 0", LOAD_QUIET_NAMES[i], moves));
      if (LOAD_QUIET[i] == int'(CNT_TIMEOUTS)) timeouts = moves;
    end
    env.sw[0].counter_moves(TX_PKTS_ID, moves);
    if (moves != total) faults.push_back($sformatf("TX_PKTS counted %0d, expected %0d", moves, total));

    // TRAFFIC
    if (env.fabric[0].data_retx != 0)
      faults.push_back($sformatf("%0d packets with the retransmission flag, expected none", env.fabric[0].data_retx));
    if (hook.t.size() != total) faults.push_back($sformatf("%0d first sends, expected %0d", hook.t.size(), total));
    if (peer.acks != count * acks_per_qp)
      faults.push_back($sformatf("%0d ACKs to first sends, expected %0d", peer.acks, count * acks_per_qp));
    foreach (peer.faults[i]) faults.push_back({"peer: ", peer.faults[i]});

    // COMPLETIONS
    foreach (env.model.msgs[i]) begin
      jsl_tb_msg m = env.model.msgs[i];
      if (m.side == 0 && m.send_cqe_seen && m.cqe_status[0] == ST_OK) sends_ok++;
    end
    if (sends_ok != total)
      faults.push_back($sformatf("%0d send CQEs with status OK within %0d cycles, expected %0d", sends_ok, LOAD_LIMIT,
                                 total));
    if (mark_pct > 0) check_marks(env, name, peer, t_post, drops, drop_text, timeouts, faults);
    foreach (qps[i]) begin
      int qpn = qps[i].qpn;
      int last_psn = int'((qps[i].send_psn + 24'(per_qp)) & 24'hFF_FFFF);
      if (!peer.credit.exists(qpn) || peer.credit[qpn] != qps[i].next_msn || peer.next_psn[qpn] != last_psn) short_qps++;
    end
    if (short_qps != 0)
      faults.push_back($sformatf("%0d QPs short of their last PSN or message at the peer, expected none", short_qps));

    foreach (faults[i]) $display("%s: %s", name, faults[i]);
    if (faults.size() != 0) begin
      text = faults[0];
      for (int i = 1; i < faults.size(); i++) text = {text, "; ", faults[i]};
      tb_fail(name, text);
    end
    if (rate_test && rate < RATE_MIN)
      tb_fail(name, $sformatf("%0.3f packets per cycle, at least %0.1f required", rate, RATE_MIN));
    env.finish();
  endtask

  // ECN events of A against the peer's echoes, one each on the echo's QP and path, with the figures
  task automatic check_marks(jsl_tb_env env, string name, immediate_peer peer, longint unsigned from, int drops,
                             string drop_text, int timeouts, ref string faults[$]);
    int seen[longint];
    int events = 0;
    int losses = 0;
    int expiries = 0;
    int missing = 0;
    int extra = 0;
    int rate_drop;
    foreach (env.rate.events[0][i]) begin
      jsl_tb_rate_event e = env.rate.events[0][i];
      longint key = (longint'(e.qpn) << 8) | longint'(e.path);
      if (e.t < from) continue;
      case (e.kind)
        RATE_ECN: begin
          events++;
          seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
        end
        RATE_LOSS: losses++;
        default: expiries++;
      endcase
    end
    foreach (peer.echo_keys[key]) begin
      int got = seen.exists(key) ? seen[key] : 0;
      if (got < peer.echo_keys[key]) missing += peer.echo_keys[key] - got;
    end
    foreach (seen[key]) begin
      int sent = peer.echo_keys.exists(key) ? peer.echo_keys[key] : 0;
      if (seen[key] > sent) extra += seen[key] - sent;
    end
    env.sw[0].counter_moves(int'(CNT_RATE_DROP), rate_drop);

    $display("FIGURE %s_events=%0d ECN events at A's rate hook for %0d echoes, RATE_DROP %0d, %0d LOSS and %0d %s",
             name, events, peer.echoes, rate_drop, losses, expiries, "TIMEOUT events");
    $display("FIGURE %s_drops=%0d frames dropped by A%s", name, drops, drops == 0 ? "" : {" by cause:", drop_text});
    $display("FIGURE %s_timeouts=%0d retransmission timeouts at A, %0d packets resent", name, timeouts,
             env.fabric[0].data_retx);
    $display("%s: %0d PROBEs of A and %0d PROBE_REPLYs of B passed through the peer", name, peer.probes,
             peer.probe_replies);
    if (peer.echoes == 0) faults.push_back("the peer sent no echo, so the test marked nothing");
    if (events != peer.echoes || missing != 0 || extra != 0)
      faults.push_back($sformatf("%0d ECN events at the rate hook for %0d echoes, expected one per echo %s", events,
                                 peer.echoes, $sformatf("(%0d echoes without an event, %0d events without an echo)",
                                                        missing, extra)));
    if (rate_drop != 0)
      faults.push_back($sformatf("RATE_DROP counted %0d with rate_ready high, expected 0", rate_drop));
  endtask

  // Ten QPs of 80 Writes, each ACK of a first send with a chance of a forged copy in the next frame
  task automatic test_forged_ack_after(jsl_tb_env env);
    peer_load(env, "forged_ack_after", FORGE_QPS, FORGE_MSGS, 1, FORGE_AFTER, 0);
  endtask

  // as forged_ack_after with the forged copy in the frame before the real ACK
  task automatic test_forged_ack_before(jsl_tb_env env);
    peer_load(env, "forged_ack_before", FORGE_QPS, FORGE_MSGS, 1, FORGE_BEFORE, 0);
  endtask

  // +QPS QPs (48 by default) of 30 Writes each, every first send ACKed at once. +HOST_IN_ORDER takes the
  // random order out of the host's responses.
  task automatic test_ack_load(jsl_tb_env env);
    int count = LOAD_QPS;
    void'($value$plusargs("QPS=%d", count));
    if ($test$plusargs("HOST_IN_ORDER")) env.cfg.host_in_order = 1;
    if (count < 1 || count > QP_NUM_P)
      tb_fail("ack_load", $sformatf("+QPS=%0d, the build has %0d QPs", count, QP_NUM_P));
    peer_load(env, "ack_load", count, LOAD_MSGS, 1, FORGE_NONE, 0);
  endtask

  // ack_load with one first send in five CE-marked and echoed, at a 16 us timeout
  task automatic test_ecn_ack_load(jsl_tb_env env);
    int count = LOAD_QPS;
    void'($value$plusargs("QPS=%d", count));
    if ($test$plusargs("HOST_IN_ORDER")) env.cfg.host_in_order = 1;
    if (count < 1 || count > QP_NUM_P)
      tb_fail("ecn_ack_load", $sformatf("+QPS=%0d, the build has %0d QPs", count, QP_NUM_P));
    peer_load(env, "ecn_ack_load", count, LOAD_MSGS, 1, FORGE_NONE, 0, MARK_PCT, MARK_TIMEOUT_US);
  endtask

  // ten QPs of 80 Writes with half of the first sends CE-marked and echoed
  task automatic test_ecn_ack_half(jsl_tb_env env);
    if ($test$plusargs("HOST_IN_ORDER")) env.cfg.host_in_order = 1;
    peer_load(env, "ecn_ack_half", FORGE_QPS, FORGE_MSGS, 1, FORGE_NONE, 0, MARK_HALF_PCT, MARK_TIMEOUT_US);
  endtask

  // the load of small_msg_rate_peer over the spread layout, measured from the 10 % to the 80 % mark
  task automatic test_small_msg_steady(jsl_tb_env env);
    peer_load(env, "small_msg_steady", RATE_QPS, RATE_MSGS, 1, FORGE_NONE, 1);
  endtask

  // as small_msg_steady with an ACK for every second first send of each QP
  task automatic test_small_msg_steady2(jsl_tb_env env);
    peer_load(env, "small_msg_steady2", RATE_QPS, RATE_MSGS, 2, FORGE_NONE, 1);
  endtask

  // DISPATCH
  task automatic run_test(jsl_tb_env env, string name, output bit found);
    found = 1;
    case (name)
      "reset_outputs": test_reset_outputs(env);
      "mac_user_last": test_mac_user_last(env);
      "ack_per_packet": test_ack_per_packet(env);
      "small_msg_rate": test_small_msg_rate(env);
      "small_msg_rate_peer": test_small_msg_rate_peer(env);
      "small_msg_rate_peer8": test_small_msg_rate_peer8(env);
      "forged_ack_after": test_forged_ack_after(env);
      "forged_ack_before": test_forged_ack_before(env);
      "ack_load": test_ack_load(env);
      "ecn_ack_load": test_ecn_ack_load(env);
      "ecn_ack_half": test_ecn_ack_half(env);
      "small_msg_steady": test_small_msg_steady(env);
      "small_msg_steady2": test_small_msg_steady2(env);
      default: found = 0;
    endcase
  endtask

endpackage
