package jsl_tb_hostile_pkg;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;

  // SETUP THAT THE FRAME GENERATOR ASSUMES
  localparam int TARGET = 1;  // instance B takes the frames
  localparam int LIVE_QPN = 1;
  localparam bit [7:0] LIVE_GEN = 8'd3;
  localparam bit [23:0] LIVE_PSN = 24'h001000;
  localparam bit [23:0] PEER_PSN = 24'h000800;
  localparam int RESET_QPN = 101;
  localparam int MTU_QPNS[3] = '{102, 103, 104};
  localparam bit [23:0] MTU_PSN = 24'h002000;
  localparam int MTU_RQPN = 3000;
  localparam int FRAME_GAP = 200;  // idle cycles after each frame
  localparam int CYCLE_PS = 2604;

  // ONE FRAME OF THE MANIFEST
  class jsl_tb_case;
    string name;
    bit tuser;
    int cause;
    string cause_name;
    bit [7:0] data[];
  endclass

  function automatic void read_cases(string dir, ref jsl_tb_case cases[$]);
    int manifest = $fopen({dir, "/manifest.txt"}, "r");
    int frames = $fopen({dir, "/frames.hex"}, "r");
    string line;
    string name;
    string cause_name;
    int bytes;
    int tuser;
    int cause;
    bit [7:0] value;
    if (manifest == 0 || frames == 0) tb_fail("hostile", $sformatf("cannot open the frames in %s", dir));
    void'($fgets(line, frames));
    while ($fgets(line, manifest) != 0) begin
      jsl_tb_case c;
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %d %d %s", name, bytes, tuser, cause, cause_name) != 5)
        tb_fail("hostile", $sformatf("manifest line not understood: %s", line));
      c = new();
      c.name = name;
      c.tuser = tuser[0];
      c.cause = cause;
      c.cause_name = cause_name;
      c.data = new[bytes];
      for (int i = 0; i < bytes; i++) begin
        if ($fscanf(frames, "%h", value) != 1) tb_fail("hostile", $sformatf("frames.hex ends inside %s", name));
        c.data[i] = value;
      end
      cases.push_back(c);
    end
    $fclose(manifest);
    $fclose(frames);
  endfunction

  // CAPTURE OF TRANSMITTED FRAMES
  // Records are written with nanosecond timestamps and without FCS, which the
  // decoder does not need.
  class jsl_tb_pcap;
    int fd;
    bit open;
    string path;
    longint unsigned frames;

    function new(string path);
      this.path = path;
      fd = $fopen(path, "wb");
      if (fd == 0) tb_fail("pcap", $sformatf("cannot write %s", path));
      open = 1;
      put32(32'hA1B2_3C4D);
      put16(2);
      put16(4);
      put32(0);
      put32(0);
      put32(65535);
      put32(1);
    endfunction

    function void put16(bit [15:0] value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    function void put32(bit [31:0] value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    function void record(bit [7:0] bytes[$]);
      longint unsigned ns = tb_cycle * CYCLE_PS / 1000;
      if (!open) return;
      put32(32'(ns / 1_000_000_000));
      put32(32'(ns % 1_000_000_000));
      put32(32'(bytes.size()));
      put32(32'(bytes.size()));
      foreach (bytes[i]) $fwrite(fd, "%c", bytes[i]);
      $fflush(fd);
      frames++;
    endfunction

    task capture(virtual jsl_tb_mac_if vif, virtual jsl_tb_apb_if rvif);
      bit [7:0] bytes[$];
      forever begin
        @(posedge vif.clk);
        if (rvif.rst_n !== 1'b1) bytes.delete();
        else if (vif.tx_tvalid === 1'b1 && vif.tx_tready === 1'b1) begin
          for (int i = 0; i < MAC_KW; i++) if (vif.tx_tkeep[i]) bytes.push_back(vif.tx_tdata[8*i+:8]);
          if (vif.tx_tlast) begin
            record(bytes);
            bytes.delete();
          end
        end
      end
    endtask

    function void close();
      open = 0;
      $fclose(fd);
    endfunction
  endclass

  // HOST WRITE TAP IN FRONT OF THE MODEL
  class jsl_tb_tap extends jsl_tb_observer;
    jsl_tb_model model;
    longint unsigned beats[2];
    longint unsigned cqe_beats[2];
    longint unsigned stray[2];

    function new(jsl_tb_model model);
      this.model = model;
    endfunction

    function bit in_ring(int side, addr_t addr);
      jsl_tb_cq rings[int] = model.cqs[side];
      foreach (rings[i]) begin
        jsl_tb_cq cq = rings[i];
        if (addr >= cq.base && addr < cq.base + (addr_t'(CQE_BYTES) << cq.log2)) return 1;
      end
      return 0;
    endfunction

    // memory regions, receive rings included, and CQ rings
    function bit registered(int side, addr_t addr);
      if (addr >= DATA_REGION && addr < DATA_REGION + REGION_LEN) return 1;
      if (addr >= RQ_REGION && addr < RQ_REGION + REGION_LEN) return 1;
      return in_ring(side, addr);
    endfunction

    virtual function void on_wbeat(int side, addr_t beat_addr, logic [AXI_DW-1:0] data, logic [AXI_SW-1:0] strb);
      jsl_tb_xpage page;
      if (strb != '0) begin
        beats[side]++;
        page = model.xmap[side].page(beat_addr, 0);
        if (page != null && page.kind == XP_CQ) cqe_beats[side]++;
        for (int i = 0; i < AXI_SW; i++) begin
          if (strb[i] && !registered(side, beat_addr + addr_t'(i))) begin
            $display("hostile: host %s write at 0x%0h outside every registered region", side_name(side),
                     beat_addr + addr_t'(i));
            stray[side]++;
            break;
          end
        end
      end
      model.on_wbeat(side, beat_addr, data, strb);
    endfunction

    virtual function void on_bresp(int side, jsl_tb_wburst burst);
      model.on_bresp(side, burst);
    endfunction

    virtual function void on_egress(int side, jsl_tb_frame f);
      model.on_egress(side, f);
    endfunction
  endclass

  // QP ON INSTANCE B ONLY
  // qp_args sends qp.gen as the peer generation, so it is 0 until the commands ran.
  task automatic solo_qp(jsl_tb_env env, int qpn, int rqpn, bit [23:0] psn, qp_state_e state, jsl_tb_cq cqs[2],
                         output jsl_tb_qp qp);
    jsl_tb_sw sw = env.sw[TARGET];
    bit [7:0] gen;
    qp = env.new_qp(TARGET, qpn, rqpn, psn, psn);
    qp.send_cq = cqs[0].index;
    qp.recv_cq = cqs[1].index;
    qp.gen = 8'd0;
    sw.qp_args(qp, QPS_RESET);
    sw.command_ok(CMD_QP_CREATE, qpn, 13, gen);
    if (state != QPS_RESET) begin
      sw.qp_args(qp, QPS_RTR);
      sw.command_ok(CMD_QP_MODIFY, qpn, 13, gen);
      sw.qp_args(qp, QPS_RTS);
      sw.command_ok(CMD_QP_MODIFY, qpn, 13, gen);
    end
    qp.gen = gen;
    env.model.qps[TARGET][qpn] = qp;
    sw.expect_state(qpn, state);
  endtask

  // every frame captured so far through the outer-layer check
  task automatic decode(jsl_tb_pcap pcap, inout int findings);
    int status;
    $display("hostile: %0d transmitted frames in %s", pcap.frames, pcap.path);
    status = $system({"bash dv/tests/cases/check_pcap.sh '", pcap.path, "' 4791"});
    if (status != 0) begin
      $display("hostile: the decoder found faults in %s", pcap.path);
      findings++;
    end
  endtask

  // a hardware move to ERROR shows once its command has run, so the state is polled
  task automatic check_state(jsl_tb_env env, int qpn, qp_state_e want, inout int findings);
    int state;
    bit [7:0] gen;
    for (int i = 0; i < 256; i++) begin
      env.sw[TARGET].qp_query(qpn, state, gen);
      if (state == int'(want)) return;
      env.cycles(16);
    end
    $display("hostile: QP %0d of B in state %0d, expected %s", qpn, state, want.name());
    findings++;
  endtask

  task automatic read_counters(jsl_tb_env env, int side, output bit [31:0] values[CNT_IDS]);
    for (int id = 0; id < CNT_IDS; id++) env.sw[side].read_counter(id, values[id]);
  endtask

  // MALFORMED AND FOREIGN FRAMES INTO ONE INSTANCE
  task automatic test_hostile(jsl_tb_env env);
    jsl_tb_case cases[$];
    jsl_tb_tap tap;
    jsl_tb_pcap pcap;
    jsl_tb_qp qa;
    jsl_tb_qp qb;
    jsl_tb_qp solo;
    jsl_tb_cq solo_cqs[2];
    jsl_tb_msg m;
    bit [31:0] start_count[CNT_IDS];
    bit [31:0] end_count[CNT_IDS];
    bit [31:0] last_count[CNT_IDS];
    bit [31:0] frame_count[CNT_IDS];
    bit [31:0] seen;
    int want[CNT_IDS];
    longint unsigned cqe_before[2];
    string frames_dir;
    string pcap_path;
    string simulator;
    int findings = 0;

`ifdef VERILATOR
    simulator = "verilator";
`else
    simulator = "sim";
`endif
    if (!$value$plusargs("FRAMES=%s", frames_dir)) frames_dir = "dv/tests/cases/frames";
    if (!$value$plusargs("PCAP=%s", pcap_path)) pcap_path = "build/test/hostile";
    pcap_path = {pcap_path, ".", simulator, ".pcap"};
    read_cases(frames_dir, cases);
    foreach (want[id]) want[id] = 0;
    foreach (cases[i]) want[cases[i].cause]++;
    $display("hostile: %0d frames from %s", cases.size(), frames_dir);

    // ENVIRONMENT
    env.start();
    tap = new(env.model);
    for (int s = 0; s < 2; s++) env.fabric[s].obs = tap;
    for (int p = 0; p < 4; p++) env.axi[p].obs = tap;
    void'($system({"mkdir -p \"$(dirname '", pcap_path, "')\""}));
    pcap = new(pcap_path);
    fork
      pcap.capture(env.mac_vif[0], env.apb_vif[0]);
      pcap.capture(env.mac_vif[1], env.apb_vif[1]);
    join_none
    env.bring_up();

    // QUEUE PAIRS
    env.connect_pair(LIVE_QPN, LIVE_PSN, PEER_PSN, qa, qb);
    if (qb.gen != LIVE_GEN)
      tb_fail("hostile", $sformatf("QP %0d of B has generation %0d, the frames assume %0d", LIVE_QPN, qb.gen,
                                   LIVE_GEN));
    for (int i = 0; i < 2; i++) begin
      solo_cqs[i] = env.new_cq(TARGET);
      env.sw[TARGET].cq_write(solo_cqs[i]);
      env.sw[TARGET].cq_list.push_back(solo_cqs[i].index);
    end
    solo_qp(env, RESET_QPN, MTU_RQPN - 1, MTU_PSN, QPS_RESET, solo_cqs, solo);
    foreach (MTU_QPNS[i]) solo_qp(env, MTU_QPNS[i], MTU_RQPN + i, MTU_PSN, QPS_RTS, solo_cqs, solo);

    // INJECTION, one frame at a time so that each drop is traced to its frame
    read_counters(env, TARGET, start_count);
    last_count = start_count;
    for (int s = 0; s < 2; s++) cqe_before[s] = tap.cqe_beats[s];
    foreach (cases[i]) begin
      jsl_tb_frame f = new();
      drop_e expected = drop_e'(cases[i].cause);
      string counted = "";
      f.data = cases[i].data;
      f.mac_err = cases[i].tuser;
      env.mac[TARGET].rx_q.push_back(f);
      while (env.mac[TARGET].rx_q.size() > 0 || env.mac[TARGET].rx_cur != null) env.cycles(1);
      env.cycles(FRAME_GAP);
      read_counters(env, TARGET, frame_count);
      for (int id = 1; id < DROP_CAUSES; id++) begin
        drop_e cause = drop_e'(id);
        if (frame_count[id] != last_count[id])
          counted = {counted, $sformatf(" %s x%0d", cause.name(), frame_count[id] - last_count[id])};
      end
      if (counted != $sformatf(" %s x1", expected.name())) begin
        $display("hostile: frame %s (%0d bytes) should count %s, counted%s", cases[i].name, cases[i].data.size(),
                 cases[i].cause_name, (counted == "") ? " nothing" : counted);
        findings++;
      end
      last_count = frame_count;
    end
    env.cycles(4000);

    // DROP COUNTERS
    read_counters(env, TARGET, end_count);
    for (int id = 1; id < DROP_CAUSES; id++) begin
      drop_e cause = drop_e'(id);
      seen = end_count[id] - start_count[id];
      if (seen != 32'(want[id])) begin
        $display("hostile: counter %0d (%s) counted %0d drops, the manifest has %0d", id, cause.name(), seen, want[id]);
        findings++;
      end
    end
    seen = end_count[CNT_RX_PKTS] - start_count[CNT_RX_PKTS];
    if (seen != 0) begin
      $display("hostile: RX_PKTS counted %0d accepted packets, no frame of the manifest may be accepted", seen);
      findings++;
    end
    seen = end_count[CNT_QP_ERRORS] - start_count[CNT_QP_ERRORS];
    if (seen != 32'(want[DROP_PAY_MTU])) begin
      $display("hostile: QP_ERRORS counted %0d, expected %0d fatal drops", seen, want[DROP_PAY_MTU]);
      findings++;
    end

    // HOST MEMORY AND COMPLETIONS
    for (int s = 0; s < 2; s++) begin
      if (tap.cqe_beats[s] != cqe_before[s]) begin
        $display("hostile: %0d CQE beats written on %s while the frames ran", tap.cqe_beats[s] - cqe_before[s],
                 side_name(s));
        findings++;
      end
    end

    // QP STATES AFTER THE FRAMES
    check_state(env, LIVE_QPN, QPS_RTS, findings);
    check_state(env, RESET_QPN, QPS_RESET, findings);
    // payloads over 4,096 bytes are refused by the parser, so these QPs stay up
    foreach (MTU_QPNS[i]) check_state(env, MTU_QPNS[i], QPS_RTS, findings);

    // TRAFFIC ON THE LIVE PAIR, small messages first
    env.post(m, 0, LIVE_QPN, OP_WRITE_IMM, 100);
    env.post(m, 1, LIVE_QPN, OP_WRITE, 64, 5);
    env.post(m, 0, LIVE_QPN, OP_READ_REQ, 200, 1, 7);
    env.wait_done(200000);
    decode(pcap, findings);
    env.post(m, 0, LIVE_QPN, OP_WRITE, 9000, 3, 5);
    env.post(m, 0, LIVE_QPN, OP_READ_REQ, 3000, 1, 7);
    env.post(m, 1, LIVE_QPN, OP_WRITE, 5000);
    env.wait_done(400000);
    env.sw[TARGET].read_counter(int'(CNT_RX_PKTS), seen);
    if (seen == end_count[CNT_RX_PKTS]) begin
      $display("hostile: B accepted no packet of the live pair after the frames");
      findings++;
    end
    for (int s = 0; s < 2; s++) findings += int'(tap.stray[s]);

    // EGRESS DECODE
    env.cycles(2000);
    decode(pcap, findings);
    pcap.close();
    if (findings > 0) tb_fail("hostile", $sformatf("%0d findings, listed above", findings));
    env.finish();
  endtask

endpackage
