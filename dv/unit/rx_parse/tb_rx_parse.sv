// Unit testbench of the ingress parser with frames from a model of the format.
module tb_rx_parse;
  import jsl_pkg::*;

  localparam int ROWS = RXBUF_ROWS;
  localparam int BEAT = MAC_BEAT_BYTES;
  localparam int WATCHDOG = 2000000;
  localparam int BEATS_MAX = 32;

  localparam logic [47:0] LOCAL_MAC = 48'h02_11_22_33_44_55;
  localparam logic [31:0] LOCAL_IP4 = 32'h0A_00_01_02;
  localparam logic [127:0] LOCAL_IP6 = 128'hFD00_0000_0000_0001_0000_0000_0000_0002;
  localparam logic [15:0] DPORT = 16'd4791;

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;

  always #1 clk = ~clk;

  jsl_axis_if mac_rx ();
  jsl_stream_if #(.T(rx_desc_t)) desc ();
  jsl_lookup_if #(
      .REQ_T(rxbuf_req_t),
      .RSP_T(rxbuf_rsp_t)
  ) rxbuf_rd ();
  jsl_event_if #(.T(logic [ROW_W-1:0])) rxbuf_release ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();

  jsl_rx_parse #(
      .ROWS(ROWS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .mac_rx       (mac_rx),
      .desc         (desc),
      .rxbuf_rd     (rxbuf_rd),
      .rxbuf_release(rxbuf_release),
      .cnt          (cnt)
  );

  // FRAME MODEL
  typedef enum int {
    E_NONE,
    E_MAC,
    E_RUNT,
    E_ETYPE,
    E_VLAN,
    E_DMAC,
    E_DIP,
    E_CSUM,
    E_IPHDR,
    E_IPLEN,
    E_ULEN,
    E_PORT,
    E_THVER,
    E_THOP,
    E_THLEN,
    E_CRC,
    E_SHORT,
    E_KINDS
  } err_e;

  class frame_c;
    byte unsigned                 data                                                [$];
    logic         [BEATS_MAX-1:0] user;  // rx_tuser of each beat
    int                           serial;
    drop_e                        cause;
    bit                           disabled;  // first beat taken with the enable clear
    rx_desc_t                     exp;
  endclass

  function automatic drop_e cause_of(frame_c f);
    return f.disabled ? DROP_DISABLED : f.cause;
  endfunction

  function automatic logic [31:0] crc32c(byte unsigned data[$], int first, int last);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    for (int i = first; i <= last; i++) begin
      crc ^= 32'(data[i]);
      for (int n = 0; n < 8; n++) begin
        crc = (crc >> 1) ^ (crc[0] ? 32'h82F63B78 : 32'h0);
      end
    end
    return crc ^ 32'hFFFFFFFF;
  endfunction

  function automatic void put(ref byte unsigned data[$], input logic [127:0] value,
                              input int bytes);
    for (int k = bytes - 1; k >= 0; k--) begin
      data.push_back(value[8*k+:8]);
    end
  endfunction

  function automatic void poke(ref byte unsigned data[$], input int at, input logic [127:0] value,
                               input int bytes);
    for (int k = 0; k < bytes; k++) begin
      data[at+k] = value[8*(bytes-1-k)+:8];
    end
  endfunction

  function automatic int th_len_of(int opcode, bit sack);
    case (opcode)
      0: return 36;
      1: return 40;
      2: return 28;
      3: return 40;
      4: return 28;
      5: return sack ? 68 : 36;
      default: return 24;
    endcase
  endfunction

  function automatic bit carries_payload(int opcode);
    return opcode == 0 || opcode == 1 || opcode == 2 || opcode == 4;
  endfunction

  // transport header bytes with random reserved bytes and spare bits
  function automatic void put_th(ref byte unsigned data[$], input int opcode, input bit sack,
                                 input int serial, input int version);
    byte unsigned th[$];
    int len;
    len = th_len_of(opcode, sack);
    th  = {};
    for (int k = 0; k < len; k++) th.push_back(8'($urandom));
    th[0] = 8'(version);
    th[1] = 8'(opcode);
    th[2][7:4] = 4'($urandom);
    poke(th, 8, 24'(serial), 3);
    if (opcode == 5) begin
      th[34] = {7'($urandom), sack};
    end
    foreach (th[k]) data.push_back(th[k]);
  endfunction

  // expected transport header, from the bytes at the given offset
  function automatic th_t model_th(byte unsigned d[$], int at);
    th_t th;
    int  op;
    th = '0;
    op = d[at+1];
    th.opcode = opcode_e'(op);
    th.flags = d[at+2][3:0];
    th.path = d[at+3][4:0];
    th.dqpn = {d[at+4], d[at+5], d[at+6]};
    th.dgen = d[at+7];
    th.psn = {d[at+8], d[at+9], d[at+10]};
    th.msn = {d[at+12], d[at+13], d[at+14]};
    th.moff = {d[at+16], d[at+17], d[at+18], d[at+19]};
    th.mlen = {d[at+20], d[at+21], d[at+22], d[at+23]};
    if (op == 0 || op == 1 || op == 3) begin
      th.va   = {d[at+24], d[at+25], d[at+26], d[at+27], d[at+28], d[at+29], d[at+30], d[at+31]};
      th.rkey = {d[at+32], d[at+33], d[at+34], d[at+35]};
    end
    if (op == 1) th.imm = {d[at+36], d[at+37], d[at+38], d[at+39]};
    if (op == 3) th.rd_tag = {d[at+37], d[at+38], d[at+39]};
    if (op == 2) th.recv_idx = {d[at+25], d[at+26], d[at+27]};
    if (op == 4) th.rd_tag = {d[at+25], d[at+26], d[at+27]};
    if (op == 5) begin
      th.ack_psn = {d[at+25], d[at+26], d[at+27]};
      th.ack_credit = {d[at+29], d[at+30], d[at+31]};
      th.nack = nack_e'(d[at+32][3:0]);
      th.ecn_path = d[at+33][4:0];
      th.sack_present = d[at+34][0];
      if (th.sack_present) begin
        for (int k = 0; k < 32; k++) th.sack[8*k+:8] = d[at+36+k];
      end
    end
    return th;
  endfunction

  function automatic int beats_of(frame_c f);
    return (f.data.size() + BEAT - 1) / BEAT;
  endfunction

  function automatic int byte_at(byte unsigned d[$], int i);
    return (i < d.size()) ? int'(d[i]) : 0;
  endfunction

  function automatic int word_at(byte unsigned d[$], int i);
    return byte_at(d, i) * 256 + byte_at(d, i + 1);
  endfunction

  // first failing check of a frame, and the descriptor of a good one
  function automatic void classify(frame_c f);
    int n, outer, inner, final_type, l2, iphl, ths, op, thl, ulen, ipay, pay, eth;
    bit has_tag, v6, stacked;
    f.exp = '0;
    n = f.data.size();
    outer = word_at(f.data, 12);
    inner = word_at(f.data, 16);
    has_tag = (outer == 'h8100);
    final_type = has_tag ? inner : outer;
    l2 = has_tag ? 18 : 14;
    v6 = (final_type == 'h86DD);
    iphl = v6 ? 40 : 20;
    ths = l2 + iphl + 8;
    op = byte_at(f.data, ths + 1);
    thl = (op <= 8) ? th_len_of(op, byte_at(f.data, ths + 34) % 2 == 1) : 24;
    stacked = (outer == 'h8100 || outer == 'h88A8) && (inner == 'h8100 || inner == 'h88A8);
    eth = (outer == 'h8100 || outer == 'h88A8) ? 18 : 14;
    ulen = word_at(f.data, l2 + iphl + 4);
    ipay = v6 ? word_at(f.data, l2 + 4) : word_at(f.data, l2 + 2) - 20;
    pay = ulen - 8 - thl - 4;
    if (f.user[beats_of(f)-1]) begin
      f.cause = DROP_MAC_ERR;
    end else if (n < eth) begin
      f.cause = DROP_RUNT;
    end else if (!stacked && final_type != 'h0800 && final_type != 'h86DD) begin
      f.cause = DROP_ETHERTYPE;
    end else if (stacked) begin
      f.cause = DROP_VLAN;
    end else if (n < ths + thl + 4) begin
      f.cause = DROP_RUNT;
    end else if (!dst_local(f.data, l2, v6)) begin
      f.cause = DROP_DST_ADDR;
    end else if (!v6 && byte_at(f.data, l2) % 16 == 5 && ip4_sum(f.data, l2) != 'hFFFF) begin
      f.cause = DROP_IP4_CSUM;
    end else if (v6 ? (byte_at(
            f.data, l2
        ) / 16 != 6 || byte_at(
            f.data, l2 + 6
        ) != 17) : (byte_at(
            f.data, l2
        ) != 'h45 || (word_at(
            f.data, l2 + 6
        ) & 'h3FFF) != 0 || byte_at(
            f.data, l2 + 9
        ) != 17)) begin
      f.cause = DROP_IP_HDR;
    end else if (n != l2 + (v6 ? 40 + word_at(f.data, l2 + 4) : word_at(f.data, l2 + 2))) begin
      f.cause = DROP_IP_LEN;
    end else if (ulen != ipay) begin
      f.cause = DROP_UDP_LEN;
    end else if (word_at(f.data, l2 + iphl + 2) != int'(DPORT)) begin
      f.cause = DROP_UDP_PORT;
    end else if (byte_at(
            f.data, ths
        ) != 1 || op > 8 || pay < 0 || pay > 4096 || (!carries_payload(
            op
        ) && pay != 0)) begin
      f.cause = DROP_TH_HDR;
    end else if (crc32c(
            f.data, ths, n - 5
        ) != {f.data[n-1], f.data[n-2], f.data[n-3], f.data[n-4]}) begin
      f.cause = DROP_CRC;
    end else begin
      f.cause = DROP_NONE;
      f.exp.pay_off = 8'(ths + thl);
      f.exp.pay_len = PAYLEN_W'(pay);
      f.exp.ipv6 = v6;
      for (int k = 0; k < (v6 ? 16 : 4); k++) begin
        f.exp.src_ip = {f.exp.src_ip[119:0], f.data[l2+(v6?8 : 12)+k]};
      end
      f.exp.ecn_ce = v6 ?
          ((byte_at(f.data, l2 + 1) / 16) % 4 == 3) : (byte_at(f.data, l2 + 1) % 4 == 3);
      f.exp.udp_sport = 16'(word_at(f.data, l2 + iphl));
      f.exp.th = model_th(f.data, ths);
    end
  endfunction

  function automatic bit dst_local(byte unsigned d[$], int l2, bit v6);
    logic [ 47:0] mac;
    logic [127:0] ip;
    for (int k = 0; k < 6; k++) mac = {mac[39:0], 8'(byte_at(d, k))};
    ip = '0;
    for (int k = 0; k < (v6 ? 16 : 4); k++)
    ip = {ip[119:0], 8'(byte_at(d, l2 + (v6 ? 24 : 16) + k))};
    return mac == LOCAL_MAC && (v6 ? ip == LOCAL_IP6 : ip[31:0] == LOCAL_IP4);
  endfunction

  function automatic int ip4_sum(byte unsigned d[$], int l2);
    int sum;
    sum = 0;
    for (int k = 0; k < 10; k++) sum += word_at(d, l2 + 2 * k);
    while (sum > 'hFFFF) sum = (sum & 'hFFFF) + (sum >> 16);
    return sum;
  endfunction

  // FRAME GENERATOR
  int serial = 0;

  function automatic int pick_payload(int opcode, int hdr);
    int r;
    if (!carries_payload(opcode)) return 0;
    r = $urandom_range(9);
    if (r < 3) return $urandom_range(64);
    if (r < 5) return 4096;
    if (r < 7) begin
      // frame ends near a beat boundary, so the CRC can straddle two beats
      int target;
      target = BEAT * $urandom_range(1, 16) + $urandom_range(0, 6) - 3;
      r = target - hdr - 4;
      if (r >= 0 && r <= 4096) return r;
    end
    return $urandom_range(4096);
  endfunction

  function automatic frame_c make_frame(err_e err, bit small_only);
    frame_c f;
    bit has_tag, v6, sack;
    int opcode, pay, l2, iphl, thl, udp_len, total, ip_at, crc_at, version;
    logic [15:0] etype;
    f = new();
    f.user = '0;
    serial = serial + 1;
    f.serial = serial;
    has_tag = 1'($urandom);
    v6 = 1'($urandom);
    opcode = small_only ? (3 + 2 * $urandom_range(2)) : $urandom_range(8);
    sack = 1'($urandom);
    l2 = has_tag ? 18 : 14;
    iphl = v6 ? 40 : 20;
    thl = th_len_of(opcode, sack);
    pay = small_only ? 0 : pick_payload(opcode, l2 + iphl + 8 + thl);
    if (err == E_THLEN) begin
      if (carries_payload(opcode)) pay = $urandom_range(4097, 4160);
      else pay = $urandom_range(1, 300);
    end
    version = (err == E_THVER) ? $urandom_range(2, 255) : 1;
    if (err == E_THOP) opcode = $urandom_range(9, 255);
    udp_len = 8 + thl + pay + 4;
    total   = iphl + udp_len;

    // Ethernet
    put(f.data, (err == E_DMAC) ? {$urandom, $urandom} : 128'(LOCAL_MAC), 6);
    put(f.data, {$urandom, $urandom}, 6);
    if (err == E_VLAN || (err == E_SHORT && $urandom_range(2) == 0)) begin
      if ($urandom_range(1)) begin
        put(f.data, 16'h88A8, 2);
        put(f.data, 16'($urandom), 2);
      end else begin
        put(f.data, 16'h8100, 2);
        put(f.data, 16'($urandom), 2);
        put(f.data, $urandom_range(1) ? 16'h8100 : 16'h88A8, 2);
        put(f.data, 16'($urandom), 2);
      end
    end else if (has_tag) begin
      put(f.data, 16'h8100, 2);
      put(f.data, 16'($urandom), 2);
    end
    etype = v6 ? 16'h86DD : 16'h0800;
    if (err == E_ETYPE || err == E_SHORT)
      etype = $urandom_range(1) ? 16'h0806 : 16'($urandom_range(16'h8000, 16'h80FF));
    put(f.data, etype, 2);

    // IP
    ip_at = f.data.size();
    if (err == E_IPLEN) total += $urandom_range(1) ? $urandom_range(1, 40) : -$urandom_range(1, 12);
    if (v6) begin
      put(f.data, {4'((err == E_IPHDR && $urandom_range(1)) ? 4 : 6), 8'($urandom), 20'($urandom)},
          4);
      put(f.data, total - 40, 2);
      put(f.data, (err == E_IPHDR) ? 8'(6) : 8'(17), 1);
      put(f.data, 8'($urandom), 1);
      put(f.data, {$urandom, $urandom, $urandom, $urandom}, 16);
      put(f.data, (err == E_DIP) ? {$urandom, $urandom, $urandom, $urandom} : LOCAL_IP6, 16);
    end else begin
      int kind;
      kind = (err == E_IPHDR) ? $urandom_range(1, 5) : 0;
      put(f.data, (kind == 1) ? 8'h65 : (kind == 2) ? 8'h46 : 8'h45, 1);
      put(f.data, 8'($urandom), 1);
      put(f.data, (kind == 2) ? total + 4 : total, 2);
      put(f.data, 16'($urandom), 2);
      put(f.data, (kind == 3) ? 16'h6000 : (kind == 4) ? 16'h4000 + $urandom_range(1, 8191
          ) : ($urandom_range(1) ? 16'h4000 : 16'h0000), 2);
      put(f.data, 8'($urandom), 1);
      put(f.data, (kind == 5) ? 8'd6 : 8'd17, 1);
      put(f.data, 16'h0000, 2);
      put(f.data, $urandom, 4);
      put(f.data, (err == E_DIP) ? 32'($urandom) : LOCAL_IP4, 4);
      if (kind == 2) put(f.data, 32'h01010101, 4);
    end

    // UDP and transport header
    put(f.data, 16'($urandom), 2);
    put(f.data, (err == E_PORT) ? 16'(DPORT + $urandom_range(1, 100)) : DPORT, 2);
    put(f.data, (err == E_ULEN) ? 16'(udp_len + $urandom_range(1, 9)) - 16'd5 : 16'(udp_len), 2);
    put(f.data, 16'($urandom), 2);
    crc_at = f.data.size();
    put_th(f.data, opcode, sack, f.serial, version);
    for (int k = 0; k < pay; k++) f.data.push_back(8'($urandom));
    put(f.data, 32'h0, 4);

    // checksums
    if (!v6) begin
      int sum;
      poke(f.data, ip_at + 10, 16'h0, 2);
      sum = ip4_sum(f.data, ip_at);
      poke(f.data, ip_at + 10, 16'(~sum), 2);
      if (err == E_CSUM) begin
        int at;
        at = ip_at + 10 + $urandom_range(1);
        f.data[at] ^= 8'(1 << $urandom_range(7));
      end
    end
    begin
      logic [31:0] crc;
      int n;
      n   = f.data.size();
      crc = crc32c(f.data, crc_at, n - 5);
      for (int k = 0; k < 4; k++) f.data[n-4+k] = crc[8*k+:8];
    end
    if (err == E_CRC) begin
      int at;
      at = $urandom_range(crc_at, f.data.size() - 1);
      f.data[at] ^= 8'(1 << $urandom_range(7));
    end

    // truncation and MAC error
    if (err == E_RUNT) begin
      int keep;
      keep = $urandom_range(1, ip_at + iphl + 8 + thl + 3);
      while (f.data.size() > keep) void'(f.data.pop_back());
    end
    // a foreign or stacked Ethernet header, cut anywhere from its own end
    if (err == E_SHORT) begin
      int keep;
      keep = $urandom_range(ip_at - 4, ip_at + iphl + 8 + thl + 3);
      while (f.data.size() > keep) void'(f.data.pop_back());
    end
    if (err == E_MAC) set_user(f, 50, 1'b1);
    else if ($urandom_range(9) == 0) set_user(f, 50, 1'b0);
    classify(f);
    return f;
  endfunction

  // rx_tuser on each beat before the last at the given percentage, and on the last
  function automatic void set_user(frame_c f, int early_pct, bit last);
    int beats;
    beats  = beats_of(f);
    f.user = '0;
    for (int b = 0; b < beats - 1; b++) f.user[b] = ($urandom_range(99) < early_pct);
    f.user[beats-1] = last;
  endfunction

  // DRIVER
  frame_c tx_q     [$];
  frame_c cur;
  int     cur_beat;
  int     gap_pct;

  task automatic set_beat();
    logic [MAC_DW-1:0] data;
    logic [MAC_KW-1:0] keep;
    int beats;
    beats = (cur.data.size() + BEAT - 1) / BEAT;
    for (int j = 0; j < BEAT; j++) begin
      int idx;
      idx = cur_beat * BEAT + j;
      data[8*j+:8] = (idx < cur.data.size()) ? cur.data[idx] : 8'($urandom);
      keep[j] = (idx < cur.data.size());
    end
    mac_rx.tvalid <= 1'b1;
    mac_rx.tdata  <= data;
    mac_rx.tkeep  <= keep;
    mac_rx.tlast  <= (cur_beat == beats - 1);
    mac_rx.tuser  <= cur.user[cur_beat];
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_rx.tvalid <= 1'b0;
      cur = null;
    end else begin
      if (mac_rx.tvalid && mac_rx.tready) begin
        if (cur_beat == 0) cur.disabled = !cfg.enable;
        cur_beat++;
        if (cur_beat * BEAT >= cur.data.size()) cur = null;
      end
      if (!(mac_rx.tvalid && !mac_rx.tready)) begin
        if (cur == null && tx_q.size() != 0 && $urandom_range(99) >= gap_pct) begin
          cur = tx_q.pop_front();
          cur_beat = 0;
        end
        if (cur != null && $urandom_range(99) >= gap_pct) begin
          set_beat();
        end else begin
          mac_rx.tvalid <= 1'b0;
        end
      end
    end
  end

  // PLACEMENT MODEL: READ THE ROWS, THEN RELEASE
  typedef struct {
    frame_c f;
    int     beat;
    logic   last;
    int     end_row;
  } read_t;

  frame_c      by_serial          [int];
  bit          accepted_set       [int];
  frame_c      sent               [$];
  int          drops              [$];
  int          descs_seen;
  read_t       reads              [$];
  read_t       inflight           [$];
  int          release_q          [$];
  int unsigned release_due        [$];
  int          ready_pct;
  int          release_delay;
  bit          hold_release;
  int unsigned cycle = 0;
  int          errors = 0;
  int          accepted_total = 0;
  int          nobuf_total = 0;
  int          cause_hits         [int];
  int          early_taken = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc.ready <= 1'b0;
    end else begin
      if (desc.valid && desc.ready) begin
        rx_desc_t d;
        int rows;
        d = desc.data;
        descs_seen++;
        if (!by_serial.exists(int'(d.th.psn))) begin
          $error("descriptor of unknown frame, psn %0d", d.th.psn);
          errors++;
        end else begin
          frame_c   f;
          rx_desc_t want;
          f = by_serial[int'(d.th.psn)];
          accepted_set[f.serial] = 1'b1;
          if (f.user != '0) early_taken++;
          want = f.exp;
          want.row = d.row;
          want.end_row = d.end_row;
          if (cause_of(f) != DROP_NONE || d !== want) begin
            $error("descriptor mismatch for frame %0d (model cause %0d)\n got  %p\n want %p",
                   f.serial, f.cause, d, want);
            errors++;
          end
          rows = (int'(d.end_row) - int'(d.row) + ROWS) % ROWS;
          if (rows == 0) rows = ROWS;
          if (rows != (f.data.size() + BEAT - 1) / BEAT) begin
            $error("frame %0d holds %0d rows", f.serial, rows);
            errors++;
          end
          for (int b = 0; b < rows; b++) begin
            read_t r;
            r.f = f;
            r.beat = b;
            r.last = (b == rows - 1);
            r.end_row = d.end_row;
            reads.push_back(r);
          end
        end
      end
      desc.ready <= ($urandom_range(99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rxbuf_rd.req_valid  <= 1'b0;
      rxbuf_release.valid <= 1'b0;
      inflight = {};
    end else begin
      // response check
      if (rxbuf_rd.rsp_valid) begin
        read_t r;
        r = inflight.pop_front();
        for (int j = 0; j < BEAT; j++) begin
          int idx;
          idx = r.beat * BEAT + j;
          if (idx < r.f.data.size() && rxbuf_rd.rsp[8*j+:8] !== r.f.data[idx]) begin
            $error("frame %0d beat %0d byte %0d differs in the buffer", r.f.serial, r.beat, j);
            errors++;
            break;
          end
        end
        if (r.last) begin
          release_q.push_back(r.end_row);
          release_due.push_back(cycle + $urandom_range(release_delay));
        end
      end
      // next read
      if (reads.size() != 0) begin
        read_t r;
        r = reads.pop_front();
        rxbuf_rd.req_valid <= 1'b1;
        rxbuf_rd.req <= ROW_W'((int'(r.end_row) - 1 - ((r.f.data.size() + BEAT - 1) / BEAT - 1 -
            r.beat) + ROWS) % ROWS);
        inflight.push_back(r);
      end else begin
        rxbuf_rd.req_valid <= 1'b0;
      end
      // release in order
      if (release_q.size() != 0 && !hold_release && cycle >= release_due[0]) begin
        rxbuf_release.valid <= 1'b1;
        rxbuf_release.data  <= ROW_W'(release_q.pop_front());
        void'(release_due.pop_front());
      end else begin
        rxbuf_release.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cnt.valid) drops.push_back(int'(cnt.data));
  end

  // ENABLE TOGGLING
  bit toggle_enable = 1'b0;
  int short_etype = 0;

  always @(posedge clk) begin
    if (rst_n && toggle_enable && $urandom_range(199) == 0) cfg.enable <= !cfg.enable;
    if (rst_n && cfg.enable == 1'b0 && mac_rx.tready !== 1'b1 && cycle > 20) begin
      $error("receive stream held while the block is disabled");
      errors++;
    end
  end

  // PHASE CONTROL
  task automatic send(frame_c f);
    sent.push_back(f);
    by_serial[f.serial] = f;
    tx_q.push_back(f);
  endtask

  task automatic finish_phase(string name, bit nobuf_ok);
    int unsigned limit;
    int d;
    int accepted;
    int nobuf;
    limit = cycle + 200000;
    while ((tx_q.size() != 0 || cur != null || descs_seen + drops.size() != sent.size() ||
            reads.size() != 0 || inflight.size() != 0 || release_q.size() != 0) &&
           cycle < limit) begin
      @(posedge clk);
    end
    if (cycle >= limit) begin
      $fatal(1, "%s: %0d frames, %0d descriptors, %0d drops", name, sent.size(), descs_seen,
             drops.size());
    end
    repeat (20) @(posedge clk);
    if (descs_seen + drops.size() != sent.size()) begin
      $fatal(1, "%s: extra outputs", name);
    end
    d = 0;
    accepted = 0;
    nobuf = 0;
    // every frame without a descriptor takes the next drop, in order
    foreach (sent[i]) begin
      frame_c f;
      f = sent[i];
      if (accepted_set.exists(f.serial)) begin
        accepted++;
        continue;
      end
      if (d >= drops.size()) begin
        $error("%s: frame %0d neither accepted nor dropped", name, f.serial);
        errors++;
        continue;
      end
      if (cause_of(f) == DROP_NONE) begin
        if (drops[d] != int'(DROP_NO_BUF) || !nobuf_ok) begin
          $error("%s: good frame %0d dropped with cause %0d", name, f.serial, drops[d]);
          errors++;
        end
        nobuf++;
      end else if (drops[d] != int'(cause_of(f))) begin
        $error("%s: frame %0d dropped with cause %0d, model says %0d", name, f.serial, drops[d],
               cause_of(f));
        errors++;
      end
      cause_hits[drops[d]] = cause_hits.exists(drops[d]) ? cause_hits[drops[d]] + 1 : 1;
      if (!f.disabled && f.cause inside {DROP_ETHERTYPE, DROP_VLAN} &&
          f.data.size() < 14 + 20 + 8 + 24 + 4) begin
        short_etype++;
      end
      d++;
    end
    $display("%s: %0d frames, %0d accepted, %0d dropped, %0d for lack of room", name, sent.size(),
             accepted, drops.size(), nobuf);
    accepted_total += accepted;
    nobuf_total += nobuf;
    sent = {};
    drops = {};
    descs_seen = 0;
    accepted_set.delete();
    by_serial.delete();
  endtask

  task automatic random_phase(string name, int frames, int err_pct, bit small_only, int gaps,
                              int ready, int delay, bit nobuf_ok);
    gap_pct = gaps;
    ready_pct = ready;
    release_delay = delay;
    for (int n = 0; n < frames; n++) begin
      err_e err;
      err = ($urandom_range(99) < err_pct) ? err_e'($urandom_range(1, E_KINDS - 1)) : E_NONE;
      send(make_frame(err, small_only));
      while (tx_q.size() > 4) @(posedge clk);
    end
    finish_phase(name, nobuf_ok);
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    tx_q = {};
    sent = {};
    drops = {};
    reads = {};
    release_q = {};
    release_due = {};
    descs_seen = 0;
    accepted_set.delete();
    by_serial.delete();
    rst_n <= 1'b1;
  endtask

  // STIMULUS
  initial begin
    cfg = '0;
    cfg.local_mac = LOCAL_MAC;
    cfg.local_ip4 = LOCAL_IP4;
    cfg.local_ip6 = LOCAL_IP6;
    cfg.udp_dport = DPORT;
    cfg.ip_ttl = 8'd64;
    cfg.enable = 1'b1;
    gap_pct = 0;
    ready_pct = 100;
    release_delay = 0;
    hold_release = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);

    // a frame waiting in the first cycle after reset
    send(make_frame(E_NONE, 1'b0));
    rst_n <= 1'b1;
    finish_phase("first frame after reset", 1'b0);

    random_phase("good frames with gaps", 300, 0, 1'b0, 30, 100, 0, 1'b0);

    // rx_tuser before the last beat, on the last beat, and on none
    gap_pct = 10;
    ready_pct = 100;
    release_delay = 0;
    for (int n = 0; n < 120; n++) begin
      frame_c f;
      do f = make_frame(E_NONE, 1'b0); while (f.exp.pay_len < 13'd400 || f.exp.pay_len > 13'd3300);
      case (n % 4)
        0, 1: set_user(f, 100, 1'b0);
        2: set_user(f, 0, 1'b0);
        default: set_user(f, 50, 1'b1);
      endcase
      classify(f);
      send(f);
      while (tx_q.size() > 4) @(posedge clk);
    end
    finish_phase("MAC error flag by beat", 1'b0);
    if (early_taken == 0) $fatal(1, "no frame with rx_tuser before its last beat was taken");

    random_phase("every drop cause", 4000, 70, 1'b0, 20, 100, 4, 1'b0);
    random_phase("causes under backpressure", 1500, 50, 1'b0, 10, 70, 30, 1'b1);

    // back to back at one beat per cycle, nothing may be dropped
    gap_pct = 0;
    ready_pct = 100;
    release_delay = 0;
    for (int n = 0; n < 150; n++) begin
      frame_c f;
      do f = make_frame(E_NONE, 1'b0); while (f.exp.pay_len != PAYLEN_W'(4096));
      send(f);
      while (tx_q.size() > 4) @(posedge clk);
    end
    finish_phase("back-to-back maximum frames", 1'b0);
    random_phase("back-to-back minimum frames", 1500, 0, 1'b1, 0, 100, 0, 1'b0);
    random_phase("back-to-back minimum frames with drops", 1500, 50, 1'b1, 0, 100, 0, 1'b0);

    // full buffer
    hold_release = 1'b1;
    random_phase_start("no room", 40, 0, 1'b0);
    repeat (3000) @(posedge clk);
    hold_release = 1'b0;
    finish_phase("no room", 1'b1);
    if (nobuf_total == 0) $fatal(1, "the buffer never ran out of room");
    // descriptors of a long pipeline stall wait without a drop while rows last
    ready_pct = 0;
    random_phase_start("pipeline stall", 200, 0, 1'b1);
    repeat (600) @(posedge clk);
    ready_pct = 100;
    finish_phase("pipeline stall", 1'b0);
    random_phase("recovery", 200, 0, 1'b0, 10, 100, 0, 1'b0);

    // reset in mid-frame, then traffic from the first cycle after it
    for (int n = 0; n < 6; n++) begin
      frame_c f;
      do f = make_frame(E_NONE, 1'b0); while (f.exp.pay_len < 13'd3000);
      send(f);
    end
    gap_pct = 10;
    while (!(cur != null && cur_beat > 2)) @(posedge clk);
    do_reset(3);
    send(make_frame(E_NONE, 1'b1));
    random_phase("after reset", 400, 30, 1'b0, 10, 90, 5, 1'b0);

    // enable cleared and set again at random points, including mid-frame
    toggle_enable = 1'b1;
    random_phase("enable toggled", 1500, 30, 1'b0, 10, 90, 5, 1'b0);
    toggle_enable = 1'b0;
    @(posedge clk);
    cfg.enable <= 1'b1;
    random_phase("enable set again", 200, 30, 1'b0, 10, 100, 0, 1'b0);
    if (short_etype == 0) $fatal(1, "no short frame of a foreign EtherType was counted");

    for (int c = int'(DROP_MAC_ERR); c <= int'(DROP_NO_BUF) + 1; c++) begin
      if (c == int'(DROP_NO_BUF) + 1) c = int'(DROP_DISABLED);
      if (!cause_hits.exists(c)) begin
        $error("drop cause %0d never seen", c);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d frames accepted, %0d dropped for lack of room", accepted_total, nobuf_total);
    $display("TEST PASSED");
    $finish;
  end

  task automatic random_phase_start(string name, int frames, int gaps, bit small_only);
    gap_pct = gaps;
    for (int n = 0; n < frames; n++) begin
      frame_c f;
      do f = make_frame(E_NONE, small_only); while (!small_only && f.exp.pay_len < 13'd3000);
      send(f);
    end
    $display("%s: %0d frames queued", name, frames);
  endtask

endmodule
