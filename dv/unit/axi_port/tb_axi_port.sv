// Unit testbench of the host port.
module tb_axi_port;
  import jsl_pkg::*;

  localparam longint unsigned WATCHDOG = 200000;
  localparam logic [63:0] CQE_REGION = 64'h0000_0100_0000_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  task automatic fail(string msg);
    errors++;
    $error("%s (cycle %0d)", msg, cycle);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // DUT
  cfg_t cfg;
  jsl_axi_wr_if cqe_wr ();
  jsl_axi_wr_if pay_wr ();
  jsl_axi_rd_if wqe_rd ();
  jsl_axi_rd_if pay_rd ();
  jsl_axi_if axi ();

  jsl_axi_port dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .cqe_wr(cqe_wr),
      .pay_wr(pay_wr),
      .wqe_rd(wqe_rd),
      .pay_rd(pay_rd),
      .axi   (axi)
  );

  // KNOBS
  int awready_pct = 70;
  int wready_pct = 70;
  int arready_pct = 70;
  int b_lat_max = 80;
  int r_lat_max = 80;
  int err_pct = 5;
  bit pay_short = 1'b0;  // one-beat payload bursts

  // PATTERNS
  function automatic logic [AXI_DW-1:0] beat_data(logic [63:0] addr, bit read);
    logic [AXI_DW-1:0] d;
    for (int w = 0; w < AXI_DW / 32; w++) begin
      d[w*32+:32] = addr[31:0] ^ (addr[63:32] * 32'h9e37_79b9) ^ (32'(w) << 20) ^ (read ? 32'h5a5a_0f0f : 0);
    end
    return d;
  endfunction

  // Each burst gets its own address, so the address names it end to end.
  logic [63:0] err_of_addr[logic [63:0]];
  int unsigned next_tag = 1;

  function automatic logic [63:0] tag_addr(int unsigned tag, logic [63:0] region, int beats,
                                           int max_beats);
    logic [11:0] off;
    off = 12'(128 * $urandom_range(0, 32 - beats));
    return region + (64'(tag) << 12) + 64'(off);
  endfunction

  // SUBORDINATE
  typedef struct {
    logic [63:0] addr;
    int beats;
    logic [AXI_IDW-1:0] id;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [AXI_IDW-1:0] id;
    bit err;
  } bresp_t;

  typedef struct {
    longint unsigned due;
    logic [63:0] addr;
    int beats;
    int sent;
    logic [AXI_IDW-1:0] id;
    bit err;
  } rburst_t;

  burst_t aw_q[$];
  bresp_t b_q[$];
  rburst_t r_q[$];
  bit wr_busy[AXI_WR_IDS];
  bit rd_busy[64];
  int w_beat = 0;
  int wr_ids_max = 0;  // most payload write IDs outstanding at once
  int cqe_ids_max = 0;
  int pay_out = 0;
  int cqe_out = 0;
  bit id_cqe[AXI_WR_IDS];
  int rd_ids_max = 0;
  longint unsigned pay_bursts_seen = 0;

  // CQE IDs free since before the AW on the bus was chosen, allowing for the response pipeline
  longint unsigned freed_at[AXI_CQE_IDS];
  longint unsigned aw_first;
  bit aw_held;

  function automatic int reserved_idle();
    int n = 0;
    for (int i = 0; i < AXI_CQE_IDS; i++) n += int'(!wr_busy[i] && freed_at[i] + 4 < aw_first);
    return n;
  endfunction

  // CQE priority monitor: payload bursts finished on AXI while each CQE waits
  longint unsigned cqe_start[$];
  int cqe_pay_ahead[$];
  int cqe_max_ahead = 0;
  longint unsigned cqe_max_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.arready <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.rvalid  <= 1'b0;
    end else begin
      axi.awready <= ($urandom_range(99) < awready_pct);
      axi.arready <= ($urandom_range(99) < arready_pct);

      if (axi.awvalid && !aw_held) aw_first = cycle;
      aw_held = axi.awvalid && !axi.awready;
      if (axi.awvalid && axi.awready) begin
        burst_t b;
        b.addr = axi.awaddr;
        b.beats = int'(axi.awlen) + 1;
        b.id = axi.awid;
        if (wr_busy[axi.awid]) begin
          fail($sformatf("write ID %0d reused before its response", axi.awid));
        end
        if (axi.awsize != 3'd7 || axi.awburst != 2'b01 || b.beats > AXI_WR_MAX_BEATS ||
            (b.addr & 64'hfff) + 128 * b.beats > 4096) begin
          fail($sformatf("bad write burst at %h of %0d beats", b.addr, b.beats));
        end
        wr_busy[axi.awid] = 1'b1;
        aw_q.push_back(b);
        id_cqe[axi.awid] = (b.addr >= CQE_REGION);
        if (id_cqe[axi.awid]) begin
          // a CQE takes a payload ID only while every CQE ID is out
          if (axi.awid >= AXI_CQE_IDS && reserved_idle() != 0) begin
            fail($sformatf("CQE on payload ID %0d with a CQE ID free", axi.awid));
          end
          cqe_out++;
          cqe_ids_max = (cqe_out > cqe_ids_max) ? cqe_out : cqe_ids_max;
        end else begin
          if (axi.awid < AXI_CQE_IDS) begin
            fail($sformatf("payload burst on CQE ID %0d", axi.awid));
          end
          pay_out++;
          wr_ids_max = (pay_out > wr_ids_max) ? pay_out : wr_ids_max;
        end
      end

      if (axi.wvalid && axi.wready) begin
        if (aw_q.size() == 0) begin
          fail("W beat before its AW");
        end else begin
          logic [63:0] a;
          logic [AXI_DW-1:0] exp;
          a   = aw_q[0].addr + 64'(128 * w_beat);
          exp = beat_data(a, 1'b0);
          for (int j = 0; j < AXI_SW; j++) begin
            if (axi.wstrb[j] && axi.wdata[j*8+:8] != exp[j*8+:8]) begin
              fail($sformatf("write data at %h lane %0d", a, j));
              break;
            end
          end
          w_beat++;
          if (axi.wlast != (w_beat == aw_q[0].beats)) begin
            fail("wlast does not match awlen");
          end
          if (w_beat == aw_q[0].beats) begin
            bresp_t r;
            r.due = cycle + longint'($urandom_range(b_lat_max));
            r.id = aw_q[0].id;
            r.err = ($urandom_range(99) < err_pct);
            err_of_addr[aw_q[0].addr] = {63'd0, r.err};
            b_q.push_back(r);
            if (aw_q[0].addr < CQE_REGION) begin
              pay_bursts_seen++;
              foreach (cqe_pay_ahead[k]) begin
                cqe_pay_ahead[k]++;
              end
            end else if (cqe_start.size() != 0) begin
              if (cqe_pay_ahead[0] > cqe_max_ahead) begin
                cqe_max_ahead = cqe_pay_ahead[0];
              end
              if (cycle - cqe_start[0] > cqe_max_wait) begin
                cqe_max_wait = cycle - cqe_start[0];
              end
              void'(cqe_start.pop_front());
              void'(cqe_pay_ahead.pop_front());
            end
            void'(aw_q.pop_front());
            w_beat = 0;
          end
        end
      end

      // The subordinate takes W only behind an AW, which AXI allows.
      axi.wready <= aw_q.size() != 0 && ($urandom_range(99) < wready_pct);

      axi.bvalid <= 1'b0;
      if (b_q.size() != 0) begin
        int pick;
        pick = $urandom_range(b_q.size() - 1);
        if (b_q[pick].due <= cycle) begin
          axi.bvalid <= 1'b1;
          axi.bid <= b_q[pick].id;
          axi.bresp <= b_q[pick].err ? 2'b10 : 2'b00;
          wr_busy[b_q[pick].id] = 1'b0;
          if (b_q[pick].id < AXI_CQE_IDS) freed_at[b_q[pick].id] = cycle;
          if (id_cqe[b_q[pick].id]) begin
            cqe_out--;
          end else begin
            pay_out--;
          end
          b_q.delete(pick);
        end
      end

      if (axi.arvalid && axi.arready) begin
        rburst_t r;
        r.addr = axi.araddr;
        r.beats = int'(axi.arlen) + 1;
        r.id = axi.arid;
        r.sent = 0;
        r.due = cycle + longint'($urandom_range(r_lat_max));
        r.err = ($urandom_range(99) < err_pct);
        if (rd_busy[axi.arid]) begin
          fail($sformatf("read ID %0d reused before its last beat", axi.arid));
        end
        if (axi.arsize != 3'd7 || axi.arburst != 2'b01 || r.beats > AXI_RD_MAX_BEATS ||
            (r.addr & 64'hfff) + 128 * r.beats > 4096) begin
          fail($sformatf("bad read burst at %h of %0d beats", r.addr, r.beats));
        end
        rd_busy[axi.arid] = 1'b1;
        if (rd_busy.sum() with (int'(item)) > rd_ids_max) begin
          rd_ids_max = rd_busy.sum() with (int'(item));
        end
        err_of_addr[r.addr] = {63'd0, r.err};
        r_q.push_back(r);
      end

      // read beats of different bursts interleave
      axi.rvalid <= 1'b0;
      if (r_q.size() != 0) begin
        int pick;
        pick = $urandom_range(r_q.size() - 1);
        if (r_q[pick].due <= cycle) begin
          logic [63:0] a;
          a = r_q[pick].addr + 64'(128 * r_q[pick].sent);
          axi.rvalid <= 1'b1;
          axi.rid <= r_q[pick].id;
          axi.rdata <= beat_data(a, 1'b1);
          axi.rresp <= r_q[pick].err ? 2'b10 : 2'b00;
          r_q[pick].sent++;
          axi.rlast <= (r_q[pick].sent == r_q[pick].beats);
          if (r_q[pick].sent == r_q[pick].beats) begin
            rd_busy[r_q[pick].id] = 1'b0;
            r_q.delete(pick);
          end
        end
      end
    end
  end

  // WRITE CLIENTS
  // Clients drive on the falling edge and read ready a little later, once every client has
  // driven its inputs, because ready depends on them through the arbiters.
  typedef struct {
    logic [63:0] addr;
    int beats;
    logic [31:0] strb_off;
  } wjob_t;

  logic [63:0] cqe_open[logic [63:0]];
  logic [63:0] pay_open[logic [63:0]];
  int cqe_done = 0;
  int pay_done = 0;

  always @(posedge clk) begin
    if (rst_n && cqe_wr.b_valid) begin
      logic [63:0] a;
      a = cqe_wr.b.user;
      if (!cqe_open.exists(a)) begin
        fail($sformatf("CQE response for %h not outstanding", a));
      end else begin
        if (cqe_wr.b.err != err_of_addr[a][0]) begin
          fail("CQE response error flag");
        end
        cqe_open.delete(a);
        cqe_done++;
      end
    end
    if (rst_n && pay_wr.b_valid) begin
      logic [63:0] a;
      a = pay_wr.b.user;
      if (!pay_open.exists(a)) begin
        fail($sformatf("payload response for %h not outstanding", a));
      end else begin
        if (pay_wr.b.err != err_of_addr[a][0]) begin
          fail("payload response error flag");
        end
        pay_open.delete(a);
        pay_done++;
      end
    end
  end

  task automatic cqe_client(int count, int gap);
    for (int n = 0; n < count; n++) begin
      logic [63:0] a;
      int lane;
      repeat ($urandom_range(0, gap)) @(negedge clk);
      a = tag_addr(next_tag++, CQE_REGION, 1, 1);
      lane = 32 * $urandom_range(0, 3);
      cqe_open[a] = a;
      cqe_wr.aw_valid = 1'b1;
      cqe_wr.aw.addr = a;
      cqe_wr.aw.len = '0;
      cqe_wr.aw.user = a;
      cqe_start.push_back(cycle);
      cqe_pay_ahead.push_back(0);
      forever begin
        #2;
        if (cqe_wr.aw_ready) break;
        @(negedge clk);
      end
      @(negedge clk);
      cqe_wr.aw_valid = 1'b0;
      cqe_wr.w_valid  = 1'b1;
      cqe_wr.w.data   = beat_data(a, 1'b0);
      cqe_wr.w.strb   = AXI_SW'({32{1'b1}}) << lane;
      cqe_wr.w.last   = 1'b1;
      forever begin
        #2;
        if (cqe_wr.w_ready) break;
        @(negedge clk);
      end
      @(negedge clk);
      cqe_wr.w_valid = 1'b0;
    end
  endtask

  wjob_t pay_w_q[$];

  task automatic pay_aw_client(int count, int gap);
    for (int n = 0; n < count; n++) begin
      wjob_t j;
      repeat ($urandom_range(0, gap)) @(negedge clk);
      j.beats = ($urandom_range(3) == 0) ? $urandom_range(1, 4) : AXI_WR_MAX_BEATS;
      if (pay_short) begin
        j.beats = 1;
      end
      j.addr = tag_addr(next_tag++, '0, j.beats, AXI_WR_MAX_BEATS);
      pay_open[j.addr] = j.addr;
      pay_wr.aw_valid = 1'b1;
      pay_wr.aw.addr = j.addr;
      pay_wr.aw.len = 8'(j.beats - 1);
      pay_wr.aw.user = j.addr;
      forever begin
        #2;
        if (pay_wr.aw_ready) break;
        @(negedge clk);
      end
      pay_w_q.push_back(j);
      @(negedge clk);
      pay_wr.aw_valid = 1'b0;
    end
  endtask

  task automatic pay_w_client(int count);
    for (int n = 0; n < count; n++) begin
      wjob_t j;
      while (pay_w_q.size() == 0) begin
        @(negedge clk);
      end
      j = pay_w_q.pop_front();
      for (int b = 0; b < j.beats; b++) begin
        pay_wr.w_valid = 1'b1;
        pay_wr.w.data  = beat_data(j.addr + 64'(128 * b), 1'b0);
        pay_wr.w.strb  = '1;
        pay_wr.w.last  = (b == j.beats - 1);
        forever begin
          #2;
          if (pay_wr.w_ready) break;
          @(negedge clk);
        end
        @(negedge clk);
        pay_wr.w_valid = 1'b0;
      end
    end
  endtask

  // READ CLIENTS
  typedef struct {
    logic [63:0] addr;
    int beats;
    int got;
  } rjob_t;

  rjob_t rd_open[2][logic [63:0]];
  int rd_done[2] = '{0, 0};
  int rd_beats[2] = '{0, 0};
  bit rd_err_seen[2][logic [63:0]];

  task automatic check_r(int client, logic valid, axi_r_t r);
    logic [63:0] a;
    if (!rst_n || !valid) begin
      return;
    end
    a = r.user;
    if (!rd_open[client].exists(a)) begin
      fail($sformatf("read beat for %h not outstanding on client %0d", a, client));
      return;
    end
    if (r.data != beat_data(a + 64'(128 * rd_open[client][a].got), 1'b1)) begin
      fail($sformatf("read data of %h beat %0d", a, rd_open[client][a].got));
    end
    if (r.err != err_of_addr[a][0]) begin
      fail("read error flag");
    end
    rd_open[client][a].got++;
    rd_beats[client]++;
    if (r.last != (rd_open[client][a].got == rd_open[client][a].beats)) begin
      fail("read last flag");
    end
    if (r.last) begin
      rd_open[client].delete(a);
      rd_done[client]++;
    end
  endtask

  always @(posedge clk) begin
    check_r(0, wqe_rd.r_valid, wqe_rd.r);
    check_r(1, pay_rd.r_valid, pay_rd.r);
  end

  task automatic rd_client(int client, int count, int gap);
    for (int n = 0; n < count; n++) begin
      rjob_t j;
      repeat ($urandom_range(0, gap)) @(negedge clk);
      j.beats = $urandom_range(1, AXI_RD_MAX_BEATS);
      j.addr = tag_addr(next_tag++, 64'h0000_0200_0000_0000, j.beats, AXI_RD_MAX_BEATS);
      j.got = 0;
      rd_open[client][j.addr] = j;
      if (client == 0) begin
        wqe_rd.ar_valid = 1'b1;
        wqe_rd.ar.addr  = j.addr;
        wqe_rd.ar.len   = 8'(j.beats - 1);
        wqe_rd.ar.user  = j.addr;
        forever begin
          #2;
          if (wqe_rd.ar_ready) break;
          @(negedge clk);
        end
        @(negedge clk);
        wqe_rd.ar_valid = 1'b0;
      end else begin
        pay_rd.ar_valid = 1'b1;
        pay_rd.ar.addr  = j.addr;
        pay_rd.ar.len   = 8'(j.beats - 1);
        pay_rd.ar.user  = j.addr;
        forever begin
          #2;
          if (pay_rd.ar_ready) break;
          @(negedge clk);
        end
        @(negedge clk);
        pay_rd.ar_valid = 1'b0;
      end
    end
  endtask

  // RESET CHECK
  always @(posedge clk) begin
    if (!rst_n && (cqe_wr.aw_ready || pay_wr.aw_ready || cqe_wr.w_ready || pay_wr.w_ready ||
                   wqe_rd.ar_ready || pay_rd.ar_ready)) begin
      fail("client taken during reset");
    end
  end

  task automatic idle_clients();
    cqe_wr.aw_valid = 1'b0;
    cqe_wr.w_valid  = 1'b0;
    pay_wr.aw_valid = 1'b0;
    pay_wr.w_valid  = 1'b0;
    wqe_rd.ar_valid = 1'b0;
    pay_rd.ar_valid = 1'b0;
  endtask

  task automatic drain();
    longint unsigned start;
    start = cycle;
    while (cqe_open.size() != 0 || pay_open.size() != 0 || rd_open[0].size() != 0 ||
           rd_open[1].size() != 0) begin
      @(negedge clk);
      if (cycle - start > 20000) begin
        $fatal(1, "port did not drain: %0d CQE, %0d payload, %0d and %0d reads open",
               cqe_open.size(), pay_open.size(), rd_open[0].size(), rd_open[1].size());
      end
    end
  endtask

  task automatic traffic(int count, int gap);
    fork
      cqe_client(count / 4, gap * 4);
      pay_aw_client(count, gap);
      pay_w_client(count);
      rd_client(0, count / 2, gap);
      rd_client(1, count, gap);
    join
  endtask

  task automatic clear_models();
    aw_q.delete();
    b_q.delete();
    r_q.delete();
    pay_w_q.delete();
    cqe_open.delete();
    pay_open.delete();
    rd_open[0].delete();
    rd_open[1].delete();
    cqe_start.delete();
    cqe_pay_ahead.delete();
    w_beat  = 0;
    pay_out = 0;
    cqe_out = 0;
    for (int i = 0; i < AXI_WR_IDS; i++) begin
      wr_busy[i] = 1'b0;
      rd_busy[i] = 1'b0;
    end
  endtask

  // SEQUENCE
  initial begin
    cfg = '0;
    cfg.steer_bit = 6'd12;
    idle_clients();
    clear_models();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // first cycle after reset: a CQE, a payload burst and both reads
    traffic(4, 0);
    drain();

    // random traffic with backpressure and out-of-order responses
    traffic(600, 3);
    drain();
    $display("random: %0d CQEs, %0d payload bursts, %0d+%0d reads", cqe_done, pay_done, rd_done[0],
             rd_done[1]);

    // long host latency runs every ID out
    b_lat_max   = 600;
    r_lat_max   = 600;
    awready_pct = 100;
    wready_pct  = 100;
    pay_short   = 1'b1;
    traffic(400, 0);
    drain();
    pay_short = 1'b0;
    b_lat_max = 80;
    r_lat_max = 80;
    $display("IDs in use at most: %0d payload writes, %0d CQEs, %0d reads", wr_ids_max,
             cqe_ids_max, rd_ids_max);
    if (wr_ids_max != AXI_WR_IDS - AXI_CQE_IDS || cqe_ids_max < AXI_CQE_IDS ||
        rd_ids_max != AXI_RD_IDS) begin
      fail("the ID pools were never used up");
    end

    // reset in mid-traffic
    fork
      begin
        fork
          traffic(400, 1);
        join_none
        repeat (300) @(negedge clk);
        disable fork;
      end
    join
    rst_n = 1'b0;
    idle_clients();
    repeat (3) @(negedge clk);
    clear_models();
    rst_n = 1'b1;
    traffic(100, 2);
    drain();

    // CQE latency with a ready host and payload at full rate
    awready_pct = 100;
    wready_pct = 100;
    arready_pct = 100;
    cqe_max_wait = 0;
    cqe_max_ahead = 0;
    fork
      cqe_client(100, 20);
      pay_aw_client(800, 0);
      pay_w_client(800);
    join
    drain();
    $display("CQE under payload load: wait %0d cycles at most, %0d payload bursts ahead at most",
             cqe_max_wait, cqe_max_ahead);
    if (cqe_max_ahead > 1) begin
      fail("more than one payload burst went ahead of a waiting CQE");
    end
    if (cqe_max_wait > 24) begin
      fail("CQE waited longer than one payload burst");
    end
    if (rd_beats[0] == 0 || rd_beats[1] == 0 || cqe_done == 0 || pay_done == 0) begin
      fail("a client saw no traffic");
    end

    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
