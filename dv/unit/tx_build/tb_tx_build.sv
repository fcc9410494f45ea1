// Unit testbench of the egress builder, with its output parsed by a model
// and looped into the ingress parser.
module tb_tx_build;
  import jsl_pkg::*;

  localparam int PEERS = 64;
  localparam int WRITTEN = 48;  // peers written by command, the rest stay swept
  localparam int LOOP_PEERS = 4;  // peers that address the looped parser
  localparam int BEAT = MAC_BEAT_BYTES;
  localparam int WATCHDOG = 3000000;

  localparam logic [47:0] LOCAL_MAC = 48'h02_AA_BB_CC_DD_EE;
  localparam logic [31:0] LOCAL_IP4 = 32'hC0_A8_01_07;
  localparam logic [127:0] LOCAL_IP6 = 128'hFD00_0000_0000_0000_0000_0000_0000_0107;
  localparam logic [15:0] DPORT = 16'd4791;
  localparam logic [7:0] TTL = 8'd61;

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  cfg_t loop_cfg;

  always #1 clk = ~clk;

  jsl_cmd_if cmd ();
  jsl_stream_if #(.T(tx_pkt_t)) src[4] ();
  jsl_lookup_if #(
      .REQ_T(txbuf_req_t),
      .RSP_T(txbuf_rsp_t)
  ) txbuf_rd ();
  jsl_event_if #(.T(logic [SLOT_W-1:0])) txbuf_free ();
  jsl_axis_if mac_tx ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();

  jsl_tx_build #(
      .PEERS(PEERS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .cmd       (cmd),
      .data_pkt  (src[3]),
      .ack_pkt   (src[0]),
      .probe_pkt (src[1]),
      .ctl_pkt   (src[2]),
      .txbuf_rd  (txbuf_rd),
      .txbuf_free(txbuf_free),
      .mac_tx    (mac_tx),
      .cnt       (cnt)
  );

  // LOOPED PARSER
  jsl_axis_if loop_rx ();
  jsl_stream_if #(.T(rx_desc_t)) loop_desc ();
  jsl_lookup_if #(
      .REQ_T(rxbuf_req_t),
      .RSP_T(rxbuf_rsp_t)
  ) loop_rd ();
  jsl_event_if #(.T(logic [ROW_W-1:0])) loop_release ();
  jsl_event_if #(.T(cnt_id_t)) loop_cnt ();

  assign loop_rx.tvalid = mac_tx.tvalid && mac_tx.tready;
  assign loop_rx.tdata = mac_tx.tdata;
  assign loop_rx.tkeep = mac_tx.tkeep;
  assign loop_rx.tlast = mac_tx.tlast;
  assign loop_rx.tuser = 1'b0;
  assign loop_desc.ready = 1'b1;
  assign loop_rd.req_valid = 1'b0;
  assign loop_rd.req = '0;

  jsl_rx_parse u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (loop_cfg),
      .mac_rx       (loop_rx),
      .desc         (loop_desc),
      .rxbuf_rd     (loop_rd),
      .rxbuf_release(loop_release),
      .cnt          (loop_cnt)
  );

  always @(posedge clk) begin
    loop_release.valid <= rst_n && loop_desc.valid;
    loop_release.data  <= loop_desc.data.end_row;
  end

  // REFERENCE DATA
  class pkt_c;
    tx_pkt_t      pkt;
    byte unsigned payload[$];
    bit           drop;
  endclass

  peer_t                    peers               [      PEERS];
  logic        [MAC_DW-1:0] slot_data           [TXBUF_SLOTS]                                 [16];
  bit                       slot_busy           [TXBUF_SLOTS];
  int                       slot_beats          [TXBUF_SLOTS];  // payload beats of its packet
  pkt_c                     expect_q            [          4]                                 [ $];
  th_t                      loop_q              [          $];
  bit                       loop_hit            [          $];
  int                       frames = 0;
  int                       drops_expected = 0;
  int                       tx_counts = 0;
  int                       drop_counts = 0;
  int                       loop_descs = 0;
  int                       loop_drops = 0;
  int                       errors = 0;
  int unsigned              cycle = 0;
  int                       ready_pct = 100;
  int                       valid_pct = 100;
  bit                       stop_sources = 1'b0;

  // long MAC stalls
  int stall_permille = 0;  // chance per cycle that one starts
  int stall_left = 0;
  int stalls = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  function automatic logic [31:0] crc32c(byte unsigned data[$], int first, int last);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    for (int i = first; i <= last; i++) begin
      crc ^= 32'(data[i]);
      for (int n = 0; n < 8; n++) crc = (crc >> 1) ^ (crc[0] ? 32'h82F63B78 : 32'h0);
    end
    return crc ^ 32'hFFFFFFFF;
  endfunction

  function automatic int th_len_of(opcode_e op, bit sack);
    case (op)
      OP_WRITE: return 36;
      OP_WRITE_IMM: return 40;
      OP_SEND: return 28;
      OP_READ_REQ: return 40;
      OP_READ_RESP: return 28;
      OP_ACK: return sack ? 68 : 36;
      default: return 24;
    endcase
  endfunction

  // fields an opcode carries, the rest zero
  function automatic th_t normal_th(th_t t);
    th_t n;
    n = '0;
    n.opcode = t.opcode;
    n.flags = t.flags;
    n.path = t.path;
    n.dqpn = t.dqpn;
    n.dgen = t.dgen;
    n.psn = t.psn;
    n.msn = t.msn;
    n.moff = t.moff;
    n.mlen = t.mlen;
    if (t.opcode inside {OP_WRITE, OP_WRITE_IMM, OP_READ_REQ}) begin
      n.va   = t.va;
      n.rkey = t.rkey;
    end
    if (t.opcode == OP_WRITE_IMM) n.imm = t.imm;
    if (t.opcode inside {OP_READ_REQ, OP_READ_RESP}) n.rd_tag = t.rd_tag;
    if (t.opcode == OP_SEND) n.recv_idx = t.recv_idx;
    if (t.opcode == OP_ACK) begin
      n.ack_psn = t.ack_psn;
      n.ack_credit = t.ack_credit;
      n.nack = t.nack;
      n.ecn_path = t.ecn_path;
      n.sack_present = t.sack_present;
      if (t.sack_present) n.sack = t.sack;
    end
    return n;
  endfunction

  // transport header read back from the wire, by byte offset
  function automatic th_t wire_th(byte unsigned d[$], int at);
    th_t t;
    t = '0;
    t.opcode = opcode_e'(d[at+1][3:0]);
    t.flags = d[at+2][3:0];
    t.path = d[at+3][4:0];
    t.dqpn = {d[at+4], d[at+5], d[at+6]};
    t.dgen = d[at+7];
    t.psn = {d[at+8], d[at+9], d[at+10]};
    t.msn = {d[at+12], d[at+13], d[at+14]};
    t.moff = {d[at+16], d[at+17], d[at+18], d[at+19]};
    t.mlen = {d[at+20], d[at+21], d[at+22], d[at+23]};
    case (t.opcode)
      OP_WRITE, OP_WRITE_IMM, OP_READ_REQ: begin
        for (int k = 0; k < 8; k++) t.va = {t.va[55:0], d[at+24+k]};
        t.rkey = {d[at+32], d[at+33], d[at+34], d[at+35]};
        if (t.opcode == OP_WRITE_IMM) t.imm = {d[at+36], d[at+37], d[at+38], d[at+39]};
        if (t.opcode == OP_READ_REQ) t.rd_tag = {d[at+37], d[at+38], d[at+39]};
      end
      OP_SEND: t.recv_idx = {d[at+25], d[at+26], d[at+27]};
      OP_READ_RESP: t.rd_tag = {d[at+25], d[at+26], d[at+27]};
      OP_ACK: begin
        t.ack_psn = {d[at+25], d[at+26], d[at+27]};
        t.ack_credit = {d[at+29], d[at+30], d[at+31]};
        t.nack = nack_e'(d[at+32][3:0]);
        t.ecn_path = d[at+33][4:0];
        t.sack_present = d[at+34][0];
        if (t.sack_present) for (int k = 0; k < 32; k++) t.sack[8*k+:8] = d[at+36+k];
      end
      default: ;
    endcase
    return t;
  endfunction

  function automatic int word(byte unsigned d[$], int i);
    return int'(d[i]) * 256 + int'(d[i+1]);
  endfunction

  task automatic fail(string what, int serial);
    $error("frame %0d: %s", serial, what);
    errors++;
  endtask

  // check one frame against the packet it must carry
  task automatic check_frame(byte unsigned d[$], pkt_c e);
    peer_t p;
    int at, l2, thl, pay, n, udp_len;
    logic [47:0] mac;
    p = peers[e.pkt.peer];
    n = d.size();
    for (int k = 0; k < 6; k++) mac = {mac[39:0], d[k]};
    if (mac != p.mac) fail("destination MAC", frames);
    for (int k = 0; k < 6; k++) mac = {mac[39:0], d[6+k]};
    if (mac != LOCAL_MAC) fail("source MAC", frames);
    at = 12;
    if (p.vlan_en) begin
      if (word(d, 12) != 'h8100 || word(d, 14) != int'(p.vlan_tci)) fail("VLAN tag", frames);
      at = 16;
    end
    l2 = at + 2;
    thl = th_len_of(e.pkt.th.opcode, e.pkt.th.sack_present);
    pay = e.pkt.has_payload ? int'(e.pkt.pay_len) : 0;
    udp_len = 8 + thl + pay + 4;
    if (p.ipv6) begin
      logic [127:0] ip;
      if (word(d, at) != 'h86DD) fail("EtherType", frames);
      if (d[l2] != 8'h60 || d[l2+1] != 8'h20 || d[l2+2] != 0 || d[l2+3] != 0)
        fail("IPv6 word", frames);
      if (word(d, l2 + 4) != udp_len || d[l2+6] != 17 || d[l2+7] != TTL)
        fail("IPv6 fields", frames);
      for (int k = 0; k < 16; k++) ip = {ip[119:0], d[l2+8+k]};
      if (ip != LOCAL_IP6) fail("IPv6 source", frames);
      for (int k = 0; k < 16; k++) ip = {ip[119:0], d[l2+24+k]};
      if (ip != p.ip) fail("IPv6 destination", frames);
      at = l2 + 40;
    end else begin
      int sum;
      if (word(d, at) != 'h0800) fail("EtherType", frames);
      if (d[l2] != 8'h45 || d[l2+1] != 8'h02 || word(d, l2 + 2) != 20 + udp_len)
        fail("IPv4 length", frames);
      if (word(d, l2 + 4) != 0 || word(d, l2 + 6) != 'h4000 || d[l2+8] != TTL || d[l2+9] != 17)
        fail("IPv4 fields", frames);
      if ({d[l2+12], d[l2+13], d[l2+14], d[l2+15]} != LOCAL_IP4) fail("IPv4 source", frames);
      if ({d[l2+16], d[l2+17], d[l2+18], d[l2+19]} != p.ip[31:0]) fail("IPv4 destination", frames);
      sum = 0;
      for (int k = 0; k < 10; k++) sum += word(d, l2 + 2 * k);
      while (sum > 'hFFFF) sum = (sum & 'hFFFF) + (sum >> 16);
      if (sum != 'hFFFF) fail("IPv4 checksum", frames);
      at = l2 + 20;
    end
    if (word(
            d, at
        ) != int'(e.pkt.udp_sport) || word(
            d, at + 2
        ) != int'(DPORT) || word(
            d, at + 4
        ) != udp_len || word(
            d, at + 6
        ) != 0)
      fail("UDP header", frames);
    at += 8;
    if (d[at] != TH_VERSION) fail("transport version", frames);
    if (wire_th(d, at) !== normal_th(e.pkt.th)) begin
      $display(" got  %p\n want %p", wire_th(d, at), normal_th(e.pkt.th));
      fail("transport header", frames);
    end
    if (n != at + thl + pay + 4) fail("frame length", frames);
    else begin
      for (int k = 0; k < pay; k++) begin
        if (d[at+thl+k] != e.payload[k]) begin
          $display("pay_len %0d hdr %0d byte %0d got %02x want %02x slot %0d", pay, at + thl, k,
                   d[at+thl+k], e.payload[k], e.pkt.slot);
          fail("payload", frames);
          break;
        end
      end
      if (crc32c(d, at, n - 5) != {d[n-1], d[n-2], d[n-3], d[n-4]}) fail("CRC-32C", frames);
    end
    loop_q.push_back(normal_th(e.pkt.th));
    loop_hit.push_back(e.pkt.peer < LOOP_PEERS);
  endtask

  // MAC SINK
  byte unsigned rx_frame[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_tx.tready <= 1'b0;
      rx_frame = {};
    end else begin
      if (mac_tx.tvalid && mac_tx.tready) begin
        for (int j = 0; j < BEAT; j++) begin
          if (mac_tx.tkeep[j]) rx_frame.push_back(mac_tx.tdata[8*j+:8]);
        end
        if (mac_tx.tlast) begin
          int source;
          opcode_e op;
          op = opcode_e'(rx_frame[(rx_frame[12] == 8'h81) ? ((rx_frame[16] == 8'h86) ? 67 : 47) :
              ((rx_frame[12] == 8'h86) ? 63 : 43)][3:0]);
          source = (op == OP_ACK) ? 0 : (op inside {OP_PROBE, OP_PROBE_REPLY}) ? 1 :
              (op == OP_ACK_REQ) ? 2 : 3;
          while (expect_q[source].size() != 0 && expect_q[source][0].drop) begin
            void'(expect_q[source].pop_front());
            drops_expected++;
          end
          if (expect_q[source].size() == 0) begin
            fail("frame without a packet", frames);
          end else begin
            check_frame(rx_frame, expect_q[source].pop_front());
          end
          frames++;
          rx_frame = {};
        end
      end
      if (stall_left > 0) stall_left--;
      else if (stall_permille > 0 && $urandom_range(999) < stall_permille) begin
        stall_left = $urandom_range(1500, 200);
        stalls++;
      end
      mac_tx.tready <= (stall_left == 0) && ($urandom_range(99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n && cnt.valid) begin
      if (cnt.data == cnt_id_t'(CNT_TX_PKTS)) tx_counts++;
      else if (cnt.data == cnt_id_t'(DROP_DST_ADDR)) drop_counts++;
      else fail("unknown count", int'(cnt.data));
    end
  end

  // looped parser: frames to the loop peers come back as descriptors
  always @(posedge clk) begin
    if (rst_n && loop_desc.valid) begin
      loop_descs++;
      while (loop_q.size() != 0 && !loop_hit[0]) begin
        void'(loop_q.pop_front());
        void'(loop_hit.pop_front());
      end
      if (loop_q.size() == 0) fail("parser descriptor without a frame", loop_descs);
      else begin
        if (loop_desc.data.th !== loop_q[0]) fail("parsed transport header", loop_descs);
        if (loop_desc.data.ecn_ce || loop_desc.data.udp_sport == 0)
          fail("parsed fields", loop_descs);
        void'(loop_q.pop_front());
        void'(loop_hit.pop_front());
      end
    end
    if (rst_n && loop_cnt.valid) begin
      loop_drops++;
      if (loop_cnt.data != cnt_id_t'(DROP_DST_ADDR)) fail("parser drop cause", int'(loop_cnt.data));
    end
  end

  // TX BUFFER
  logic [1:0] rd_valid_line;
  txbuf_req_t rd_req_line[2];

  always @(posedge clk) begin
    rd_valid_line <= {rd_valid_line[0], rst_n && txbuf_rd.req_valid};
    rd_req_line[0] <= txbuf_rd.req;
    rd_req_line[1] <= rd_req_line[0];
    txbuf_rd.rsp_valid <= rd_valid_line[0];
    txbuf_rd.rsp <= slot_data[rd_req_line[0].slot][rd_req_line[0].beat[3:0]];
    if (rst_n && txbuf_rd.req_valid && !slot_busy[txbuf_rd.req.slot])
      fail("read of a free slot", 0);
    if (rst_n && txbuf_rd.req_valid && int'(txbuf_rd.req.beat) >= slot_beats[txbuf_rd.req.slot])
      fail("read beyond the payload", int'(txbuf_rd.req.beat));
    if (rst_n && txbuf_free.valid) begin
      if (!slot_busy[txbuf_free.data]) fail("slot freed twice", int'(txbuf_free.data));
      slot_busy[txbuf_free.data] = 1'b0;
    end
  end

  // SOURCES
  function automatic pkt_c make_pkt(int source);
    pkt_c e;
    tx_pkt_t p;
    e = new();
    for (int w = 0; w < $bits(tx_pkt_t) / 32 + 1; w++) p = {p, $urandom};
    case (source)
      0: p.th.opcode = OP_ACK;
      1: p.th.opcode = $urandom_range(1) ? OP_PROBE : OP_PROBE_REPLY;
      2: p.th.opcode = OP_ACK_REQ;
      default: p.th.opcode = opcode_e'($urandom_range(4));
    endcase
    p.peer = ($urandom_range(9) == 0) ? PEER_W'($urandom_range(WRITTEN, PEERS + 20)) :
        PEER_W'($urandom_range(WRITTEN - 1));
    p.has_payload = 1'b0;
    if (source == 3) begin
      int slot;
      do slot = $urandom_range(TXBUF_SLOTS - 1); while (slot_busy[slot]);
      slot_busy[slot] = 1'b1;
      p.slot = SLOT_W'(slot);
      p.pay_len = '0;
      if (p.th.opcode != OP_READ_REQ) begin
        case ($urandom_range(
            4
        ))
          0: p.pay_len = 0;
          1: p.pay_len = 4096;
          2: p.pay_len = PAYLEN_W'($urandom_range(64));
          default: p.pay_len = PAYLEN_W'($urandom_range(4096));
        endcase
      end
      p.has_payload = (p.pay_len != 0);
      slot_beats[slot] = (int'(p.pay_len) + BEAT - 1) / BEAT;
      for (int b = 0; b < 16; b++) begin
        for (int w = 0; w < BEAT / 4; w++) slot_data[slot][b][32*w+:32] = $urandom;
      end
      for (int k = 0; k < int'(p.pay_len); k++)
      e.payload.push_back(slot_data[slot][k/BEAT][8*(k%BEAT)+:8]);
    end
    e.pkt  = p;
    e.drop = !peers[p.peer].valid || p.peer >= PEERS;
    return e;
  endfunction

  int to_send[4];

  for (genvar s = 0; s < 4; s++) begin : g_src
    pkt_c pending;
    always @(posedge clk) begin
      if (!rst_n) begin
        src[s].valid <= 1'b0;
        pending = null;
      end else begin
        if (src[s].valid && src[s].ready) begin
          expect_q[s].push_back(pending);
          pending = null;
        end
        if (pending == null && to_send[s] > 0 && !stop_sources &&
            (s != 3 || slot_busy.sum() with (int'(item)) < TXBUF_SLOTS - 2) &&
            $urandom_range(
                99
            ) < valid_pct) begin
          pending = make_pkt(s);
          to_send[s]--;
        end
        src[s].valid <= (pending != null);
        if (pending != null) src[s].data <= pending.pkt;
      end
    end
  end

  // ENABLE GATING
  // A frame may start only if the enable was set in the cycle of its first
  // take, and no source is taken while the enable is clear.
  bit toggle_enable = 1'b0;
  bit en_seen = 1'b1;
  bit tx_mid = 1'b0;
  bit tx_held = 1'b0;
  int off_waiting = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_mid  = 1'b0;
      tx_held = 1'b0;
    end else begin
      if (mac_tx.tvalid && !tx_mid && !tx_held && !en_seen)
        fail("frame started while disabled", frames);
      if (!cfg.enable && (src[0].ready || src[1].ready || src[2].ready || src[3].ready))
        fail("packet taken while disabled", frames);
      if (!cfg.enable && (src[0].valid || src[1].valid || src[2].valid || src[3].valid))
        off_waiting++;
      tx_held = mac_tx.tvalid && !mac_tx.tready;
      if (mac_tx.tvalid && mac_tx.tready) tx_mid = !mac_tx.tlast;
      if (toggle_enable) begin
        if (to_send.sum() != 0) begin
          if ($urandom_range(99) == 0) cfg.enable <= !cfg.enable;
        end else begin
          cfg.enable <= 1'b1;
        end
      end
    end
    en_seen = cfg.enable;
  end

  // COMMANDS
  task automatic command(cmd_op_e op, int index, peer_t p);
    cmd_t c;
    c = '0;
    c.op = op;
    c.index = MR_IDX_W'(index);
    c.peer = p;
    cmd.valid <= 1'b1;
    cmd.cmd   <= c;
    @(posedge clk);
    while (!cmd.ready) @(posedge clk);
    cmd.valid <= 1'b0;
    @(posedge clk);
    if (!cmd.done) fail("command not done", index);
  endtask

  task automatic write_peers();
    for (int i = 0; i < PEERS; i++) begin
      peer_t p;
      p.valid = (i < WRITTEN) && (i % 11 != 7);
      p.mac = (i < LOOP_PEERS) ? LOCAL_MAC ^ 48'h0 : {$urandom, $urandom};
      p.vlan_en = 1'($urandom);
      p.vlan_tci = 16'($urandom);
      p.ipv6 = (i < LOOP_PEERS) ? 1'(i % 2) : 1'($urandom);
      p.ip = {$urandom, $urandom, $urandom, $urandom};
      if (i < LOOP_PEERS) p.ip = p.ipv6 ? LOCAL_IP6 : 128'(LOCAL_IP4);
      if (i < WRITTEN) begin
        command(CMD_PEER_WRITE, i, p);
        peers[i] = p;
      end else begin
        peers[i] = '0;
      end
    end
    command(CMD_QP_CREATE, 3, '0);
    command(CMD_PEER_WRITE, PEERS + 5, '1);
  endtask

  task automatic traffic(string name, int count, int ready, int valid);
    ready_pct = ready;
    valid_pct = valid;
    foreach (to_send[s]) to_send[s] = count;
    while (to_send.sum() != 0 || src[0].valid || src[1].valid || src[2].valid || src[3].valid)
      @(posedge clk);
    ready_pct = 100;
    stall_permille = 0;
    while (stall_left > 0) @(posedge clk);
    repeat (600) @(posedge clk);
    foreach (expect_q[s]) begin
      while (expect_q[s].size() != 0 && expect_q[s][0].drop) begin
        void'(expect_q[s].pop_front());
        drops_expected++;
      end
      if (expect_q[s].size() != 0)
        fail($sformatf("%s: %0d packets not sent", name, expect_q[s].size()), s);
    end
    if (tx_counts != frames || drop_counts != drops_expected) begin
      fail($sformatf(
           "%s: counts %0d sent %0d dropped, expected %0d and %0d",
           name,
           tx_counts,
           drop_counts,
           frames,
           drops_expected
           ), 0);
    end
    if (slot_busy.sum() with (int'(item)) != 0) fail("slots never freed", 0);
    $display("%s: %0d frames, %0d dropped, parser %0d descriptors %0d drops", name, frames,
             drops_expected, loop_descs, loop_drops);
  endtask

  // STIMULUS
  int first_frames;

  initial begin
    cfg = '0;
    cfg.local_mac = LOCAL_MAC;
    cfg.local_ip4 = LOCAL_IP4;
    cfg.local_ip6 = LOCAL_IP6;
    cfg.udp_dport = DPORT;
    cfg.ip_ttl = TTL;
    cfg.enable = 1'b1;
    loop_cfg = cfg;
    foreach (to_send[s]) to_send[s] = 0;
    cmd.valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);

    // a command and packets waiting in the first cycle after reset
    rst_n <= 1'b1;
    write_peers();
    traffic("smoke", 20, 100, 100);
    traffic("header-only and data at full rate", 400, 100, 100);
    traffic("backpressure", 400, 40, 100);
    traffic("sparse sources", 200, 80, 20);

    // header-only packets must go out at one per cycle
    begin
      int start, count;
      start = frames;
      to_send[0] = 300;
      valid_pct = 100;
      ready_pct = 100;
      repeat (100) @(posedge clk);
      count = frames + drop_counts;
      repeat (200) @(posedge clk);
      count = frames + drop_counts - count;
      if (count < 195) fail($sformatf("%0d ACK packets in 200 cycles", count), 0);
      traffic("ACK rate", 0, 100, 100);
    end

    // enable cleared and set again under traffic
    toggle_enable = 1'b1;
    traffic("enable toggled", 400, 70, 100);
    toggle_enable = 1'b0;
    if (off_waiting < 100)
      fail($sformatf("packets waited only %0d cycles while disabled", off_waiting), 0);

    // reset in mid-traffic, then everything again
    foreach (to_send[s]) to_send[s] = 200;
    ready_pct = 60;
    while (frames < first_frames + 50 || !(mac_tx.tvalid && !mac_tx.tlast)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    foreach (to_send[s]) to_send[s] = 0;
    foreach (expect_q[s]) expect_q[s] = {};
    loop_q   = {};
    loop_hit = {};
    foreach (slot_busy[i]) slot_busy[i] = 1'b0;
    frames = 0;
    drops_expected = 0;
    tx_counts = 0;
    drop_counts = 0;
    rst_n <= 1'b1;
    write_peers();
    traffic("after reset", 300, 70, 90);

    // long MAC stalls with every source busy fill the egress beat queue to its depth
    stall_permille = 4;
    traffic("MAC stalls", 300, 100, 100);
    if (stalls < 5) fail($sformatf("only %0d MAC stalls", stalls), 0);

    if (loop_descs == 0 || loop_drops == 0) fail("loopback saw no traffic", 0);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
