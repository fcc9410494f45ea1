package jsl_tb_pkg;
  import jsl_pkg::*;
  import jsl_tb_sizes_pkg::*;

  typedef bit [63:0] addr_t;

  longint unsigned tb_cycle = 0;
  // cycles each verdict sink held the broadcast while sink_hold_live is set, counted in tb_top
  longint unsigned sink_hold[2][7];
  bit sink_hold_live;
  localparam string sink_hold_name[7] = '{"placement", "completion", "ACK generator", "retransmission",
                                          "path selector", "scheduler", "counters"};
  // ACK probes each ACK generator handed to its context pipeline, by QP, counted by jsl_tb_probe_count
  longint unsigned probe_ops[2][int];
  longint unsigned probe_total[2];

  // ADDRESS MAP OF EACH HOST
  localparam addr_t SQ_REGION = 64'h0000_1000_0000_0000;
  localparam addr_t CQ_REGION = 64'h0000_2000_0000_0000;
  localparam addr_t RQ_REGION = 64'h0000_3000_0000_0000;
  localparam addr_t DATA_REGION = 64'h0000_4000_0000_0000;
  localparam addr_t REGION_LEN = 64'h0000_1000_0000_0000;
  localparam int MR_DATA = 1;  // MR index of the data region
  localparam int MR_RING = 2;  // MR index of the receive rings
  localparam int MR_PD = 5;
  localparam bit [31:0] RKEY_DATA = {18'(MR_DATA), 14'(MR_DATA)};
  localparam int LINE_MILLIBYTES = 130208;  // 400 Gb/s at 384 MHz, in 1/1000 byte per cycle
  localparam int WIRE_OVERHEAD = 24;  // FCS, preamble and gap

  // REGISTERS
  localparam bit [15:0] R_ID = 16'h0000;
  localparam bit [15:0] R_VERSION = 16'h0004;
  localparam bit [15:0] R_CTRL = 16'h0008;
  localparam bit [15:0] R_STATUS = 16'h000C;
  localparam bit [15:0] R_UDP_DPORT = 16'h0010;
  localparam bit [15:0] R_MAC_LO = 16'h0014;
  localparam bit [15:0] R_MAC_HI = 16'h0018;
  localparam bit [15:0] R_IP4 = 16'h001C;
  localparam bit [15:0] R_IP6_0 = 16'h0020;
  localparam bit [15:0] R_IP_TTL = 16'h0030;
  localparam bit [15:0] R_STEER_BIT = 16'h0034;
  localparam bit [15:0] R_ACK_COUNT = 16'h0038;
  localparam bit [15:0] R_ACK_DELAY = 16'h003C;
  localparam bit [15:0] R_US_CYCLES = 16'h0040;
  localparam bit [15:0] R_RX_RESERVE = 16'h0044;
  localparam bit [15:0] R_IRQ_STATUS = 16'h0050;
  localparam bit [15:0] R_IRQ_ENABLE = 16'h0054;
  localparam bit [15:0] R_QP_ERR = 16'h0058;
  localparam bit [15:0] R_CQE_ERR = 16'h005C;
  localparam bit [15:0] R_CMD_ARG0 = 16'h0100;
  localparam bit [15:0] R_CMD = 16'h0180;
  localparam bit [15:0] R_CMD_STATUS = 16'h0184;
  localparam bit [15:0] R_SQ_DB = 16'h0200;
  localparam bit [15:0] R_RQ_DB = 16'h0204;
  localparam bit [15:0] R_CQ_DB = 16'h0208;
  localparam bit [15:0] R_QP_QUERY = 16'h0210;
  localparam bit [15:0] R_QP_INFO = 16'h0214;
  localparam bit [15:0] R_CNT_CLEAR = 16'h03FC;
  localparam bit [15:0] R_CNT0 = 16'h0400;
  localparam bit [31:0] ID_VALUE = 32'h4A53_4C31;

  // HELPERS
  function automatic void tb_fail(string where, string msg);
    $display("FAIL %s at cycle %0d: %s", where, tb_cycle, msg);
    $fatal(1, "%s: %s", where, msg);
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    if (n <= 1) return 0;
    return $urandom_range(n - 1, 0);
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic bit chance_ppm(int unsigned ppm);
    if (ppm == 0) return 0;
    return $urandom_range(999999, 0) < ppm;
  endfunction

  function automatic string side_name(int side);
    return (side == 0) ? "A" : "B";
  endfunction

  // CRC-32C, reflected, init and final XOR all ones
  bit [31:0] crc_table[256];
  bit crc_table_ready = 0;

  function automatic void crc_init();
    bit [31:0] c;
    for (int i = 0; i < 256; i++) begin
      c = 32'(i);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc_table[i] = c;
    end
    crc_table_ready = 1;
  endfunction

  function automatic bit [31:0] crc32c(bit [7:0] data[], int first, int last);
    bit [31:0] c = 32'hFFFF_FFFF;
    if (!crc_table_ready) crc_init();
    for (int i = first; i < last; i++) c = (c >> 8) ^ crc_table[(c[7:0] ^ data[i])];
    return ~c;
  endfunction

  // CONFIGURATION
  class jsl_tb_cfg;
    int unsigned host_lat = 384;
    int unsigned host_jitter = 32;
    int unsigned host_ready_pct = 100;
    bit r_interleave = 1;
    bit host_in_order;  // the oldest ready response goes first instead of a random one
    int unsigned wr_err_ppm = 0;
    int unsigned rd_err_ppm = 0;
    int unsigned tx_ready_pct = 100;
    bit tx_pace = 1;  // transmit MAC held to the line rate
    int unsigned rx_gap_pct = 0;
    int unsigned rate_ready_pct = 100;
    int unsigned path_delay = 48;
    int unsigned path_jitter = 32;
    int unsigned reorder_depth = 128;
    int unsigned reorder_hold = 256;
    int unsigned line_millibytes = LINE_MILLIBYTES;
    int unsigned loss_ppm = 0;
    bit loss_data_only;  // random loss spares ACKs, probes and ACK_REQ
    int unsigned corrupt_ppm = 0;
    int unsigned ecn_ppm = 0;
    int unsigned steer_bit = 12;
    longint unsigned watchdog = 3_000_000;

    function void backpressure(int unsigned ready_pct);
      host_ready_pct = ready_pct;
      tx_ready_pct = ready_pct;
      rx_gap_pct = 100 - ready_pct;
      rate_ready_pct = ready_pct;
    endfunction
  endclass

  // RESEND AUDIT RECORDS
  typedef enum int {
    COPY_FLIGHT,
    COPY_LOST,
    COPY_DELIVERED
  } copy_fate_e;

  typedef enum int {
    RESEND_ALL_LOST,
    RESEND_ACKED,
    RESEND_UNACKED,
    RESEND_IN_FLIGHT
  } resend_class_e;

  class jsl_tb_copy;
    longint unsigned t_sent;
    longint unsigned t_done;
    copy_fate_e fate;
  endclass

  // ACK as it reached the MAC of its destination
  class jsl_tb_ack_seen;
    longint unsigned t;
    int cum;
    int nack;
    int nack_psn;
    bit stale;  // cumulative PSN behind one delivered earlier
    bit [255:0] sack;

    function bit covers(int psn);
      int ahead = (cum - psn) & 24'hFF_FFFF;
      int behind = (psn - cum) & 24'hFF_FFFF;
      if (ahead != 0 && ahead < 24'h80_0000) return 1;
      return behind < 256 && sack[behind];
    endfunction

    function string describe();
      int lo = -1;
      int hi = -1;
      string text;
      for (int i = 0; i < 256; i++) begin
        if (!sack[i]) continue;
        if (lo < 0) lo = i;
        hi = i;
      end
      text = $sformatf("t=%0d cum=0x%06x", t, cum);
      if (lo >= 0) text = {text, $sformatf(" sack=0x%06x..0x%06x", (cum + lo) & 24'hFF_FFFF, (cum + hi) & 24'hFF_FFFF)};
      if (nack != 0) text = {text, $sformatf(" nack=%0d@0x%06x", nack, nack_psn)};
      if (stale) text = {text, " stale"};
      return text;
    endfunction
  endclass

  // FRAME ON THE FABRIC
  class jsl_tb_frame;
    bit [7:0] data[];
    int unsigned id;
    int src_side;
    longint unsigned t_ready;
    longint unsigned t_window;
    int unsigned passed;
    int unsigned extra_delay;
    bit drop;
    bit mac_err;  // rx_tuser on the last beat
    bit user_early;  // rx_tuser on every beat before the last
    jsl_tb_copy copy_rec;  // fate of a data copy, kept while the fabric audits resends
    longint unsigned t_accept;
    int seq;  // order of the data packets of one QP at the egress check

    // fields found by the fabric
    bit ipv6;
    bit vlan;
    int l3;
    int l4;
    int th;
    int path;
    int sport;
    int opcode;
    int flags;
    int dqpn;
    int dgen;
    int psn;
    int msn;
    longint unsigned moff;
    longint unsigned mlen;

    function int get16(int off);
      return {data[off], data[off+1]};
    endfunction

    function int get24(int off);
      return {data[off], data[off+1], data[off+2]};
    endfunction

    function longint unsigned get32(int off);
      return {data[off], data[off+1], data[off+2], data[off+3]};
    endfunction

    function bit [63:0] get64(int off);
      return (get32(off) << 32) | get32(off + 4);
    endfunction

    function void put32(int off, longint unsigned value);
      for (int i = 0; i < 4; i++) data[off+i] = value[31-8*i-:8];
    endfunction

    // returns an empty string when the frame parses
    function string parse();
      int ethertype;
      int off = 12;
      if (data.size() < 14) return "shorter than an Ethernet header";
      ethertype = get16(off);
      vlan = 0;
      if (ethertype == 16'h8100) begin
        vlan = 1;
        off += 4;
        ethertype = get16(off);
      end
      l3 = off + 2;
      if (ethertype == 16'h0800) begin
        ipv6 = 0;
        if (data.size() < l3 + 20) return "truncated IPv4 header";
        l4 = l3 + 4 * (data[l3] & 8'h0F);
      end else if (ethertype == 16'h86DD) begin
        ipv6 = 1;
        l4 = l3 + 40;
      end else begin
        return $sformatf("EtherType 0x%04x", ethertype);
      end
      if (data.size() < l4 + 8 + TH_BASE_BYTES + 4) return "too short for UDP and transport header";
      sport = get16(l4);
      path = sport & 32'h1F;
      th = l4 + 8;
      opcode = data[th+TH_OFF_OPCODE];
      flags = data[th+TH_OFF_FLAGS];
      dqpn = get24(th + TH_OFF_DQPN);
      dgen = data[th+TH_OFF_DGEN];
      psn = get24(th + TH_OFF_PSN);
      msn = get24(th + TH_OFF_MSN);
      moff = get32(th + TH_OFF_MOFF);
      mlen = get32(th + TH_OFF_MLEN);
      return "";
    endfunction

    function int pay_len();
      int hdr = int'(th_bytes(opcode_e'(opcode), data[th+TH_OFF_ACK_FLAGS][0]));
      return data.size() - th - hdr - 4;
    endfunction

    function void fix_crc();
      bit [31:0] crc = crc32c(data, th, data.size() - 4);
      for (int i = 0; i < 4; i++) data[data.size()-4+i] = crc[8*i+:8];
    endfunction

    function void fix_ip4_csum();
      int unsigned sum = 0;
      if (ipv6) return;
      data[l3+10] = 0;
      data[l3+11] = 0;
      for (int i = 0; i < 20; i += 2) sum += get16(l3 + i);
      while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
      sum = ~sum;
      data[l3+10] = sum[15:8];
      data[l3+11] = sum[7:0];
    endfunction

    function void set_ce();
      if (ipv6) data[l3+1] |= 8'h30;
      else begin
        data[l3+1] |= 8'h03;
        fix_ip4_csum();
      end
    endfunction

    function void put16(int off, int value);
      data[off] = 8'(value >> 8);
      data[off+1] = 8'(value);
    endfunction

    function jsl_tb_frame copy();
      jsl_tb_frame f = new();
      f.data = data;
      f.src_side = src_side;
      void'(f.parse());
      return f;
    endfunction

    function string describe();
      return $sformatf("op %0d qpn %0d psn 0x%06x msn %0d moff %0d mlen %0d path %0d len %0d", opcode, dqpn,
                       psn, msn, moff, mlen, path, data.size());
    endfunction
  endclass

  // SPARSE HOST MEMORY
  class jsl_tb_page;
    bit [7:0] b[4096];
  endclass

  class jsl_tb_mem;
    jsl_tb_page pages[addr_t];
    jsl_tb_page last_page;
    addr_t last_number = '1;

    function jsl_tb_page page(addr_t addr);
      addr_t number = addr >> 12;
      if (number == last_number && last_page != null) return last_page;
      if (!pages.exists(number)) pages[number] = new();
      last_number = number;
      last_page = pages[number];
      return last_page;
    endfunction

    function bit [7:0] rd(addr_t addr);
      jsl_tb_page p = page(addr);
      return p.b[addr[11:0]];
    endfunction

    function void wr(addr_t addr, bit [7:0] value);
      jsl_tb_page p = page(addr);
      p.b[addr[11:0]] = value;
    endfunction

    function logic [AXI_DW-1:0] rd_beat(addr_t aligned);
      logic [AXI_DW-1:0] beat;
      jsl_tb_page p = page(aligned);
      for (int i = 0; i < AXI_SW; i++) beat[8*i+:8] = p.b[aligned[11:0]+i];
      return beat;
    endfunction

    function void clear();
      pages.delete();
      last_page = null;
      last_number = '1;
    endfunction
  endclass

  // EXPECTATION PAGES
  localparam int XP_DATA = 0;
  localparam int XP_CQ = 1;

  class jsl_tb_xpage;
    int kind;
    int cq;
    bit expect_byte[4096];
    bit seen[4096];
    bit acked[4096];
    int owner[4096];
  endclass

  class jsl_tb_xmap;
    jsl_tb_xpage pages[addr_t];

    function jsl_tb_xpage page(addr_t addr, bit create);
      addr_t number = addr >> 12;
      if (!pages.exists(number)) begin
        if (!create) return null;
        pages[number] = new();
      end
      return pages[number];
    endfunction
  endclass

  // MESSAGES AND QUEUE PAIRS AS THE MODEL SEES THEM
  class jsl_tb_msg;
    int id;
    int side;
    int qpn;
    int opcode;
    int len;
    int msn;
    int recv_idx;
    bit [31:0] imm;
    bit [63:0] wr_id;
    addr_t local_va;
    addr_t remote_va;
    bit [31:0] rkey = RKEY_DATA;
    int dst_side;
    addr_t dst_addr;
    bit place;  // bytes are predicted at dst_addr
    bit loose;  // changed in the fabric, so its packets are not checked at egress
    int send_status;
    int recv_status;
    bit recv_cqe;
    int bytes_acked;
    int bytes_seen;  // W beats of its placement
    longint unsigned t_done;
    bit send_cqe_seen;
    bit recv_cqe_seen;
    bit may_fail;  // OK, or the QP's first failure status and then FLUSH
    bit any_end;  // OK, FLUSH or the QP's failure status, in any order
    bit traced;  // counted in the goodput trace while trace_marked is set
    bit unread;  // its WQE fetch failed, so the CQE opcode is not known to the hardware
    bit started;  // a packet of it left the requester
    bit retry_limit;  // ends at its QP's retry limit: RETRY once started, FLUSH before
    bit released;  // a CQE or a destroy returned its target buffer to software
    longint unsigned t_released;
    longint unsigned t_landed;  // last write response of its bytes
    longint unsigned t_cqe[2];  // send and receive CQE
    int cqe_status[2] = '{-1, -1};

    function string describe();
      return $sformatf("msg %0d %s qpn %0d msn %0d op %0d len %0d", id, side_name(side), qpn, msn, opcode, len);
    endfunction
  endclass

  class jsl_tb_qp;
    int side;
    int qpn;
    int rqpn;
    bit [7:0] gen;
    int peer;
    int send_cq;
    int recv_cq;
    int mtu_log2 = 12;
    int sq_log2 = 8;
    addr_t sq_base;
    int sq_pi;
    int sq_busy;
    addr_t rq_base;
    int rq_log2 = 8;
    int rq_slot_log2 = 17;
    int rq_pi;
    int max_rd = 4;
    int reorder_us = 16;  // reorder time, 1 us ticks
    int timeout_us = 200;
    bit [31:0] path_mask = 32'h0000_FFFF;
    bit [23:0] send_psn;
    bit [23:0] recv_psn;
    int next_msn;
    int next_recv_idx;
    jsl_tb_msg exp_send[$];
    jsl_tb_msg exp_recv[$];
    longint unsigned last_cqe_t[2];
    int fail_status = ST_RETRY;  // first status of a may_fail message that does not complete
    bit failed[2];  // a may_fail CQE of this direction reported the failure
    int wire_gen = -1;  // generation the peer still sends to after a software move to ERROR
    bit cq_given;  // send_cq and recv_cq set by the test, so connect creates no CQ
  endclass

  class jsl_tb_cq;
    int side;
    int index;
    addr_t base;
    int log2 = 10;
    int wr_count;  // CQEs seen written
    int ci;  // CQEs consumed by software
    bit lost[int];  // entries whose write was answered with an error
    logic [8*CQE_BYTES-1:0] early[int];  // CQEs accepted ahead of an earlier one on the other manager, by n
    addr_t early_addr[int];
  endclass

  class jsl_tb_wburst;
    int id;
    addr_t addr;
    int beats;
    int beats_seen;
    bit err;
    bit [1:0] resp;
    longint unsigned t_ready;
    addr_t byte_addr[$];
    bit [7:0] byte_value[$];
  endclass

  class jsl_tb_rburst;
    int id;
    addr_t addr;
    int beats;
    int next_beat;
    bit err;
    bit [1:0] resp;
    longint unsigned t_ready;
    logic [AXI_DW-1:0] beat[$];
  endclass

  // ERROR RESPONSE RULE OF ONE HOST PORT
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  class jsl_tb_fault;
    bit write;
    addr_t lo;  // bursts that start in [lo, hi)
    addr_t hi;
    int skip;  // matching bursts answered OKAY first
    int count = 1;  // bursts answered with the error, 0 for every later one
    bit [1:0] resp = RESP_SLVERR;
    int matched;
    int hits;
    longint unsigned t_first;

    function bit take(bit is_write, addr_t addr);
      if (is_write != write || addr < lo || addr >= hi) return 0;
      matched++;
      if (matched <= skip) return 0;
      if (count != 0 && hits >= count) return 0;
      if (hits == 0) t_first = tb_cycle;
      hits++;
      return 1;
    endfunction
  endclass

  // OBSERVER OF HOST WRITES
  class jsl_tb_observer;
    virtual function void on_wbeat(int side, addr_t beat_addr, logic [AXI_DW-1:0] data,
                                   logic [AXI_SW-1:0] strb);
    endfunction
    virtual function void on_bresp(int side, jsl_tb_wburst burst);
    endfunction
    virtual function void on_egress(int side, jsl_tb_frame f);
    endfunction
    virtual function int sender_qpn(int side, int dqpn);
      return -1;
    endfunction
  endclass

  // HOST PORT MODEL
  class jsl_tb_axi;
    virtual jsl_tb_axi_if vif;
    virtual jsl_tb_apb_if rvif;
    jsl_tb_cfg cfg;
    jsl_tb_mem mem;
    jsl_tb_observer obs;
    int side;
    int port;
    string name;

    jsl_tb_wburst aw_q[$];  // waiting for W beats
    logic [AXI_DW-1:0] w_data_q[$];  // W beats ahead of their AW
    logic [AXI_SW-1:0] w_strb_q[$];
    bit w_last_q[$];
    jsl_tb_wburst b_q[$];  // waiting for their response
    jsl_tb_wburst b_cur;
    jsl_tb_rburst r_q[$];
    jsl_tb_rburst r_cur;
    bit wr_open[int];
    bit rd_open[int];
    int wr_outstanding;
    int rd_outstanding;
    longint unsigned wr_bursts;
    longint unsigned rd_bursts;
    bit live;  // software saw the init sweep done
    bit held;  // ready outputs seen high since then
    jsl_tb_fault faults[$];
    int unsigned wr_extra;  // added to the host latency of this port's write responses
    int unsigned rd_extra;
    bit wr_stop;  // awready and wready held low

    function new(string name, int side, int port, jsl_tb_cfg cfg, jsl_tb_mem mem, jsl_tb_observer obs);
      this.name = name;
      this.side = side;
      this.port = port;
      this.cfg = cfg;
      this.mem = mem;
      this.obs = obs;
    endfunction

    function void flush();
      aw_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      b_q.delete();
      b_cur = null;
      r_q.delete();
      r_cur = null;
      wr_open.delete();
      rd_open.delete();
      wr_outstanding = 0;
      rd_outstanding = 0;
    endfunction

    function jsl_tb_fault add_fault(bit write, addr_t lo, addr_t hi, int skip = 0, int count = 1,
                                    bit [1:0] resp = RESP_SLVERR);
      jsl_tb_fault f = new();
      f.write = write;
      f.lo = lo;
      f.hi = hi;
      f.skip = skip;
      f.count = count;
      f.resp = resp;
      faults.push_back(f);
      return f;
    endfunction

    function bit [1:0] pick_resp(bit write, addr_t addr);
      bit [1:0] resp = 2'b00;
      foreach (faults[i]) if (faults[i].take(write, addr) && resp == 2'b00) resp = faults[i].resp;
      if (resp == 2'b00 && chance_ppm(write ? cfg.wr_err_ppm : cfg.rd_err_ppm)) resp = RESP_SLVERR;
      return resp;
    endfunction

    function void check_request(string kind, addr_t addr, int len, int size, int burst, int max_beats);
      addr_t last;
      if (size != 7) tb_fail(name, $sformatf("%s size %0d, expected 7", kind, size));
      if (burst != 1) tb_fail(name, $sformatf("%s burst type %0d, expected INCR", kind, burst));
      if (len + 1 > max_beats) tb_fail(name, $sformatf("%s of %0d beats, limit %0d", kind, len + 1, max_beats));
      last = {addr[63:7], 7'd0} + addr_t'((len + 1) * AXI_SW) - 1;
      if (last[63:12] != addr[63:12])
        tb_fail(name, $sformatf("%s at 0x%0h of %0d beats crosses 4 KB", kind, addr, len + 1));
      if (addr[cfg.steer_bit] != port[0])
        tb_fail(name, $sformatf("%s at 0x%0h on port %0d, steering bit %0d says port %0d", kind, addr, port,
                                cfg.steer_bit, addr[cfg.steer_bit]));
    endfunction

    function void take_wbeat(logic [AXI_DW-1:0] data, logic [AXI_SW-1:0] strb, bit last);
      jsl_tb_wburst b = aw_q[0];
      addr_t beat_addr = {b.addr[63:7], 7'd0} + addr_t'(b.beats_seen * AXI_SW);
      if (b.beats_seen == 0) begin
        for (int i = 0; i < int'(b.addr[6:0]); i++)
          if (strb[i]) tb_fail(name, $sformatf("strobe below the start address 0x%0h", b.addr));
      end
      for (int i = 0; i < AXI_SW; i++) begin
        if (strb[i]) begin
          b.byte_addr.push_back(beat_addr + addr_t'(i));
          b.byte_value.push_back(data[8*i+:8]);
        end
      end
      obs.on_wbeat(side, beat_addr, data, strb);
      b.beats_seen++;
      if (last != (b.beats_seen == b.beats))
        tb_fail(name, $sformatf("WLAST %0d on beat %0d of a %0d-beat burst id %0d", last, b.beats_seen, b.beats, b.id));
      if (last) begin
        void'(aw_q.pop_front());
        b.t_ready = tb_cycle + cfg.host_lat + wr_extra + rnd(cfg.host_jitter + 1);
        b_q.push_back(b);
      end
    endfunction

    function void drive_idle();
      vif.awready <= 1'b0;
      vif.wready <= 1'b0;
      vif.arready <= 1'b0;
      vif.bvalid <= 1'b0;
      vif.bid <= '0;
      vif.bresp <= '0;
      vif.rvalid <= 1'b0;
      vif.rid <= '0;
      vif.rdata <= '0;
      vif.rresp <= '0;
      vif.rlast <= 1'b0;
    endfunction

    task run();
      drive_idle();
      forever begin
        @(posedge vif.clk);
        if (rvif.rst_n !== 1'b1) begin
          flush();
          drive_idle();
          live = 0;
          held = 0;
        end else begin
          // other units may still sweep after STATUS[0], so the check starts once both are seen high
          if (live && vif.bready === 1'b1 && vif.rready === 1'b1) held = 1;
          if (held && (vif.bready !== 1'b1 || vif.rready !== 1'b1))
            tb_fail(name, $sformatf("bready %b and rready %b, both must be held high", vif.bready, vif.rready));
          step();
        end
      end
    endtask

    function void step();
      int pick;
      jsl_tb_rburst rb;

      // WRITE ADDRESS
      if (vif.awvalid && vif.awready) begin
        jsl_tb_wburst b = new();
        b.id = int'(vif.awid);
        b.addr = vif.awaddr;
        b.beats = int'(vif.awlen) + 1;
        check_request("write", b.addr, int'(vif.awlen), int'(vif.awsize), int'(vif.awburst), AXI_WR_MAX_BEATS);
        if (wr_open.exists(b.id)) tb_fail(name, $sformatf("write ID %0d reused before its response", b.id));
        wr_open[b.id] = 1;
        wr_outstanding++;
        wr_bursts++;
        if (wr_outstanding > AXI_WR_IDS)
          tb_fail(name, $sformatf("%0d writes outstanding, limit %0d", wr_outstanding, AXI_WR_IDS));
        b.resp = pick_resp(1, b.addr);
        b.err = (b.resp != 2'b00);
        aw_q.push_back(b);
        while (w_data_q.size() > 0 && aw_q.size() > 0)
          take_wbeat(w_data_q.pop_front(), w_strb_q.pop_front(), w_last_q.pop_front());
      end

      // WRITE DATA
      if (vif.wvalid && vif.wready) begin
        if (aw_q.size() > 0 && w_data_q.size() == 0) take_wbeat(vif.wdata, vif.wstrb, vif.wlast);
        else begin
          w_data_q.push_back(vif.wdata);
          w_strb_q.push_back(vif.wstrb);
          w_last_q.push_back(vif.wlast);
        end
      end

      // WRITE RESPONSE
      if (b_cur != null && vif.bvalid && vif.bready) begin
        if (!b_cur.err)
          foreach (b_cur.byte_addr[i]) mem.wr(b_cur.byte_addr[i], b_cur.byte_value[i]);
        obs.on_bresp(side, b_cur);
        wr_open.delete(b_cur.id);
        wr_outstanding--;
        b_cur = null;
      end
      if (b_cur == null) begin
        int ready_q[$];
        foreach (b_q[i]) if (b_q[i].t_ready <= tb_cycle) ready_q.push_back(i);
        if (ready_q.size() > 0) begin
          pick = ready_q[cfg.host_in_order ? 0 : rnd(ready_q.size())];
          b_cur = b_q[pick];
          b_q.delete(pick);
          vif.bvalid <= 1'b1;
          vif.bid <= AXI_IDW'(b_cur.id);
          vif.bresp <= b_cur.resp;
        end else begin
          vif.bvalid <= 1'b0;
        end
      end

      // READ ADDRESS
      if (vif.arvalid && vif.arready) begin
        addr_t aligned;
        rb = new();
        rb.id = int'(vif.arid);
        rb.addr = vif.araddr;
        rb.beats = int'(vif.arlen) + 1;
        check_request("read", rb.addr, int'(vif.arlen), int'(vif.arsize), int'(vif.arburst), AXI_RD_MAX_BEATS);
        if (rd_open.exists(rb.id)) tb_fail(name, $sformatf("read ID %0d reused before its last beat", rb.id));
        rd_open[rb.id] = 1;
        rd_outstanding++;
        rd_bursts++;
        if (rd_outstanding > AXI_RD_IDS)
          tb_fail(name, $sformatf("%0d reads outstanding, limit %0d", rd_outstanding, AXI_RD_IDS));
        rb.resp = pick_resp(0, rb.addr);
        rb.err = (rb.resp != 2'b00);
        aligned = {rb.addr[63:7], 7'd0};
        for (int i = 0; i < rb.beats; i++) rb.beat.push_back(mem.rd_beat(aligned + addr_t'(i * AXI_SW)));
        rb.t_ready = tb_cycle + cfg.host_lat + rd_extra + rnd(cfg.host_jitter + 1);
        r_q.push_back(rb);
      end

      // READ DATA
      if (r_cur != null && vif.rvalid && vif.rready) begin
        r_cur.next_beat++;
        if (r_cur.next_beat == r_cur.beats) begin
          rd_open.delete(r_cur.id);
          rd_outstanding--;
          foreach (r_q[i]) if (r_q[i] == r_cur) begin
            r_q.delete(i);
            break;
          end
          r_cur = null;
        end else if (cfg.r_interleave) begin
          r_cur = null;
        end
      end
      if (r_cur == null || !vif.rvalid || vif.rready) begin
        if (r_cur == null) begin
          int ready_q[$];
          foreach (r_q[i]) if (r_q[i].t_ready <= tb_cycle) ready_q.push_back(i);
          if (ready_q.size() > 0) r_cur = r_q[ready_q[cfg.host_in_order ? 0 : rnd(ready_q.size())]];
        end
        if (r_cur != null) begin
          vif.rvalid <= 1'b1;
          vif.rid <= AXI_IDW'(r_cur.id);
          vif.rdata <= r_cur.beat[r_cur.next_beat];
          vif.rresp <= r_cur.resp;
          vif.rlast <= (r_cur.next_beat == r_cur.beats - 1);
        end else begin
          vif.rvalid <= 1'b0;
          vif.rlast <= 1'b0;
        end
      end

      // READY BACKPRESSURE
      vif.awready <= chance(cfg.host_ready_pct) && !wr_stop;
      vif.wready <= chance(cfg.host_ready_pct) && !wr_stop;
      vif.arready <= chance(cfg.host_ready_pct);
    endfunction
  endclass

  typedef class jsl_tb_fabric;

  // MAC MODEL OF ONE INSTANCE
  class jsl_tb_mac;
    virtual jsl_tb_mac_if vif;
    virtual jsl_tb_apb_if rvif;
    jsl_tb_cfg cfg;
    int side;
    jsl_tb_fabric fabric;  // takes this side's transmitted frames
    jsl_tb_frame rx_q[$];
    jsl_tb_frame rx_cur;
    int rx_beat;
    bit [7:0] tx_bytes[$];
    logic tx_hold;
    logic [MAC_DW-1:0] tx_prev_data;
    logic [MAC_KW-1:0] tx_prev_keep;
    logic tx_prev_last;
    longint unsigned tx_frames;
    longint unsigned tx_idle_t;  // last cycle without a transmit beat offered
    longint tx_credit;  // millibytes of line time, negative while a beat is being paid off
    longint unsigned rx_frames;
    bit live;  // software saw the init sweep done
    bit held;  // rx_tready seen high since then
    bit tx_stop;  // tx_tready held low

    function new(int side, jsl_tb_cfg cfg);
      this.side = side;
      this.cfg = cfg;
    endfunction

    function void flush();
      rx_q.delete();
      rx_cur = null;
      rx_beat = 0;
      vif.rx_tvalid <= 1'b0;
      tx_bytes.delete();
      tx_hold = 0;
    endfunction

    task run();
      vif.rx_tvalid <= 1'b0;
      vif.rx_tdata <= '0;
      vif.rx_tkeep <= '0;
      vif.rx_tlast <= 1'b0;
      vif.rx_tuser <= 1'b0;
      vif.tx_tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (rvif.rst_n !== 1'b1) begin
          tx_bytes.delete();
          tx_hold = 0;
          vif.tx_tready <= 1'b0;
          live = 0;
          held = 0;
        end else begin
          if (live && vif.rx_tready === 1'b1) held = 1;
          if (held && vif.rx_tready !== 1'b1)
            tb_fail($sformatf("MAC %s receive", side_name(side)), "rx_tready dropped after the init sweep");
          step_tx();
        end
        step_rx();
      end
    endtask

    function void step_tx();
      int count;
      string who = $sformatf("MAC %s transmit", side_name(side));
      if (tx_hold && !vif.tx_tvalid) tb_fail(who, "tvalid dropped before tready");
      if (!vif.tx_tvalid) tx_idle_t = tb_cycle;
      if (tx_hold && (vif.tx_tdata !== tx_prev_data || vif.tx_tkeep !== tx_prev_keep || vif.tx_tlast !== tx_prev_last))
        tb_fail(who, "beat changed while waiting for tready");
      if (vif.tx_tvalid && vif.tx_tready) begin
        count = 0;
        while (count < MAC_KW && vif.tx_tkeep[count]) count++;
        for (int i = count; i < MAC_KW; i++)
          if (vif.tx_tkeep[i]) tb_fail(who, $sformatf("tkeep 0x%0h is not contiguous", vif.tx_tkeep));
        if (count == 0) tb_fail(who, "beat with no byte kept");
        if (!vif.tx_tlast && count != MAC_KW) tb_fail(who, "partial beat before tlast");
        for (int i = 0; i < count; i++) tx_bytes.push_back(vif.tx_tdata[8*i+:8]);
        tx_credit -= longint'(count) * 1000;
        if (vif.tx_tlast) tx_credit -= longint'(WIRE_OVERHEAD) * 1000;
        if (vif.tx_tlast) begin
          jsl_tb_frame f = new();
          f.data = new[tx_bytes.size()];
          foreach (tx_bytes[i]) f.data[i] = tx_bytes[i];
          f.src_side = side;
          tx_bytes.delete();
          tx_frames++;
          fabric.accept(f);
        end
      end
      tx_hold = vif.tx_tvalid && !vif.tx_tready;
      tx_prev_data = vif.tx_tdata;
      tx_prev_keep = vif.tx_tkeep;
      tx_prev_last = vif.tx_tlast;
      // A beat carries up to 256 bytes, about twice the line rate, so a 400 Gb/s MAC holds tready low while it
      // pays off the last beats. Without this the fabric queues whatever the block sends ahead of the line.
      tx_credit += longint'(cfg.line_millibytes);
      if (tx_credit > longint'(cfg.line_millibytes)) tx_credit = longint'(cfg.line_millibytes);
      vif.tx_tready <= chance(cfg.tx_ready_pct) && (!cfg.tx_pace || tx_credit > 0) && !tx_stop;
    endfunction

    function void step_rx();
      logic [MAC_DW-1:0] data;
      logic [MAC_KW-1:0] keep;
      int base;
      int count;
      if (vif.rx_tvalid && !vif.rx_tready) return;
      if (vif.rx_tvalid && vif.rx_tready && rx_cur != null) begin
        rx_beat++;
        if (rx_beat * MAC_KW >= rx_cur.data.size()) begin
          rx_cur = null;
          rx_frames++;
        end
      end
      if (rx_cur == null && rx_q.size() > 0) begin
        rx_cur = rx_q.pop_front();
        rx_beat = 0;
      end
      if (rx_cur == null || chance(cfg.rx_gap_pct)) begin
        vif.rx_tvalid <= 1'b0;
        return;
      end
      base = rx_beat * MAC_KW;
      count = rx_cur.data.size() - base;
      if (count > MAC_KW) count = MAC_KW;
      data = '0;
      keep = '0;
      for (int i = 0; i < count; i++) begin
        data[8*i+:8] = rx_cur.data[base+i];
        keep[i] = 1'b1;
      end
      vif.rx_tvalid <= 1'b1;
      vif.rx_tdata <= data;
      vif.rx_tkeep <= keep;
      vif.rx_tlast <= (base + count == rx_cur.data.size());
      vif.rx_tuser <= (base + count == rx_cur.data.size()) ? rx_cur.mac_err : rx_cur.user_early;
    endfunction
  endclass

  // PER-PATH FAULT, active from t_start until t_end
  class jsl_tb_path_fault;
    int path;
    int unsigned drop_ppm;  // 1,000,000 is a black hole
    int unsigned ecn_ppm;
    bit data_only;  // leaves ACKs, probes and ACK_REQ alone
    longint unsigned t_start;
    longint unsigned t_end = 64'hFFFF_FFFF_FFFF_FFFF;
    longint unsigned dropped;
    longint unsigned marked;
    int marks[longint];  // CE marks by destination QPN and path

    function bit hits(jsl_tb_frame f);
      if (f.path != path || tb_cycle < t_start || tb_cycle >= t_end) return 0;
      return !data_only || f.opcode <= OP_READ_RESP;
    endfunction
  endclass

  // FABRIC HOOK, extended by tests that steer single packets
  class jsl_tb_hook;
    virtual function void on_frame(jsl_tb_fabric fabric, jsl_tb_frame f);
    endfunction
    virtual function void on_deliver(jsl_tb_fabric fabric, jsl_tb_frame f);
    endfunction
  endclass

  // FABRIC, one direction
  class jsl_tb_fabric;
    jsl_tb_cfg cfg;
    jsl_tb_observer obs;
    int src_side;
    jsl_tb_mac dst;
    jsl_tb_hook hooks[$];
    jsl_tb_path_fault faults[$];
    jsl_tb_frame path_q[PATH_NUM][$];
    jsl_tb_frame held[$];
    jsl_tb_frame window[$];
    int path_delay[PATH_NUM];
    longint budget;
    longint line_steps;  // cycles of line credit since the last flush
    longint wire_sent;  // millibytes put on the line since the last flush
    int unsigned next_id;
    bit [47:0] src_mac;
    bit [47:0] dst_mac;
    int unsigned udp_dport = 4791;
    int unsigned ttl = 64;
    longint unsigned frames;
    longint unsigned lost;
    longint unsigned corrupted;
    longint unsigned marked;
    longint unsigned crc_damaged;  // frames whose CRC-covered bytes were changed
    longint unsigned max_passed;
    // loss and retransmission counts, data packets are WRITE to READ_RESP
    longint unsigned data_frames;
    longint unsigned data_lost;  // random loss and hook drops
    longint unsigned data_retx;  // sent with the retransmission flag
    longint unsigned data_retx_lost;
    int top_psn[int];  // highest first-copy data PSN delivered, by QP
    longint unsigned max_qp_overtake;  // PSNs of one QP delivered ahead of an earlier one
    // one-way delays of the data packets of each QP, copies that a hook held back left out
    longint unsigned delay_min[int];
    longint unsigned delay_max[int];
    longint unsigned max_qp_spread;
    bit keep_delays;
    int next_seq[int];
    longint unsigned delays[int][int];  // by QP and egress order
    // resend audit: the fate of every copy of a data PSN, and the ACKs that reached the destination
    bit audit;
    jsl_tb_fabric back;  // the other direction, which carries this direction's ACKs
    longint unsigned audit_margin = 512;  // from the loss decision to the departure of its resend
    jsl_tb_copy copies[longint][$];
    jsl_tb_ack_seen acks_in[int][$];  // by destination QPN
    int top_cum[int];
    longint unsigned resend_class[4];
    string resend_cases[4][$];
    int unsigned nacks_in[int];  // NACK codes delivered

    function new(int src_side, jsl_tb_cfg cfg);
      this.src_side = src_side;
      this.cfg = cfg;
      foreach (path_delay[p]) path_delay[p] = cfg.path_delay + rnd(cfg.path_jitter + 1);
    endfunction

    function void flush();
      foreach (path_q[p]) path_q[p].delete();
      held.delete();
      window.delete();
      budget = 0;
      line_steps = 0;
      wire_sent = 0;
    endfunction

    function void check_egress(jsl_tb_frame f);
      string who = $sformatf("egress of %s", side_name(src_side));
      bit [31:0] crc;
      bit [31:0] seen_crc;
      int unsigned sum = 0;
      bit [47:0] mac;
      for (int i = 0; i < 6; i++) mac[47-8*i-:8] = f.data[i];
      if (mac != dst_mac) tb_fail(who, $sformatf("destination MAC %012h, expected %012h", mac, dst_mac));
      for (int i = 0; i < 6; i++) mac[47-8*i-:8] = f.data[6+i];
      if (mac != src_mac) tb_fail(who, $sformatf("source MAC %012h, expected %012h", mac, src_mac));
      if (!f.ipv6) begin
        if (f.data[f.l3] != 8'h45) tb_fail(who, $sformatf("IPv4 version and IHL 0x%02x", f.data[f.l3]));
        if (f.data[f.l3+1] != 8'h02 && f.data[f.l3+1] != 8'h03)
          tb_fail(who, $sformatf("IPv4 DSCP and ECN 0x%02x, expected ECT(0)", f.data[f.l3+1]));
        if (f.get16(f.l3 + 2) != f.data.size() - f.l3)
          tb_fail(who, $sformatf("IPv4 total length %0d, frame has %0d", f.get16(f.l3 + 2), f.data.size() - f.l3));
        if (f.get16(f.l3 + 6) != 16'h4000) tb_fail(who, "IPv4 flags and fragment offset not DF only");
        if (f.data[f.l3+8] != ttl) tb_fail(who, $sformatf("IPv4 TTL %0d", f.data[f.l3+8]));
        if (f.data[f.l3+9] != 17) tb_fail(who, $sformatf("IPv4 protocol %0d", f.data[f.l3+9]));
        for (int i = 0; i < 20; i += 2) sum += f.get16(f.l3 + i);
        while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
        if (sum != 32'hFFFF) tb_fail(who, "IPv4 header checksum");
      end else begin
        if (f.data[f.l3][7:4] != 6) tb_fail(who, "IPv6 version");
        if (f.get16(f.l3 + 4) != f.data.size() - f.l4) tb_fail(who, "IPv6 payload length");
        if (f.data[f.l3+6] != 17) tb_fail(who, "IPv6 next header");
        if (f.data[f.l3+7] != ttl) tb_fail(who, "IPv6 hop limit");
      end
      if (f.get16(f.l4 + 2) != udp_dport) tb_fail(who, $sformatf("UDP destination port %0d", f.get16(f.l4 + 2)));
      if (f.get16(f.l4 + 4) != f.data.size() - f.l4)
        tb_fail(who, $sformatf("UDP length %0d, frame has %0d", f.get16(f.l4 + 4), f.data.size() - f.l4));
      if (f.data[f.th+TH_OFF_VER] != TH_VERSION) tb_fail(who, "transport header version");
      if (f.pay_len() < 0) tb_fail(who, $sformatf("frame shorter than its transport header: %s", f.describe()));
      crc = crc32c(f.data, f.th, f.data.size() - 4);
      for (int i = 0; i < 4; i++) seen_crc[8*i+:8] = f.data[f.data.size()-4+i];
      if (crc != seen_crc) tb_fail(who, $sformatf("CRC-32C 0x%08x, expected 0x%08x: %s", seen_crc, crc, f.describe()));
    endfunction

    function void accept(jsl_tb_frame f);
      string why = f.parse();
      if (why != "") tb_fail($sformatf("fabric from %s", side_name(src_side)), why);
      check_egress(f);
      obs.on_egress(src_side, f);
      f.id = next_id++;
      f.t_accept = tb_cycle;
      if (keep_delays && f.opcode <= OP_READ_RESP) begin
        f.seq = next_seq.exists(f.dqpn) ? next_seq[f.dqpn] : 0;
        next_seq[f.dqpn] = f.seq + 1;
      end
      frames++;
      foreach (hooks[i]) hooks[i].on_frame(this, f);
      foreach (faults[i]) apply_fault(faults[i], f);
      if (!f.drop && (!cfg.loss_data_only || f.opcode <= OP_READ_RESP) && chance_ppm(cfg.loss_ppm)) begin
        f.drop = 1;
        lost++;
      end
      if (f.opcode <= OP_READ_RESP) count_data(f);
      if (audit && f.opcode <= OP_READ_RESP) audit_sent(f);
      if (f.drop) return;
      if (chance_ppm(cfg.ecn_ppm)) begin
        f.set_ce();
        marked++;
      end
      // only payload and CRC bytes are changed, so the parser can only see a CRC failure
      if (chance_ppm(cfg.corrupt_ppm)) begin
        int first = f.data.size() - 4 - f.pay_len();
        int pos = first + rnd(f.data.size() - first);
        f.data[pos] ^= 8'(1 << rnd(8));
        corrupted++;
        crc_damaged++;
      end
      send(f, f.extra_delay);
    endfunction

    function void apply_fault(jsl_tb_path_fault fault, jsl_tb_frame f);
      bit [1:0] ecn;
      longint key;
      if (f.drop || !fault.hits(f)) return;
      if (chance_ppm(fault.drop_ppm)) begin
        f.drop = 1;
        fault.dropped++;
        return;
      end
      ecn = f.ipv6 ? f.data[f.l3+1][5:4] : f.data[f.l3+1][1:0];
      if (ecn == 2'b11 || !chance_ppm(fault.ecn_ppm)) return;
      f.set_ce();
      fault.marked++;
      key = (longint'(f.dqpn) << 8) | longint'(f.path);
      if (fault.marks.exists(key)) fault.marks[key]++;
      else fault.marks[key] = 1;
    endfunction

    function void count_data(jsl_tb_frame f);
      data_frames++;
      if (f.flags[FLAG_RETX]) data_retx++;
      if (f.drop) data_lost++;
      if (f.drop && f.flags[FLAG_RETX]) data_retx_lost++;
    endfunction

    function void note_order(jsl_tb_frame f);
      int ahead;
      if (f.opcode > OP_READ_RESP || f.flags[FLAG_RETX]) return;
      if (!top_psn.exists(f.dqpn)) begin
        top_psn[f.dqpn] = f.psn;
        return;
      end
      ahead = (top_psn[f.dqpn] - f.psn) & 24'hFF_FFFF;
      if (ahead >= 24'h80_0000) top_psn[f.dqpn] = f.psn;
      else if (ahead > max_qp_overtake) max_qp_overtake = ahead;
    endfunction

    function void note_delay(jsl_tb_frame f);
      longint unsigned delay;
      if (f.opcode > OP_READ_RESP || f.extra_delay != 0 || f.t_accept == 0) return;
      delay = tb_cycle - f.t_accept;
      if (!delay_min.exists(f.dqpn) || delay < delay_min[f.dqpn]) delay_min[f.dqpn] = delay;
      if (!delay_max.exists(f.dqpn) || delay > delay_max[f.dqpn]) delay_max[f.dqpn] = delay;
      if (delay_max[f.dqpn] - delay_min[f.dqpn] > max_qp_spread) max_qp_spread = delay_max[f.dqpn] - delay_min[f.dqpn];
      if (keep_delays) delays[f.dqpn][f.seq] = delay;
    endfunction

    // Largest time by which a packet of one QP trails a packet that left after it. A queue that builds up
    // over a round widens the spread but not this.
    function longint unsigned max_qp_lateness();
      longint unsigned most = 0;
      foreach (delays[q]) begin
        int seq;
        longint unsigned later_min = 64'hFFFF_FFFF_FFFF_FFFF;
        if (!delays[q].last(seq)) continue;
        do begin
          if (later_min != 64'hFFFF_FFFF_FFFF_FFFF && delays[q][seq] > later_min && delays[q][seq] - later_min > most)
            most = delays[q][seq] - later_min;
          if (delays[q][seq] < later_min) later_min = delays[q][seq];
        end while (delays[q].prev(seq));
      end
      return most;
    endfunction

    function void clear_delays();
      delay_min.delete();
      delay_max.delete();
      max_qp_spread = 0;
      next_seq.delete();
      delays.delete();
    endfunction

    // also used by hooks to add copies
    function void send(jsl_tb_frame f, int unsigned extra);
      f.t_ready = tb_cycle + path_delay[f.path] + extra;
      if (extra > 0) held.push_back(f);
      else path_q[f.path].push_back(f);
    endfunction

    task run();
      forever begin
        @(posedge dst.vif.clk);
        step();
      end
    endtask

    function void step();
      int pick;
      int span;
      longint line;
      jsl_tb_frame f;

      // ARRIVALS INTO THE REORDER WINDOW
      for (int p = 0; p < PATH_NUM; p++) begin
        while (path_q[p].size() > 0 && path_q[p][0].t_ready <= tb_cycle) begin
          f = path_q[p].pop_front();
          f.t_window = tb_cycle;
          window.push_back(f);
        end
      end
      for (int i = held.size() - 1; i >= 0; i--) begin
        if (held[i].t_ready <= tb_cycle) begin
          held[i].t_window = tb_cycle;
          window.push_back(held[i]);
          held.delete(i);
        end
      end

      // LINE RATE
      // Compare against a signed copy of the rate, because an unsigned compare reads a frame's debt as a full budget.
      line = cfg.line_millibytes;
      line_steps++;
      budget += line;
      if (budget > line) budget = line;
      if (budget <= 0 || window.size() == 0 || dst.rx_q.size() >= 2) return;

      // PICK
      if (cfg.reorder_depth <= 1) pick = 0;
      else if (window.size() >= cfg.reorder_depth || tb_cycle - window[0].t_window >= cfg.reorder_hold) begin
        span = (window.size() < cfg.reorder_depth) ? window.size() : cfg.reorder_depth;
        pick = rnd(span);
        if (window[0].passed + 1 >= cfg.reorder_depth) pick = 0;
      end else return;
      for (int i = 0; i < pick; i++) begin
        window[i].passed++;
        if (window[i].passed > max_passed) max_passed = window[i].passed;
      end
      f = window[pick];
      window.delete(pick);
      if (wire_sent >= line * line_steps)
        tb_fail($sformatf("fabric from %s", side_name(src_side)),
                $sformatf("%0d millibytes sent in %0d cycles, above the line rate", wire_sent, line_steps));
      budget -= longint'(f.data.size() + WIRE_OVERHEAD) * 1000;
      wire_sent += longint'(f.data.size() + WIRE_OVERHEAD) * 1000;
      note_order(f);
      note_delay(f);
      if (audit) audit_delivered(f);
      foreach (hooks[i]) hooks[i].on_deliver(this, f);
      dst.rx_q.push_back(f);
    endfunction

    // RESEND AUDIT
    function longint copy_key(int qpn, int psn);
      return (longint'(qpn) << 24) | longint'(psn & 24'hFF_FFFF);
    endfunction

    function void audit_sent(jsl_tb_frame f);
      longint k = copy_key(f.dqpn, f.psn);
      jsl_tb_copy c = new();
      if (f.flags[FLAG_RETX]) classify_resend(f, k);
      c.t_sent = tb_cycle;
      c.fate = f.drop ? COPY_LOST : COPY_FLIGHT;
      c.t_done = tb_cycle;
      f.copy_rec = c;
      copies[k].push_back(c);
    endfunction

    function void audit_delivered(jsl_tb_frame f);
      jsl_tb_ack_seen a;
      if (f.opcode <= OP_READ_RESP) begin
        // copies that a hook made bypass accept and are only seen here
        if (f.copy_rec == null) begin
          f.copy_rec = new();
          f.copy_rec.t_sent = tb_cycle;
          copies[copy_key(f.dqpn, f.psn)].push_back(f.copy_rec);
        end
        f.copy_rec.fate = COPY_DELIVERED;
        f.copy_rec.t_done = tb_cycle;
        return;
      end
      if (f.opcode != OP_ACK) return;
      a = new();
      a.t = tb_cycle;
      a.cum = f.get24(f.th + TH_OFF_ACK_PSN + 1);
      a.nack = f.data[f.th+TH_OFF_ACK_NACK];
      a.nack_psn = f.psn;
      if (f.data[f.th+TH_OFF_ACK_FLAGS][0])
        for (int i = 0; i < 256; i++) a.sack[i] = f.data[f.th+TH_OFF_ACK_SACK+i/8][i%8];
      if (top_cum.exists(f.dqpn)) begin
        int ahead = (a.cum - top_cum[f.dqpn]) & 24'hFF_FFFF;
        if (ahead >= 24'h80_0000) a.stale = 1;
        else top_cum[f.dqpn] = a.cum;
      end else top_cum[f.dqpn] = a.cum;
      if (a.nack != 0) nacks_in[a.nack] = nacks_in.exists(a.nack) ? nacks_in[a.nack] + 1 : 1;
      acks_in[f.dqpn].push_back(a);
    endfunction

    // A resend is classed by the earlier copies of its PSN. A delivered copy outranks one still in flight.
    function void classify_resend(jsl_tb_frame f, longint k);
      int qpn = obs.sender_qpn(src_side, f.dqpn);
      bit delivered = 0;
      bit flying = 0;
      longint unsigned t_deliver = 0;
      resend_class_e kind;
      jsl_tb_ack_seen covering;
      jsl_tb_ack_seen between[$];
      string text;
      if (copies.exists(k)) begin
        foreach (copies[k][i]) begin
          if (copies[k][i].fate == COPY_DELIVERED && !delivered) begin
            delivered = 1;
            t_deliver = copies[k][i].t_done;
          end
          if (copies[k][i].fate == COPY_FLIGHT) flying = 1;
        end
      end
      if (!delivered) begin
        kind = flying ? RESEND_IN_FLIGHT : RESEND_ALL_LOST;
        resend_class[kind]++;
        return;
      end

      // first ACK at the requester that covers the PSN, and the ACKs since the delivery
      if (qpn >= 0 && back != null && back.acks_in.exists(qpn)) begin
        foreach (back.acks_in[qpn][i]) begin
          jsl_tb_ack_seen a = back.acks_in[qpn][i];
          if (a.t < t_deliver) continue;
          if (covering == null && a.covers(f.psn)) covering = a;
          if (covering == null || a == covering) between.push_back(a);
        end
      end
      kind = (covering != null && covering.t + audit_margin <= tb_cycle) ? RESEND_ACKED : RESEND_UNACKED;
      resend_class[kind]++;
      if (resend_cases[kind].size() >= 8) return;
      text = $sformatf("QP %0d (dqpn %0d) PSN 0x%06x: copy delivered at %0d, resend at %0d", qpn, f.dqpn, f.psn,
                       t_deliver, tb_cycle);
      if (covering != null) text = {text, $sformatf(", covering ACK at %0d", covering.t)};
      else text = {text, ", no covering ACK"};
      text = {text, $sformatf(", %0d ACKs from delivery to covering:", between.size())};
      foreach (between[i]) begin
        if (i >= 12 && i < between.size() - 2) continue;
        text = {text, "\n      ", between[i].describe()};
      end
      resend_cases[kind].push_back(text);
    endfunction

    function void clear_audit();
      copies.delete();
      acks_in.delete();
      top_cum.delete();
      foreach (resend_class[i]) resend_class[i] = 0;
      foreach (resend_cases[i]) resend_cases[i].delete();
      nacks_in.delete();
    endfunction

    function int in_flight();
      int n = held.size() + window.size();
      foreach (path_q[p]) n += path_q[p].size();
      return n;
    endfunction
  endclass

  // RATE HOOK MONITOR
  class jsl_tb_rate_event;
    int qpn;
    int path;
    int kind;
    longint unsigned t;
  endclass

  class jsl_tb_rate;
    jsl_tb_rate_event events[2][$];
    longint unsigned hold_start[2];  // rate_ready held low in [hold_start, hold_end)
    longint unsigned hold_end[2];
    bit waiting[2];
    logic [18:0] waiting_event[2];

    function bit hold(int side);
      return tb_cycle >= hold_start[side] && tb_cycle < hold_end[side];
    endfunction

    function void sample(int side, virtual jsl_tb_apb_if vif);
      string who = $sformatf("rate hook %s", side_name(side));
      logic [18:0] payload = {vif.rate_qpn, vif.rate_path, vif.rate_kind};
      jsl_tb_rate_event e;
      if (vif.rst_n !== 1'b1) begin
        waiting[side] = 0;
        return;
      end
      if (waiting[side] && vif.rate_valid !== 1'b1) tb_fail(who, "rate_valid dropped before rate_ready");
      if (waiting[side] && payload !== waiting_event[side]) tb_fail(who, "event changed while waiting for rate_ready");
      if (vif.rate_valid === 1'b1 && vif.rate_kind === 2'd3) tb_fail(who, "event of kind 3");
      if (vif.rate_valid === 1'b1 && vif.rate_ready === 1'b1) begin
        e = new();
        e.qpn = int'(vif.rate_qpn);
        e.path = int'(vif.rate_path);
        e.kind = int'(vif.rate_kind);
        e.t = tb_cycle;
        events[side].push_back(e);
      end
      waiting[side] = vif.rate_valid === 1'b1 && vif.rate_ready !== 1'b1;
      waiting_event[side] = payload;
    endfunction

    function int count(int side, int kind, int qpn = -1, int path = -1);
      int n = 0;
      foreach (events[side][i]) begin
        jsl_tb_rate_event e = events[side][i];
        if (e.kind == kind && (qpn < 0 || e.qpn == qpn) && (path < 0 || e.path == path)) n++;
      end
      return n;
    endfunction
  endclass

  // APB MANAGER
  class jsl_tb_apb;
    virtual jsl_tb_apb_if vif;
    semaphore lock;
    int side;

    function new(int side);
      this.side = side;
      lock = new(1);
    endfunction

    task access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit err);
      int waited = 0;
      lock.get();
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? 4'hF : 4'h0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        if (++waited > 20000) tb_fail($sformatf("APB %s", side_name(side)), $sformatf("no pready at 0x%04x", addr));
      end
      rdata = vif.prdata;
      err = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      lock.put();
    endtask

    task write(bit [15:0] addr, bit [31:0] data);
      bit [31:0] rdata;
      bit err;
      access(1, addr, data, rdata, err);
      if (err) tb_fail($sformatf("APB %s", side_name(side)), $sformatf("pslverr on write to 0x%04x", addr));
    endtask

    task read(bit [15:0] addr, output bit [31:0] data);
      bit err;
      access(0, addr, 0, data, err);
      if (err) tb_fail($sformatf("APB %s", side_name(side)), $sformatf("pslverr on read of 0x%04x", addr));
    endtask
  endclass

  // REFERENCE MODEL OF TRANSPORT AND HOST MEMORY
  class jsl_tb_model extends jsl_tb_observer;
    jsl_tb_mem mem[2];  // what the host ports hold
    jsl_tb_mem gold[2];  // what they must hold
    jsl_tb_xmap xmap[2];
    jsl_tb_cfg cfg;
    jsl_tb_qp qps[2][int];
    jsl_tb_qp cq_owner[2][int];  // CQs still draining for an earlier incarnation of their QP, by CQ
    jsl_tb_cq cqs[2][int];
    jsl_tb_msg msgs[$];
    jsl_tb_msg by_msn[longint];  // side, QPN and MSN of the requester
    int pending_cqes;
    longint unsigned seen_bytes[2];
    longint unsigned cqe_count;
    longint unsigned cqe_lat_max;
    longint unsigned cqe_lat_count;
    // goodput trace of newly placed bytes at one side
    int trace_side = -1;
    bit trace_marked;  // only the bytes of messages marked traced
    longint unsigned traced_bytes;
    longint unsigned trace_total;
    longint unsigned t_lo;
    longint unsigned t_hi;

    function new();
      for (int s = 0; s < 2; s++) begin
        mem[s] = new();
        gold[s] = new();
        xmap[s] = new();
      end
    endfunction

    function void clear_traffic();
      for (int s = 0; s < 2; s++) begin
        xmap[s] = new();
        qps[s].delete();
        cq_owner[s].delete();
        cqs[s].delete();
      end
      msgs.delete();
      by_msn.delete();
      pending_cqes = 0;
    endfunction

    function void expect_bytes(int side, addr_t addr, int len, int owner);
      jsl_tb_xpage p;
      for (int i = 0; i < len; i++) begin
        p = xmap[side].page(addr + addr_t'(i), 1);
        p.expect_byte[addr[11:0]+i[11:0]] = 1;
        p.seen[addr[11:0]+i[11:0]] = 0;
        p.acked[addr[11:0]+i[11:0]] = 0;
        p.owner[addr[11:0]+i[11:0]] = owner;
      end
    endfunction

    function void mark_cq(int side, jsl_tb_cq cq);
      jsl_tb_xpage p;
      int bytes = CQE_BYTES << cq.log2;
      for (int off = 0; off < bytes; off += 4096) begin
        p = xmap[side].page(cq.base + addr_t'(off), 1);
        p.kind = XP_CQ;
        p.cq = cq.index;
      end
    endfunction

    virtual function void on_wbeat(int side, addr_t beat_addr, logic [AXI_DW-1:0] data, logic [AXI_SW-1:0] strb);
      string who = $sformatf("host %s write", side_name(side));
      jsl_tb_xpage p = xmap[side].page(beat_addr, 0);
      bit [7:0] value;
      bit [7:0] want;
      int off;
      if (strb == '0) return;
      if (p == null)
        tb_fail(who, $sformatf("write to 0x%0h, where no byte is expected (strobes 0x%0h)", beat_addr, strb));
      if (p.kind == XP_CQ) begin
        for (int k = 0; k < AXI_SW / CQE_BYTES; k++) begin
          logic [CQE_BYTES-1:0] group = strb[CQE_BYTES*k+:CQE_BYTES];
          if (group == '0) continue;
          if (group != '1) tb_fail(who, $sformatf("partial CQE write at 0x%0h", beat_addr + addr_t'(CQE_BYTES * k)));
          on_cqe(side, p.cq, beat_addr + addr_t'(CQE_BYTES * k), data[8*CQE_BYTES*k+:8*CQE_BYTES]);
        end
        return;
      end
      for (int i = 0; i < AXI_SW; i++) begin
        if (!strb[i]) continue;
        off = int'(beat_addr[11:0]) + i;
        value = data[8*i+:8];
        if (!p.expect_byte[off])
          tb_fail(who, $sformatf("byte 0x%02x written to 0x%0h, outside every predicted region", value,
                                 beat_addr + addr_t'(i)));
        want = gold[side].rd(beat_addr + addr_t'(i));
        if (value != want)
          tb_fail(who, $sformatf("byte at 0x%0h is 0x%02x, expected 0x%02x (%s)", beat_addr + addr_t'(i), value, want,
                                 msgs[p.owner[off]].describe()));
        if (p.seen[off])
          tb_fail(who, $sformatf("byte at 0x%0h written a second time (%s)", beat_addr + addr_t'(i),
                                 msgs[p.owner[off]].describe()));
        if (msgs[p.owner[off]].released)
          tb_fail(who, $sformatf("byte at 0x%0h written %0d cycles after the buffer was released (%s)",
                                 beat_addr + addr_t'(i), tb_cycle - msgs[p.owner[off]].t_released,
                                 msgs[p.owner[off]].describe()));
        begin
          p.seen[off] = 1;
          msgs[p.owner[off]].bytes_seen++;
          seen_bytes[side]++;
          if (side == trace_side && !trace_marked) begin
            if (seen_bytes[side] == trace_total / 10) t_lo = tb_cycle;
            if (seen_bytes[side] == trace_total - trace_total / 10) t_hi = tb_cycle;
          end
          if (side == trace_side && trace_marked && msgs[p.owner[off]].traced) begin
            traced_bytes++;
            if (traced_bytes == trace_total / 10) t_lo = tb_cycle;
            if (traced_bytes == trace_total - trace_total / 10) t_hi = tb_cycle;
          end
        end
      end
    endfunction

    virtual function void on_bresp(int side, jsl_tb_wburst burst);
      jsl_tb_xpage p;
      jsl_tb_msg m;
      int off;
      if (burst.err) return;
      foreach (burst.byte_addr[i]) begin
        p = xmap[side].page(burst.byte_addr[i], 0);
        if (p == null || p.kind != XP_DATA) continue;
        off = int'(burst.byte_addr[i][11:0]);
        if (!p.expect_byte[off]) continue;
        m = msgs[p.owner[off]];
        if (m.released)
          tb_fail($sformatf("host %s write response", side_name(side)),
                  $sformatf("byte at 0x%0h lands %0d cycles after the buffer was released (%s)", burst.byte_addr[i],
                            tb_cycle - m.t_released, m.describe()));
        m.t_landed = tb_cycle;
        if (p.acked[off]) continue;
        p.acked[off] = 1;
        m.bytes_acked++;
        if (m.bytes_acked == m.len) m.t_done = tb_cycle;
      end
    endfunction

    // CQE writes on the two managers may be accepted in any order, so a CQE that comes ahead of earlier
    // entries on the other manager waits until they have been taken. On one manager the order is kept.
    function void on_cqe(int side, int cq_index, addr_t addr, logic [8*CQE_BYTES-1:0] raw);
      jsl_tb_cq cq = cqs[side][cq_index];
      int size = 1 << cq.log2;
      int ahead = (int'((addr - cq.base) / CQE_BYTES) - cq.wr_count) & (size - 1);
      if (ahead != 0) begin
        for (int n = cq.wr_count; n < cq.wr_count + ahead; n++) begin
          addr_t missing = cq.base + addr_t'((n & (size - 1)) * CQE_BYTES);
          if (!cq.early.exists(n) && missing[cfg.steer_bit] == addr[cfg.steer_bit]) begin
            take_cqe(side, cq_index, addr, raw);
            return;
          end
        end
        cq.early[cq.wr_count+ahead] = raw;
        cq.early_addr[cq.wr_count+ahead] = addr;
        return;
      end
      take_cqe(side, cq_index, addr, raw);
      while (cq.early.exists(cq.wr_count)) begin
        int n = cq.wr_count;
        take_cqe(side, cq_index, cq.early_addr[n], cq.early[n]);
        cq.early.delete(n);
        cq.early_addr.delete(n);
      end
    endfunction

    function void take_cqe(int side, int cq_index, addr_t addr, logic [8*CQE_BYTES-1:0] raw);
      string who = $sformatf("CQE on %s CQ %0d", side_name(side), cq_index);
      cqe_t c = raw;
      jsl_tb_cq cq = cqs[side][cq_index];
      jsl_tb_qp qp;
      jsl_tb_msg m;
      bit recv = c.flags[CQE_FLAG_RECV];
      int slot = int'((addr - cq.base) / CQE_BYTES);
      int want_slot = cq.wr_count & ((1 << cq.log2) - 1);
      bit want_phase = ((cq.wr_count >> cq.log2) & 1) == 0;
      longint unsigned ref_t;
      string got = $sformatf("qpn %0d msn %0d op %0d status %0d len %0d flags 0x%02x gen %0d", c.qpn, c.msn,
                             c.opcode, c.status, c.byte_len, c.flags, c.gen);

      if (slot != want_slot) tb_fail(who, $sformatf("written at slot %0d, expected slot %0d (%s)", slot, want_slot, got));
      if (c.flags[CQE_FLAG_PHASE] != want_phase)
        tb_fail(who, $sformatf("phase %0d, expected %0d on pass %0d (%s)", c.flags[CQE_FLAG_PHASE], want_phase,
                               cq.wr_count >> cq.log2, got));
      if (cq_owner[side].exists(cq_index) && cq_owner[side][cq_index].qpn == int'(c.qpn)) begin
        qp = cq_owner[side][cq_index];
      end else begin
        if (!qps[side].exists(int'(c.qpn))) tb_fail(who, $sformatf("names an unknown QP (%s)", got));
        qp = qps[side][int'(c.qpn)];
      end
      if ((recv ? qp.recv_cq : qp.send_cq) != cq_index)
        tb_fail(who, $sformatf("QP %0d posts its %s CQEs to CQ %0d (%s)", qp.qpn, recv ? "receive" : "send",
                               recv ? qp.recv_cq : qp.send_cq, got));
      if (recv ? qp.exp_recv.size() == 0 : qp.exp_send.size() == 0)
        tb_fail(who, $sformatf("no %s CQE expected (%s)", recv ? "receive" : "send", got));
      m = recv ? qp.exp_recv.pop_front() : qp.exp_send.pop_front();
      begin
        string want = $sformatf("expected %s %s", recv ? "receive CQE of" : "send CQE of", m.describe());
        int status = recv ? m.recv_status : m.send_status;
        if (m.may_fail) begin
          if (qp.failed[recv]) status = ST_FLUSH;
          else if (c.status != 8'(ST_OK)) begin
            status = qp.fail_status;
            qp.failed[recv] = 1;
          end
          if (qp.failed[recv] && qp.fail_status == ST_RETRY) m.retry_limit = 1;
        end
        if (m.retry_limit) status = m.started ? ST_RETRY : ST_FLUSH;
        if (m.any_end && (c.status == 8'(ST_OK) || c.status == 8'(ST_FLUSH) || c.status == 8'(qp.fail_status)))
          status = int'(c.status);
        if (c.msn != 32'(m.msn)) tb_fail(who, $sformatf("%s, seen %s", want, got));
        if (c.opcode != 8'(m.opcode) && !m.unread) tb_fail(who, $sformatf("opcode: %s, seen %s", want, got));
        if (m.unread && status == ST_LOCAL_HOST && (c.opcode != 0 || c.wr_id != 0 || c.byte_len != 0 || c.imm != 0))
          tb_fail(who, $sformatf("WQE never read, so opcode, wr_id, length and immediate must be zero: %s, seen %s",
                                 want, got));
        if (c.status != 8'(status)) tb_fail(who, $sformatf("status %0d: %s, seen %s", status, want, got));
        if (c.gen != qp.gen) tb_fail(who, $sformatf("generation %0d: %s, seen %s", qp.gen, want, got));
        if (m.t_landed == tb_cycle && m.dst_side == side && (recv || m.opcode == OP_READ_REQ))
          tb_fail(who, $sformatf("written in the cycle of a write response to its buffer: %s", want));
        if (status == ST_OK) begin
          if (c.byte_len != 32'(m.len)) tb_fail(who, $sformatf("length: %s, seen %s", want, got));
          if (!recv && c.wr_id != m.wr_id)
            tb_fail(who, $sformatf("wr_id 0x%016h: %s, seen 0x%016h", m.wr_id, want, c.wr_id));
          if (recv && m.opcode == OP_WRITE_IMM && (c.imm != m.imm || !c.flags[CQE_FLAG_IMM]))
            tb_fail(who, $sformatf("immediate 0x%08x: %s, seen 0x%08x", m.imm, want, c.imm));
          if (recv && m.opcode == OP_SEND && c.recv_idx != 32'(m.recv_idx))
            tb_fail(who, $sformatf("receive index %0d: %s, seen %0d", m.recv_idx, want, c.recv_idx));
          if (m.place && m.dst_side == side && m.bytes_acked != m.len)
            tb_fail(who, $sformatf("written after %0d of %0d bytes had their write response: %s", m.bytes_acked,
                                   m.len, want));
        end
      end

      // latency from the last write response, or from the earlier CQE that held this one
      if (recv && m.len > 0 && m.recv_status == ST_OK) begin
        ref_t = m.t_done;
        if (qp.last_cqe_t[1] > ref_t) ref_t = qp.last_cqe_t[1];
        if (tb_cycle - ref_t > cqe_lat_max) cqe_lat_max = tb_cycle - ref_t;
        cqe_lat_count++;
      end
      qp.last_cqe_t[recv] = tb_cycle;
      m.t_cqe[recv] = tb_cycle;
      m.cqe_status[recv] = int'(c.status);

      // a Read's send CQE and a receive CQE hand the target buffer back to software
      if (m.dst_side == side && (recv || m.opcode == OP_READ_REQ)) begin
        m.released = 1;
        m.t_released = tb_cycle;
      end
      if (recv) m.recv_cqe_seen = 1;
      else begin
        m.send_cqe_seen = 1;
        qp.sq_busy--;
      end
      cq.wr_count++;
      cqe_count++;
      pending_cqes--;
    endfunction

    function longint msg_key(int side, int qpn, int msn);
      return (longint'(side) << 48) | (longint'(qpn) << 24) | longint'(msn);
    endfunction

    function jsl_tb_qp sender_of(int side, int dqpn);
      foreach (qps[side][qpn]) if (qps[side][qpn].rqpn == dqpn) return qps[side][qpn];
      return null;
    endfunction

    virtual function int sender_qpn(int side, int dqpn);
      jsl_tb_qp qp = sender_of(side, dqpn);
      return (qp == null) ? -1 : qp.qpn;
    endfunction

    // every egress packet against the message it belongs to, payload included
    virtual function void on_egress(int side, jsl_tb_frame f);
      string who = $sformatf("egress of %s", side_name(side));
      jsl_tb_qp qp = sender_of(side, f.dqpn);
      jsl_tb_qp peer_qp;
      jsl_tb_msg m;
      int pay = f.pay_len();
      int hdr = f.data.size() - 4 - pay;
      int req_side;
      addr_t src;
      if (qp == null) tb_fail(who, $sformatf("packet to QPN %0d, which no local QP sends to: %s", f.dqpn, f.describe()));
      if (f.sport != 32'(sport_of(PATH_W'(f.path), QPN_W'(qp.qpn))))
        tb_fail(who, $sformatf("UDP source port 0x%04x, expected 0x%04x for path %0d of QP %0d", f.sport,
                               sport_of(PATH_W'(f.path), QPN_W'(qp.qpn)), f.path, qp.qpn));
      if (f.data[f.th+TH_OFF_PATH] != 8'(f.path))
        tb_fail(who, $sformatf("header path %0d on source port path %0d", f.data[f.th+TH_OFF_PATH], f.path));
      if (!qp.path_mask[f.path]) tb_fail(who, $sformatf("path %0d outside the mask 0x%08x", f.path, qp.path_mask));
      if (f.opcode <= OP_READ_REQ && by_msn.exists(msg_key(side, qp.qpn, f.msn)))
        by_msn[msg_key(side, qp.qpn, f.msn)].started = 1;
      if (!qps[1-side].exists(f.dqpn)) return;
      peer_qp = qps[1-side][f.dqpn];
      if (f.dgen != ((peer_qp.wire_gen >= 0) ? peer_qp.wire_gen : int'(peer_qp.gen)))
        tb_fail(who, $sformatf("dgen %0d, the peer QP has generation %0d: %s", f.dgen, peer_qp.gen, f.describe()));
      if (f.opcode > OP_READ_RESP) return;

      // the message this packet belongs to
      req_side = (f.opcode == OP_READ_RESP) ? 1 - side : side;
      if (f.opcode == OP_READ_RESP) begin
        if (!by_msn.exists(msg_key(req_side, f.dqpn, f.msn)))
          tb_fail(who, $sformatf("READ_RESP for no posted Read: %s", f.describe()));
        m = by_msn[msg_key(req_side, f.dqpn, f.msn)];
        if (m.opcode != OP_READ_REQ) tb_fail(who, $sformatf("READ_RESP names %s: %s", m.describe(), f.describe()));
        if (f.get24(f.th + TH_OFF_RRESP_TAG + 1) >> 12 != (m.msn & 12'hFFF))
          tb_fail(who, $sformatf("read tag 0x%06x does not carry MSN %0d", f.get24(f.th + TH_OFF_RRESP_TAG + 1), m.msn));
        src = m.remote_va + addr_t'(f.moff);
      end else begin
        if (!by_msn.exists(msg_key(side, qp.qpn, f.msn)))
          tb_fail(who, $sformatf("packet of a message never posted: %s", f.describe()));
        m = by_msn[msg_key(side, qp.qpn, f.msn)];
        if (m.opcode != f.opcode) tb_fail(who, $sformatf("opcode of %s: %s", m.describe(), f.describe()));
        src = m.local_va + addr_t'(f.moff);
        case (f.opcode)
          OP_WRITE, OP_WRITE_IMM, OP_READ_REQ: begin
            if (f.get64(f.th + TH_OFF_VA) != m.remote_va)
              tb_fail(who, $sformatf("va 0x%0h, expected 0x%0h: %s", f.get64(f.th + TH_OFF_VA), m.remote_va, f.describe()));
            if (f.get32(f.th + TH_OFF_RKEY) != m.rkey)
              tb_fail(who, $sformatf("rkey 0x%08x, expected 0x%08x: %s", f.get32(f.th + TH_OFF_RKEY), m.rkey,
                                     f.describe()));
          end
          default: begin
            if (f.get24(f.th + TH_OFF_RECV_IDX + 1) != m.recv_idx)
              tb_fail(who, $sformatf("receive index %0d, expected %0d: %s", f.get24(f.th + TH_OFF_RECV_IDX + 1),
                                     m.recv_idx, f.describe()));
          end
        endcase
        if (f.opcode == OP_WRITE_IMM && f.get32(f.th + TH_OFF_IMM) != m.imm)
          tb_fail(who, $sformatf("immediate 0x%08x, expected 0x%08x: %s", f.get32(f.th + TH_OFF_IMM), m.imm,
                                 f.describe()));
        if (f.opcode == OP_READ_REQ && (f.get24(f.th + TH_OFF_RREQ_TAG + 1) >> 12) != (m.msn & 12'hFFF))
          tb_fail(who, $sformatf("read tag 0x%06x does not carry MSN %0d", f.get24(f.th + TH_OFF_RREQ_TAG + 1), m.msn));
      end
      if (m.loose) return;
      if (f.mlen != longint'(m.len)) tb_fail(who, $sformatf("mlen of %s: %s", m.describe(), f.describe()));
      if (f.opcode == OP_READ_REQ) begin
        if (pay != 0 || f.moff != 0) tb_fail(who, $sformatf("READ_REQ with payload or offset: %s", f.describe()));
        return;
      end
      if (pay > (1 << qp.mtu_log2)) tb_fail(who, $sformatf("payload over the MTU: %s", f.describe()));
      if (f.moff + longint'(pay) > f.mlen) tb_fail(who, $sformatf("payload past mlen: %s", f.describe()));
      if (f.flags[FLAG_LAST] != (f.moff + longint'(pay) == f.mlen))
        tb_fail(who, $sformatf("last flag %0d: %s", f.flags[FLAG_LAST], f.describe()));
      for (int i = 0; i < pay; i++) begin
        if (f.data[hdr+i] != gold[side].rd(src + addr_t'(i)))
          tb_fail(who, $sformatf("payload byte %0d is 0x%02x, expected 0x%02x (source 0x%0h): %s", f.moff + i,
                                 f.data[hdr+i], gold[side].rd(src + addr_t'(i)), src + addr_t'(i), f.describe()));
      end
    endfunction

    function int unplaced();
      int n = 0;
      foreach (msgs[i]) if (msgs[i].place && msgs[i].bytes_acked != msgs[i].len) n++;
      return n;
    endfunction

    function void report_open(int limit);
      int shown = 0;
      foreach (msgs[i]) begin
        jsl_tb_msg m = msgs[i];
        bit open = (m.place && m.bytes_acked != m.len) || !m.send_cqe_seen || (m.recv_cqe && !m.recv_cqe_seen);
        if (open && shown < limit) begin
          $display("  open: %s, %0d of %0d bytes acknowledged, send CQE %0d, receive CQE %0d/%0d", m.describe(),
                   m.bytes_acked, m.place ? m.len : 0, m.send_cqe_seen, m.recv_cqe_seen, m.recv_cqe);
          shown++;
        end
      end
    endfunction

    // every predicted byte is in host memory
    function void check_memory();
      foreach (msgs[i]) begin
        jsl_tb_msg m = msgs[i];
        if (!m.place) continue;
        for (int k = 0; k < m.len; k++) begin
          addr_t a = m.dst_addr + addr_t'(k);
          if (mem[m.dst_side].rd(a) != gold[m.dst_side].rd(a))
            tb_fail("memory check", $sformatf("host %s byte 0x%0h is 0x%02x, expected 0x%02x (%s)",
                                              side_name(m.dst_side), a, mem[m.dst_side].rd(a),
                                              gold[m.dst_side].rd(a), m.describe()));
        end
      end
    endfunction

    // FAILURE OUTCOMES
    function bit not_before(int msn, int first);
      return ((msn - first) & 24'hFF_FFFF) < 24'h80_0000;
    endfunction

    // bytes may still land, with their predicted values
    function void loosen(jsl_tb_msg m);
      m.place = 0;
    endfunction

    function void drop_recv(jsl_tb_msg m);
      jsl_tb_qp peer_qp;
      if (!m.recv_cqe || !qps[m.side].exists(m.qpn)) return;
      if (!qps[1-m.side].exists(qps[m.side][m.qpn].rqpn)) return;
      peer_qp = qps[1-m.side][qps[m.side][m.qpn].rqpn];
      foreach (peer_qp.exp_recv[i]) begin
        if (peer_qp.exp_recv[i] == m) begin
          peer_qp.exp_recv.delete(i);
          pending_cqes--;
          break;
        end
      end
      m.recv_cqe = 0;
    endfunction

    // sends from MSN first on: the first completes with status, the later ones with FLUSH, none is received.
    // At the retry limit every started WQE completes with RETRY and the others with FLUSH.
    function void fail_sends(int side, int qpn, int first, int status);
      jsl_tb_qp qp = qps[side][qpn];
      bit lead = 1;
      foreach (qp.exp_send[i]) begin
        jsl_tb_msg m = qp.exp_send[i];
        if (!not_before(m.msn, first)) continue;
        m.send_status = lead ? status : ST_FLUSH;
        m.retry_limit = (status == ST_RETRY);
        lead = 0;
        loosen(m);
        drop_recv(m);
      end
    endfunction

    // every open send completes OK, or from the first that does not as after its failure
    function void may_fail_sends(int side, int qpn, int status);
      jsl_tb_qp qp = qps[side][qpn];
      qp.fail_status = status;
      foreach (qp.exp_send[i]) begin
        qp.exp_send[i].may_fail = 1;
        loosen(qp.exp_send[i]);
      end
    endfunction

    // open receive messages of a QP in ERROR are abandoned without a CQE
    function void abandon_recvs(int side, int qpn);
      jsl_tb_qp qp = qps[side][qpn];
      while (qp.exp_recv.size() > 0) begin
        jsl_tb_msg m = qp.exp_recv.pop_front();
        m.recv_cqe = 0;
        loosen(m);
        pending_cqes--;
      end
    endfunction

    // a reset forgets every QP, CQ and prediction of one side
    function void clear_side(int side);
      foreach (qps[side][qpn]) pending_cqes -= qps[side][qpn].exp_send.size() + qps[side][qpn].exp_recv.size();
      foreach (msgs[i]) begin
        if (msgs[i].dst_side == side) loosen(msgs[i]);
        if (msgs[i].dst_side == side && msgs[i].side != side) msgs[i].recv_cqe = 0;
      end
      qps[side].delete();
      cqs[side].delete();
      xmap[side] = new();
    endfunction

    // after QP_DESTROY no byte may land in a buffer of the QP
    function void release_qp(int side, int qpn);
      foreach (msgs[i]) begin
        jsl_tb_msg m = msgs[i];
        int target;
        if (m.dst_side != side || m.released) continue;
        if (m.side == side) target = m.qpn;
        else if (qps[m.side].exists(m.qpn)) target = qps[m.side][m.qpn].rqpn;
        else target = -1;
        if (target != qpn) continue;
        m.released = 1;
        m.t_released = tb_cycle;
      end
    endfunction

    // length of the k-th consecutive timeout (from 1) in cycles: doubling from the initial value up to 1 ms
    function longint unsigned timeout_cycles(int timeout_us, int k, int us_cycles);
      longint unsigned us = longint'(timeout_us) << (k - 1);
      if (us > 1000) us = 1000;
      return us * longint'(us_cycles);
    endfunction
  endclass

  // SOFTWARE DRIVER OF ONE INSTANCE
  class jsl_tb_sw;
    int side;
    jsl_tb_apb apb;
    jsl_tb_model model;
    jsl_tb_cfg cfg;
    bit [47:0] mac;
    bit [31:0] ip4;
    bit [127:0] ip6;
    int cq_list[$];
    bit hold_cq[int];  // CQs whose entries software does not return
    bit polling;
    bit [31:0] cnt_snap[CNT_IDS];
    longint unsigned cnt_snap_t[CNT_IDS];
    bit [31:0] arg_shadow[32];  // CMD_ARGn as last written
    bit arg_known[32];
    int cnt_want[int];  // expected counter moves since the snapshot
    addr_t next_buf = DATA_REGION;
    bit [31:0] args[32];

    function new(int side, jsl_tb_apb apb, jsl_tb_model model, jsl_tb_cfg cfg);
      this.side = side;
      this.apb = apb;
      this.model = model;
      this.cfg = cfg;
      mac = 48'h02_00_5E_00_00_0A + 48'(side);
      ip4 = 32'h0A00_0001 + 32'(side);
      ip6 = {96'h2001_0DB8_0000_0000_0000_0000, 32'h0000_0001 + 32'(side)};
    endfunction

    function string who();
      return $sformatf("driver %s", side_name(side));
    endfunction

    task wait_ready(int limit);
      bit [31:0] value;
      for (int i = 0; i < limit; i++) begin
        apb.read(R_STATUS, value);
        if (value[0]) return;
        repeat (64) @(posedge apb.vif.clk);
      end
      tb_fail(who(), "STATUS bit 0 never set after reset");
    endtask

    task init();
      bit [31:0] value;
      apb.read(R_ID, value);
      if (value != ID_VALUE) tb_fail(who(), $sformatf("ID 0x%08x, expected 0x%08x", value, ID_VALUE));
      wait_ready(2000);
      if (RX_RESERVE_SET >= 0) apb.write(R_RX_RESERVE, RX_RESERVE_SET);
      apb.write(R_UDP_DPORT, 4791);
      apb.write(R_MAC_LO, mac[31:0]);
      apb.write(R_MAC_HI, {16'd0, mac[47:32]});
      apb.write(R_IP4, ip4);
      for (int i = 0; i < 4; i++) apb.write(R_IP6_0 + 16'(4 * i), ip6[32*i+:32]);
      apb.write(R_STEER_BIT, cfg.steer_bit);
      apb.write(R_CTRL, 1);
      apb.read(R_MAC_LO, value);
      if (value != mac[31:0]) tb_fail(who(), $sformatf("MAC_LO reads 0x%08x after writing 0x%08x", value, mac[31:0]));
    endtask

    task command(cmd_op_e op, int index, int nargs, output int result, output bit [7:0] gen, input bit lazy = 0);
      bit [31:0] value;
      for (int i = 0; i < nargs; i++) begin
        if (lazy && arg_known[i] && arg_shadow[i] == args[i]) continue;
        apb.write(R_CMD_ARG0 + 16'(4 * i), args[i]);
        arg_shadow[i] = args[i];
        arg_known[i] = 1;
      end
      apb.write(R_CMD, {2'b00, 14'(index), 12'd0, 4'(op)});
      // commands wait for every unit's own sweep after reset, which can take 16k cycles
      for (int i = 0; i < 40000; i++) begin
        apb.read(R_CMD_STATUS, value);
        if (!value[0]) begin
          result = int'(value[7:4]);
          gen = value[15:8];
          return;
        end
      end
      tb_fail(who(), $sformatf("command %s on %0d still busy", op.name(), index));
    endtask

    task command_ok(cmd_op_e op, int index, int nargs, output bit [7:0] gen);
      int result;
      command(op, index, nargs, result, gen);
      if (result != 0) tb_fail(who(), $sformatf("command %s on %0d returned result %0d", op.name(), index, result));
    endtask

    // writes only the arguments that differ from the last ones written, for bulk QP setup
    task command_lazy(cmd_op_e op, int index, int nargs, output bit [7:0] gen);
      int result;
      command(op, index, nargs, result, gen, 1);
      if (result != 0) tb_fail(who(), $sformatf("command %s on %0d returned result %0d", op.name(), index, result));
    endtask

    // argument registers return to zero at reset
    function void forget_args();
      foreach (arg_known[i]) arg_known[i] = 0;
    endfunction

    task mr_write(int index, addr_t base, addr_t len, int pd, int rights, int tag);
      bit [7:0] gen;
      args[0] = {25'd0, 3'(rights), 4'd1};
      args[1] = 32'(tag) & 32'h3FFFF;
      args[2] = 32'(pd) & 32'hFFFF;
      args[3] = base[31:0];
      args[4] = base[63:32];
      args[5] = len[31:0];
      args[6] = {16'd0, len[47:32]};
      command_ok(CMD_MR_WRITE, index, 7, gen);
    endtask

    task peer_write(int index, bit [47:0] peer_mac, bit ipv6, bit [127:0] ip, bit vlan, bit [15:0] tci);
      bit [7:0] gen;
      args[0] = {29'd0, ipv6, vlan, 1'b1};
      args[1] = peer_mac[31:0];
      args[2] = {16'd0, peer_mac[47:32]};
      args[3] = {16'd0, tci};
      for (int i = 0; i < 4; i++) args[4+i] = ip[32*i+:32];
      command_ok(CMD_PEER_WRITE, index, 8, gen);
    endtask

    task cq_write(jsl_tb_cq cq);
      bit [7:0] gen;
      args[0] = {19'd0, 5'(cq.log2), 6'd0, 1'b0, 1'b1};
      args[1] = cq.base[31:0];
      args[2] = cq.base[63:32];
      command_ok(CMD_CQ_WRITE, cq.index, 3, gen);
    endtask

    function void qp_args(jsl_tb_qp qp, qp_state_e state);
      args[0] = {7'd0, 5'(qp.rq_slot_log2), 4'(qp.rq_log2), 4'(qp.sq_log2), 4'(qp.mtu_log2), 1'b0, 3'(qp.max_rd), 1'b0,
                 3'(state)};
      args[1] = {8'd0, 8'(qp.send_cq), 6'd0, 10'(qp.peer)};
      args[2] = {qp.gen, 24'(qp.rqpn)};
      args[3] = {8'(qp.recv_cq), 8'(qp.reorder_us), 16'(MR_PD)};
      args[4] = 32'(qp.timeout_us);
      args[5] = qp.path_mask;
      args[6] = {8'd0, qp.send_psn};
      args[7] = {8'd0, qp.recv_psn};
      args[8] = qp.sq_base[31:0];
      args[9] = qp.sq_base[63:32];
      args[10] = qp.rq_base[31:0];
      args[11] = qp.rq_base[63:32];
      args[12] = {18'(MR_RING), 14'(MR_RING)};
    endfunction

    task qp_query(int qpn, output int state, output bit [7:0] gen);
      bit [31:0] value;
      apb.write(R_QP_QUERY, 32'(qpn));
      apb.read(R_QP_INFO, value);
      state = int'(value[2:0]);
      gen = value[15:8];
    endtask

    // a hardware move to ERROR shows once its command has run, so the state is polled for a while
    task expect_state(int qpn, qp_state_e want, int tries = 64);
      int state;
      bit [7:0] gen;
      for (int i = 0; i < tries; i++) begin
        qp_query(qpn, state, gen);
        if (state == want) return;
        repeat (16) @(posedge apb.vif.clk);
      end
      tb_fail(who(), $sformatf("QP %0d in state %0d, expected %s (%0d)", qpn, state, want.name(), want));
    endtask

    task read_counter(int id, output bit [31:0] value);
      apb.read(R_CNT0 + 16'(4 * id), value);
    endtask

    // COUNTERS AND ERROR RECORDS
    task snapshot_counters();
      for (int id = 0; id < CNT_IDS; id++) begin
        read_counter(id, cnt_snap[id]);
        cnt_snap_t[id] = tb_cycle;
      end
      cnt_want.delete();
    endtask

    function void want_counter(int id, int moves);
      cnt_want[id] = moves;
    endfunction

    task counter_moves(int id, output int moves);
      bit [31:0] value;
      read_counter(id, value);
      moves = int'(value - cnt_snap[id]);
    endtask

    task check_counters();
      int moves;
      foreach (cnt_want[id]) begin
        counter_moves(id, moves);
        if (moves != cnt_want[id])
          tb_fail(who(), $sformatf("counter %0d moved by %0d since the snapshot, expected %0d", id, moves,
                                   cnt_want[id]));
      end
    endtask

    // QP_ERR must hold a valid record of the QP and status, and the read clears valid
    task expect_qp_err(int qpn, int status);
      bit [31:0] value;
      apb.read(R_QP_ERR, value);
      if (!value[31] || int'(value[11:0]) != qpn || int'(value[23:16]) != status)
        tb_fail(who(), $sformatf("QP_ERR 0x%08x, expected valid, QP %0d and status %0d", value, qpn, status));
      apb.read(R_QP_ERR, value);
      if (value[31]) tb_fail(who(), $sformatf("QP_ERR 0x%08x still valid after a read", value));
    endtask

    task expect_cqe_err(int cq, int index);
      bit [31:0] value;
      apb.read(R_CQE_ERR, value);
      if (!value[31] || int'(value[7:0]) != cq || int'(value[23:8]) != index)
        tb_fail(who(), $sformatf("CQE_ERR 0x%08x, expected valid, CQ %0d and entry %0d", value, cq, index));
      apb.read(R_IRQ_STATUS, value);
      if (!value[2]) tb_fail(who(), $sformatf("IRQ_STATUS 0x%08x without the CQE write error bit", value));
      apb.write(R_IRQ_STATUS, 32'h4);
    endtask

    task expect_irq_error(bit want);
      bit [31:0] value;
      apb.read(R_IRQ_STATUS, value);
      if (value[1] != want) tb_fail(who(), $sformatf("IRQ_STATUS 0x%08x, QP error bit expected %0d", value, want));
      if (want) apb.write(R_IRQ_STATUS, 32'h2);
    endtask

    // the flush CQEs can come while the command runs, so the model takes the new generation first
    task modify_error(jsl_tb_qp qp);
      bit [7:0] gen;
      qp_args(qp, QPS_ERROR);
      if (qp.wire_gen < 0) qp.wire_gen = qp.gen;
      qp.gen = qp.gen + 8'd1;
      command_ok(CMD_QP_MODIFY, qp.qpn, 13, gen);
      if (gen != qp.gen)
        tb_fail(who(), $sformatf("QP_MODIFY to ERROR of QP %0d gave generation %0d, expected %0d", qp.qpn, gen, qp.gen));
    endtask

    task destroy(int qpn);
      bit [7:0] gen;
      command_ok(CMD_QP_DESTROY, qpn, 0, gen);
      model.release_qp(side, qpn);
    endtask

    // the next buffer starts on a page of the given host port
    function void align_port(int port);
      addr_t a = {next_buf[63:12], 12'd0} + 64'h1000;
      if (a[cfg.steer_bit] != port[0]) next_buf = next_buf + (addr_t'(1) << cfg.steer_bit);
    endfunction

    function addr_t alloc(int len, int offset);
      addr_t a = {next_buf[63:12], 12'd0} + 64'h1000 + addr_t'(offset);
      next_buf = a + addr_t'(len);
      return a;
    endfunction

    // posts every CQE back to the hardware as it appears
    task poll();
      jsl_tb_cq cq;
      bit [7:0] flags;
      bit want_phase;
      addr_t entry;
      int start;
      polling = 1;
      forever begin
        repeat (8) @(posedge apb.vif.clk);
        foreach (cq_list[i]) begin
          if (!model.cqs[side].exists(cq_list[i]) || hold_cq.exists(cq_list[i])) continue;
          cq = model.cqs[side][cq_list[i]];
          start = cq.ci;
          forever begin
            entry = cq.base + addr_t'((cq.ci & ((1 << cq.log2) - 1)) * CQE_BYTES);
            flags = model.mem[side].rd(entry + 30);
            want_phase = ((cq.ci >> cq.log2) & 1) == 0;
            if ((flags[CQE_FLAG_PHASE] != want_phase && !cq.lost.exists(cq.ci)) || cq.ci >= cq.wr_count) break;
            cq.ci++;
          end
          if (cq.ci != start) apb.write(R_CQ_DB, {1'b0, 7'd0, 8'(cq.index), 16'(cq.ci)});
        end
      end
    endtask
  endclass

  // ENVIRONMENT
  localparam int PREDICT_NONE = 0;  // no byte of the message may be written
  localparam int PREDICT_PLACE = 1;  // every byte must be written
  localparam int PREDICT_ALLOW = 2;  // bytes may be written, with the predicted values

  class jsl_tb_env;
    jsl_tb_cfg cfg;
    virtual jsl_tb_mac_if mac_vif[2];
    virtual jsl_tb_apb_if apb_vif[2];
    virtual jsl_tb_axi_if axi_vif[4];
    jsl_tb_mac mac[2];
    jsl_tb_fabric fabric[2];  // indexed by the transmitting side
    jsl_tb_axi axi[4];
    jsl_tb_apb apb[2];
    jsl_tb_sw sw[2];
    jsl_tb_model model;
    jsl_tb_rate rate;
    int unsigned seed;
    int next_cq[2];
    int epoch;  // rings move to fresh addresses after a reset

    function new(int unsigned seed);
      this.seed = seed;
      cfg = new();
      model = new();
      model.cfg = cfg;
      rate = new();
    endfunction

    // BUILD AND RUN
    task start();
      int unsigned value;
      if ($value$plusargs("READY_PCT=%d", value)) begin
        cfg.backpressure(value);
        $display("env: ready %0d%%", value);
      end
      if ($value$plusargs("REORDER_DEPTH=%d", value)) cfg.reorder_depth = value;
      if ($value$plusargs("HOST_LAT=%d", value)) cfg.host_lat = value;
      if ($value$plusargs("PATH_JITTER=%d", value)) cfg.path_jitter = value;
      if ($value$plusargs("WATCHDOG=%d", value)) cfg.watchdog = value;
      for (int s = 0; s < 2; s++) begin
        mac[s] = new(s, cfg);
        mac[s].vif = mac_vif[s];
        mac[s].rvif = apb_vif[s];
        fabric[s] = new(s, cfg);
        apb[s] = new(s);
        apb[s].vif = apb_vif[s];
        sw[s] = new(s, apb[s], model, cfg);
      end
      for (int s = 0; s < 2; s++) begin
        mac[s].fabric = fabric[s];
        fabric[s].dst = mac[1-s];
        fabric[s].obs = model;
        fabric[s].src_mac = sw[s].mac;
        fabric[s].dst_mac = sw[1-s].mac;
      end
      for (int p = 0; p < 4; p++) begin
        axi[p] = new($sformatf("host %s port %0d", side_name(p / 2), p % 2), p / 2, p % 2, cfg, model.mem[p/2], model);
        axi[p].vif = axi_vif[p];
        axi[p].rvif = apb_vif[p/2];
      end
      for (int s = 0; s < 2; s++) begin
        apb_vif[s].rst_n <= 1'b0;
        apb_vif[s].psel <= 1'b0;
        apb_vif[s].penable <= 1'b0;
        apb_vif[s].pwrite <= 1'b0;
        apb_vif[s].paddr <= '0;
        apb_vif[s].pwdata <= '0;
        apb_vif[s].pstrb <= '0;
        apb_vif[s].rate_ready <= 1'b1;
      end
      fork
        mac[0].run();
        mac[1].run();
        fabric[0].run();
        fabric[1].run();
        axi[0].run();
        axi[1].run();
        axi[2].run();
        axi[3].run();
        rate_hook();
        watchdog();
      join_none
      repeat (8) @(posedge apb_vif[0].clk);
      for (int s = 0; s < 2; s++) apb_vif[s].rst_n <= 1'b1;
      @(posedge apb_vif[0].clk);
    endtask

    task rate_hook();
      forever begin
        @(posedge apb_vif[0].clk);
        for (int s = 0; s < 2; s++) begin
          rate.sample(s, apb_vif[s]);
          apb_vif[s].rate_ready <= rate.hold(s) ? 1'b0 : chance(cfg.rate_ready_pct);
        end
      end
    endtask

    task watchdog();
      while (tb_cycle < cfg.watchdog) @(posedge apb_vif[0].clk);
      model.report_open(16);
      dump_counters();
      tb_fail("watchdog", $sformatf("test still running after %0d cycles", cfg.watchdog));
    endtask

    task cycles(int n);
      repeat (n) @(posedge apb_vif[0].clk);
    endtask

    // reset of both instances, dropping every traffic state
    // the APB locks stay taken until release_with_access, so no access straddles the reset
    task reset_both(int length);
      for (int s = 0; s < 2; s++) apb[s].lock.get();
      for (int s = 0; s < 2; s++) apb_vif[s].rst_n <= 1'b0;
      @(posedge apb_vif[0].clk);
      for (int s = 0; s < 2; s++) begin
        fabric[s].flush();
        mac[s].flush();
        sw[s].cq_list.delete();
        next_cq[s] = 0;
      end
      epoch++;
      model.clear_traffic();
      repeat (length) @(posedge apb_vif[0].clk);
    endtask

    // leaves reset on both instances with an APB read of ID in the first cycle
    task release_with_access();
      bit [31:0] value[2];
      bit [1:0] done;
      for (int s = 0; s < 2; s++) begin
        apb_vif[s].rst_n <= 1'b1;
        apb_vif[s].psel <= 1'b1;
        apb_vif[s].penable <= 1'b0;
        apb_vif[s].pwrite <= 1'b0;
        apb_vif[s].paddr <= R_ID;
      end
      @(posedge apb_vif[0].clk);
      for (int s = 0; s < 2; s++) apb_vif[s].penable <= 1'b1;
      done = '0;
      for (int waited = 0; done != 2'b11; waited++) begin
        @(posedge apb_vif[0].clk);
        if (waited > 100) tb_fail("reset", "no pready after reset");
        for (int s = 0; s < 2; s++) begin
          if (!done[s] && apb_vif[s].pready === 1'b1) begin
            done[s] = 1;
            value[s] = apb_vif[s].prdata;
            apb_vif[s].psel <= 1'b0;
            apb_vif[s].penable <= 1'b0;
          end
        end
      end
      for (int s = 0; s < 2; s++) begin
        apb[s].lock.put();
        if (value[s] != ID_VALUE)
          tb_fail("reset", $sformatf("ID read in the first cycle after reset on %s gave 0x%08x", side_name(s), value[s]));
      end
    endtask

    // HOST CONFIGURATION
    task setup_host(int s);
      sw[s].init();
      mac[s].live = 1;
      axi[2*s].live = 1;
      axi[2*s+1].live = 1;
      sw[s].mr_write(MR_DATA, DATA_REGION, REGION_LEN, MR_PD, 3'b111, MR_DATA);
      sw[s].mr_write(MR_RING, RQ_REGION, REGION_LEN, MR_PD, 3'b111, MR_RING);
      sw[s].peer_write(0, sw[1-s].mac, 0, {96'd0, sw[1-s].ip4}, 0, 16'd0);
      sw[s].peer_write(1, sw[1-s].mac, 1, sw[1-s].ip6, 1, 16'h0064);
      if (!sw[s].polling)
        fork
          sw[s].poll();
        join_none
    endtask

    task bring_up();
      fork
        setup_host(0);
        setup_host(1);
      join
    endtask

    function jsl_tb_cq new_cq(int s);
      jsl_tb_cq cq = new();
      cq.side = s;
      cq.index = next_cq[s]++;
      cq.base = CQ_REGION + addr_t'(cq.index + 256 * epoch) * 64'h10_0000;
      model.cqs[s][cq.index] = cq;
      model.mark_cq(s, cq);
      return cq;
    endfunction

    function jsl_tb_qp new_qp(int s, int qpn, int rqpn, bit [23:0] send_psn, bit [23:0] recv_psn);
      jsl_tb_qp qp = new();
      qp.side = s;
      qp.qpn = qpn;
      qp.rqpn = rqpn;
      qp.send_psn = send_psn;
      qp.recv_psn = recv_psn;
      qp.sq_base = SQ_REGION + addr_t'(qpn + 4096 * epoch) * 64'h10_0000;
      qp.rq_base = RQ_REGION + addr_t'(qpn + 4096 * epoch) * 64'h400_0000;
      return qp;
    endfunction

    // create, RTR and RTS on both sides, from the QP templates given
    task connect(jsl_tb_qp qa, jsl_tb_qp qb);
      jsl_tb_qp q[2];
      bit [7:0] start_gen[2];
      bit [7:0] gen;
      int state;
      q[0] = qa;
      q[1] = qb;
      for (int s = 0; s < 2; s++) begin
        if (!q[s].cq_given) begin
          jsl_tb_cq scq = new_cq(s);
          jsl_tb_cq rcq = new_cq(s);
          sw[s].cq_write(scq);
          sw[s].cq_write(rcq);
          sw[s].cq_list.push_back(scq.index);
          sw[s].cq_list.push_back(rcq.index);
          q[s].send_cq = scq.index;
          q[s].recv_cq = rcq.index;
        end
        sw[s].qp_query(q[s].qpn, state, start_gen[s]);
        if (state != QPS_NONE)
          tb_fail(sw[s].who(), $sformatf("QP %0d in state %0d before create", q[s].qpn, state));
      end

      // generation each side will have in RTS
      for (int s = 0; s < 2; s++) q[s].gen = start_gen[1-s] + 8'd3;
      for (int s = 0; s < 2; s++) begin
        sw[s].qp_args(q[s], QPS_RESET);
        sw[s].command_ok(CMD_QP_CREATE, q[s].qpn, 13, gen);
        if (gen != start_gen[s] + 8'd1)
          tb_fail(sw[s].who(), $sformatf("create of QP %0d gave generation %0d, expected %0d", q[s].qpn, gen,
                                         start_gen[s] + 8'd1));
      end
      for (int s = 0; s < 2; s++) begin
        sw[s].qp_args(q[s], QPS_RTR);
        sw[s].command_ok(CMD_QP_MODIFY, q[s].qpn, 13, gen);
        if (gen != start_gen[s] + 8'd2)
          tb_fail(sw[s].who(), $sformatf("modify to RTR gave generation %0d, expected %0d", gen, start_gen[s] + 8'd2));
        sw[s].apb.write(R_RQ_DB, {4'd0, 12'(q[s].qpn), 16'(1 << q[s].rq_log2)});
        q[s].rq_pi = 1 << q[s].rq_log2;
      end
      for (int s = 0; s < 2; s++) begin
        sw[s].qp_args(q[s], QPS_RTS);
        sw[s].command_ok(CMD_QP_MODIFY, q[s].qpn, 13, gen);
        if (gen != start_gen[s] + 8'd3)
          tb_fail(sw[s].who(), $sformatf("modify to RTS gave generation %0d, expected %0d", gen, start_gen[s] + 8'd3));
      end

      // each QP object keeps its own generation from here on
      for (int s = 0; s < 2; s++) begin
        q[s].gen = start_gen[s] + 8'd3;
        model.qps[s][q[s].qpn] = q[s];
        sw[s].expect_state(q[s].qpn, QPS_RTS);
      end
    endtask

    // pair with matching PSNs, one QP number on both sides
    task connect_pair(int qpn, bit [23:0] psn_ab, bit [23:0] psn_ba, output jsl_tb_qp qa, output jsl_tb_qp qb);
      qa = new_qp(0, qpn, qpn, psn_ab, psn_ba);
      qb = new_qp(1, qpn, qpn, psn_ba, psn_ab);
      connect(qa, qb);
    endtask

    // POSTING
    function void fill(int s, addr_t addr, int len);
      bit [7:0] value;
      for (int i = 0; i < len; i++) begin
        value = 8'($urandom);
        model.mem[s].wr(addr + addr_t'(i), value);
        model.gold[s].wr(addr + addr_t'(i), value);
      end
    endfunction

    function void copy_gold(int from_side, addr_t from, int to_side, addr_t to, int len);
      for (int i = 0; i < len; i++) model.gold[to_side].wr(to + addr_t'(i), model.gold[from_side].rd(from + addr_t'(i)));
    endfunction

    function void write_wqe(int s, jsl_tb_qp qp, jsl_tb_msg m);
      wqe_t w = '0;
      addr_t slot = qp.sq_base + addr_t'((qp.sq_pi & ((1 << qp.sq_log2) - 1)) * WQE_BYTES);
      w.opcode = 8'(m.opcode);
      w.length = 32'(m.len);
      w.wr_id = m.wr_id;
      w.local_va = m.local_va;
      w.lkey = {18'(MR_DATA), 14'(MR_DATA)};
      w.imm = m.imm;
      w.remote_va = m.remote_va;
      w.rkey = m.rkey;
      for (int i = 0; i < WQE_BYTES; i++) model.mem[s].wr(slot + addr_t'(i), w[8*i+:8]);
      qp.sq_pi++;
      qp.sq_busy++;
    endfunction

    // message prediction and WQE, with src_off and dst_off as the buffer alignments
    // A nonzero local_va takes the place of a fresh source buffer, for tests that pack many small messages.
    task post(output jsl_tb_msg m, input int s, input int qpn, input opcode_e op, input int len,
              input int src_off = 0, input int dst_off = 0, input bit ring = 1, input addr_t remote_va = 0,
              input int mode = PREDICT_PLACE, input bit [31:0] rkey = RKEY_DATA, input addr_t local_va = 0);
      jsl_tb_qp qp = model.qps[s][qpn];
      jsl_tb_qp peer_qp = model.qps[1-s][qp.rqpn];
      int p = 1 - s;
      while (qp.sq_busy >= (1 << qp.sq_log2) - 1) @(posedge apb_vif[0].clk);
      m = new();
      m.id = model.msgs.size();
      m.side = s;
      m.qpn = qpn;
      m.opcode = op;
      m.len = len;
      m.msn = qp.next_msn;
      qp.next_msn = (qp.next_msn + 1) & 24'hFF_FFFF;
      m.imm = $urandom;
      m.wr_id = {$urandom, $urandom};
      m.send_status = ST_OK;
      m.recv_status = ST_OK;
      m.rkey = rkey;
      case (op)
        OP_WRITE, OP_WRITE_IMM, OP_SEND: begin
          m.local_va = (local_va != 0) ? local_va : sw[s].alloc(len, src_off);
          fill(s, m.local_va, len);
          m.dst_side = p;
          if (op == OP_SEND) begin
            m.recv_idx = qp.next_recv_idx++;
            m.dst_addr = peer_qp.rq_base +
                (addr_t'(m.recv_idx & ((1 << peer_qp.rq_log2) - 1)) << peer_qp.rq_slot_log2);
            m.remote_va = 0;
          end else begin
            m.dst_addr = (remote_va != 0) ? remote_va : sw[p].alloc(len, dst_off);
            m.remote_va = m.dst_addr;
          end
          m.recv_cqe = (op != OP_WRITE);
        end
        default: begin
          m.remote_va = (remote_va != 0) ? remote_va : sw[p].alloc(len, dst_off);
          if (remote_va == 0) fill(p, m.remote_va, len);
          m.local_va = sw[s].alloc(len, src_off);
          m.dst_side = s;
          m.dst_addr = m.local_va;
          m.recv_cqe = 0;
        end
      endcase
      model.msgs.push_back(m);
      model.by_msn[model.msg_key(s, qpn, m.msn)] = m;
      if (mode != PREDICT_NONE) begin
        m.place = (len > 0) && (mode == PREDICT_PLACE);
        if (op == OP_READ_REQ) copy_gold(p, m.remote_va, s, m.local_va, len);
        else copy_gold(s, m.local_va, p, m.dst_addr, len);
        model.expect_bytes(m.dst_side, m.dst_addr, len, m.id);
      end
      qp.exp_send.push_back(m);
      model.pending_cqes++;
      if (m.recv_cqe) begin
        peer_qp.exp_recv.push_back(m);
        model.pending_cqes++;
      end
      write_wqe(s, qp, m);
      if (ring) sw[s].apb.write(R_SQ_DB, {4'd0, 12'(qpn), 16'(qp.sq_pi)});
    endtask

    task ring(int s, int qpn);
      jsl_tb_qp qp = model.qps[s][qpn];
      sw[s].apb.write(R_SQ_DB, {4'd0, 12'(qpn), 16'(qp.sq_pi)});
    endtask

    task dump_counters();
      bit [31:0] value;
      for (int s = 0; s < 2; s++) begin
        for (int id = 0; id < CNT_IDS; id++) begin
          sw[s].read_counter(id, value);
          if (value != 0) $display("  counter %s %0d: %0d", side_name(s), id, value);
        end
      end
      $display("  fabric: %0d and %0d frames, %0d and %0d in flight", fabric[0].frames, fabric[1].frames,
               fabric[0].in_flight(), fabric[1].in_flight());
    endtask

    // COMPLETION
    task wait_done(longint unsigned limit = 0);
      longint unsigned deadline = (limit == 0) ? cfg.watchdog : tb_cycle + limit;
      while (model.pending_cqes > 0 || model.unplaced() > 0) begin
        if (tb_cycle >= deadline) begin
          model.report_open(16);
          dump_counters();
          tb_fail("wait_done", $sformatf("%0d CQEs and %0d placements still open", model.pending_cqes,
                                         model.unplaced()));
        end
        repeat (64) @(posedge apb_vif[0].clk);
      end
    endtask

    task finish();
      model.check_memory();
      $display("SUMMARY cycles=%0d cqes=%0d frames_ab=%0d frames_ba=%0d max_overtaken=%0d,%0d", tb_cycle,
               model.cqe_count, fabric[0].frames, fabric[1].frames, fabric[0].max_passed, fabric[1].max_passed);
      $display("TEST PASSED");
      $finish;
    endtask
  endclass

endpackage
