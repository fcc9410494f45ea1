// Unit testbench of the message completion tracker.
module tb_cmpl;
  import jsl_pkg::*;

  localparam int CNTS = 256;
  localparam int CQS = 8;
  localparam int QPS = 16;
  localparam int CHUNKS = CNTS / 8;
  localparam int NQP = 8;
  localparam int RESERVE = 4;
  localparam int LAT_LIMIT = 48;
  localparam int FULL_CQ = 7;
  localparam int FULL_QP = 7;
  localparam int STEER = 12;
  localparam int WATCHDOG = 400000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  cfg_t cfg;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired");
    end
  end

  // INTERFACES
  jsl_cmd_if cmd ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(bytes_t)) bytes ();
  jsl_stream_if #(.T(msgack_t)) msgack ();
  jsl_stream_if #(.T(msgopen_t)) msgopen ();
  jsl_stream_if #(.T(ctx_op_t)) op_retire ();
  jsl_stream_if #(.T(retire_t)) tx_retire ();
  jsl_stream_if #(.T(chunk_t)) rx_chunk ();
  jsl_event_if #(.T(chunk_t)) rx_chunk_free ();
  jsl_stream_if #(.T(chunk_t)) tx_chunk ();
  jsl_event_if #(.T(chunk_t)) tx_chunk_free ();
  jsl_event_if #(.T(logic [CNT_IDX_W-1:0])) rdtab_clr ();
  jsl_stream_if #(.T(cq_db_t)) cq_db ();
  jsl_event_if #(.T(logic [CQ_W-1:0])) cq_irq ();
  jsl_axi_wr_if cqe_wr[HOST_PORTS] ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();
  jsl_event_if #(.T(cqe_err_t)) cqe_err[HOST_PORTS] ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();
  jsl_event_if #(.T(cnt_id_t)) cq_full ();

  logic place_done;
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_owner ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_owner ();
  logic pool_short;

  jsl_cmpl #(
      .CNTS(CNTS),
      .CQS (CQS),
      .QPS (QPS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd),
      .place_done   (place_done),
      .verdict      (verdict),
      .bytes        (bytes),
      .msgack       (msgack),
      .msgopen      (msgopen),
      .op_retire    (op_retire),
      .tx_retire    (tx_retire),
      .rx_chunk     (rx_chunk),
      .rx_chunk_free(rx_chunk_free),
      .tx_chunk     (tx_chunk),
      .tx_chunk_free(tx_chunk_free),
      .rx_want      (rx_want),
      .tx_want      (tx_want),
      .rx_owner     (rx_owner),
      .tx_owner     (tx_owner),
      .pool_short   (pool_short),
      .rdtab_clr    (rdtab_clr),
      .cq_db        (cq_db),
      .cq_irq       (cq_irq),
      .cqe_wr       (cqe_wr),
      .cqe_err      (cqe_err),
      .cnt          (cnt),
      .cq_full      (cq_full),
      .qp_err       (qp_err)
  );

  // MODEL STATE
  typedef struct {
    bit      valid;
    int      qpn;
    bit      dir;           // 1 send
    int      msn;
    int      gen;
    opcode_e opcode;
    int      mlen;
    int      imm;
    int      recv_idx;
    int      rdjob;
    longint  wr_id;
    int      cnt_idx;
    int      pending;       // bytes not yet handed to the DUT
    int      received;
    bit      acked;
    bit      done;
    int      done_time;
    bit      need_cqe;
    status_e status;
    bit      lat_check;
    bit      retired;
    int      ready_time;
    int      release_time;
    bit      released;
    bit      abandoned;
    bit      hold_data;     // Read whose data never comes
    int      open_time;     // msgopen handshake
  } msg_t;

  typedef struct {
    int cnt_idx;
    int qpn;
    int gen;
    int amount;
    bit err;
    bit send_side;
    int key;
    int not_before;
  } piece_t;

  msg_t msgs[int];
  piece_t pieces[$];
  int gen[NQP];
  bit live[NQP];
  int head[2][NQP];  // next MSN to retire
  int next_open[2][NQP];  // send: next MSN to open
  int rx_opened[NQP][$];  // receive MSNs opened and not retired
  int rx_top[NQP];  // receive MSNs below this have been opened
  int chunk[2][NQP];
  int open_count[2][NQP];
  int ack_next[NQP];
  int cqe_last[2][NQP];
  int total_msgs;
  int retired_total[2];
  int retired_other;  // retirements of QPs other than FULL_QP
  bit retire_stall;  // the context pipeline takes no receive retire event
  int stall_time;  // last cycle of that stall
  chunk_t stash[2][$];  // chunks fetched from the pool and not yet used
  chunk_t free_q[2][$];  // chunks to return
  msgopen_t dq_open[$];  // directed items, sent ahead of random traffic
  msgack_t dq_ack[$];
  verdict_t dq_verdict[$];
  bytes_t dq_bytes[$];

  longint cq_base[CQS];
  int cq_log2[CQS];
  bit cq_on[CQS];
  bit cq_stall[CQS];
  int sw_ci[CQS];
  int issued[CQS];
  cqe_t cq_mem[longint];
  bit db_pending[CQS];
  bit db_storm;  // software repeats doorbells of the CQs that are not stalled every cycle
  bit cq_armed[CQS];
  bit cq_irq_on[CQS];
  int dut_ci[CQS];
  int full_time[CQS];
  int db_rr;
  int rd_pending[int];
  int cqe_count;
  int irq_count;

  axi_req_t aw_queue[HOST_PORTS][$];

  bit traffic;
  bit err_request;
  int err_seen;
  int pool_mode;
  int msg_limit;
  int lat_max;
  string lat_max_at;
  int lat_checked;
  int lat_exempt_until;  // CQEs before this cycle may wait for write IDs
  int stale_sent;
  int noise_sent;
  int quiet_qpn;  // no CQE of this QP is written once the command in flight is done
  bit quiet_on;

  function automatic int key_of(bit dir, int qpn, int msn);
    return (int'(dir) << 30) | (qpn << 24) | (msn & 32'hFFFFFF);
  endfunction

  function automatic int send_cq(int q);
    return (q == FULL_QP) ? FULL_CQ : q % 3;
  endfunction

  function automatic int recv_cq(int q);
    return (q == FULL_QP) ? FULL_CQ : 3 + q % 3;
  endfunction

  function automatic int cq_of(int q, bit dir);
    return dir ? send_cq(q) : recv_cq(q);
  endfunction

  function automatic void fail(string text);
    $display("CQE latencies checked %0d, worst %0d cycles so far (%s)", lat_checked, lat_max, lat_max_at);
    $fatal(1, "[%0d] %s", cycle, text);
  endfunction

  function automatic void clear_model();
    msgs.delete();
    pieces.delete();
    for (int q = 0; q < NQP; q++) begin
      live[q] = 0;
      rx_opened[q].delete();
      rx_top[q]   = 0;
      ack_next[q] = 0;
      for (int d = 0; d < 2; d++) begin
        head[d][q] = 0;
        next_open[d][q] = 0;
        chunk[d][q] = -1;
        open_count[d][q] = 0;
        cqe_last[d][q] = -1;
      end
    end
    for (int d = 0; d < 2; d++) begin
      stash[d].delete();
      free_q[d].delete();
    end
    dq_open.delete();
    dq_ack.delete();
    dq_verdict.delete();
    dq_bytes.delete();
    for (int c = 0; c < CQS; c++) begin
      cq_on[c] = 0;
      cq_stall[c] = 0;
      cq_armed[c] = 0;
      cq_irq_on[c] = 0;
      sw_ci[c] = 0;
      issued[c] = 0;
      dut_ci[c] = 0;
      db_pending[c] = 0;
      full_time[c] = -1000;
    end
    cq_mem.delete();
    rd_pending.delete();
    for (int p = 0; p < HOST_PORTS; p++) begin
      aw_queue[p].delete();
    end
  endfunction

  // Release point of the message before msn: the W beat of the nearest
  // earlier CQE, or the done time of later messages without one; -1 when
  // that W beat has not been seen yet.
  function automatic int release_before(bit dir, int q, int msn);
    int t;
    t = 0;
    for (int m = msn - 1; m >= 0; m--) begin
      int k;
      k = key_of(dir, q, m);
      if (!msgs.exists(k)) break;
      if (msgs[k].need_cqe) begin
        if (!msgs[k].released) return -1;
        return (msgs[k].release_time > t) ? msgs[k].release_time : t;
      end
      if (msgs[k].done_time > t) t = msgs[k].done_time;
    end
    return t;
  endfunction

  function automatic void mark_done(int k);
    if (!msgs[k].done) begin
      msgs[k].done = 1;
      msgs[k].done_time = cycle;
    end
  endfunction

  // COMMANDS
  int done_seen;

  always @(posedge clk) begin
    if (cmd.done) begin
      done_seen <= done_seen + 1;
    end
    quiet_on <= (quiet_qpn >= 0) && (quiet_on || cmd.done);
  end

  // Placement reports each command done a few cycles after it is taken, or after
  // place_hold cycles when a test holds writes outstanding.
  int place_hold;
  int place_left;
  bit place_busy;
  int place_done_time;
  int watch_qpn;

  always @(posedge clk) begin
    place_done <= 1'b0;
    if (!rst_n) begin
      place_busy = 0;
    end else if (cmd.valid && cmd.ready) begin
      place_busy = 1;
      place_left = (place_hold > 0) ? place_hold : $urandom_range(1, 10);
    end else if (place_busy) begin
      if (place_left == 0) begin
        place_done <= 1'b1;
        place_done_time = cycle + 1;
        place_busy = 0;
      end else begin
        place_left--;
      end
    end
  end

  task automatic run_cmd(cmd_t c);
    int count_then;
    cmd.cmd   <= c;
    cmd.valid <= 1'b1;
    @(posedge clk);
    while (!cmd.ready) @(posedge clk);
    count_then = done_seen;
    cmd.valid <= 1'b0;
    while (done_seen == count_then) @(posedge clk);
    repeat (2) @(posedge clk);
    if (done_seen != count_then + 1) fail("command done pulsed more than once");
  endtask

  task automatic cq_write(int c, int log2, bit irq_en);
    cmd_t x;
    x = '0;
    x.op = CMD_CQ_WRITE;
    x.index = MR_IDX_W'(c);
    x.cq.valid = 1'b1;
    x.cq.base = 64'h1000_0000 + 64'(c) * 64'h1000;
    x.cq.log2 = 5'(log2);
    x.cq.irq_en = irq_en;
    run_cmd(x);
    cq_base[c] = x.cq.base;
    cq_log2[c] = log2;
    cq_on[c] = 1;
    cq_irq_on[c] = irq_en;
    cq_armed[c] = 0;
    sw_ci[c] = 0;
    issued[c] = 0;
    dut_ci[c] = 0;
    full_time[c] = -1000;
  endtask

  task automatic qp_cmd(cmd_op_e op, int q, qp_state_e state);
    cmd_t x;
    x = '0;
    x.op = op;
    x.qpn = QPN_W'(q);
    if (op != CMD_QP_ERROR) gen[q] = (gen[q] + 1) & 32'h7F;
    x.gen = GEN_W'(gen[q]);
    x.cfg.state = state;
    x.cfg.send_cq = CQ_W'(send_cq(q));
    x.cfg.recv_cq = CQ_W'(recv_cq(q));
    run_cmd(x);
  endtask

  task automatic bring_up();
    for (int c = 0; c < 6; c++) cq_write(c, 4, 1'b1);
    cq_write(FULL_CQ, 2, 1'b0);
    for (int q = 0; q < NQP; q++) begin
      qp_cmd(CMD_QP_CREATE, q, QPS_RESET);
      qp_cmd(CMD_QP_MODIFY, q, QPS_RTR);
      qp_cmd(CMD_QP_MODIFY, q, QPS_RTS);
      live[q] = 1;
    end
  endtask

  // DRIVERS AND MONITORS
  bytes_t bytes_hold;
  int bytes_key;
  bit bytes_busy;
  bit bytes_stale;
  msgopen_t open_hold;
  bit open_busy;
  msgack_t ack_hold;
  bit ack_busy;
  int verdict_quiet;

  task automatic count_retire(bit dir, int q, int msn, opcode_e opcode, status_e status);
    int k;
    k = key_of(dir, q, msn);
    if (q >= NQP || !msgs.exists(k))
      fail($sformatf("retire of unknown message q%0d d%0d m%0d", q, dir, msn));
    if (msn != head[dir][q])
      fail($sformatf("retire out of order q%0d d%0d m%0d head %0d", q, dir, msn, head[dir][q]));
    if (!msgs[k].done && msgs[k].status != ST_FLUSH)
      fail($sformatf("retire before done q%0d d%0d m%0d", q, dir, msn));
    if (msgs[k].abandoned) fail("retire of an abandoned message");
    if (opcode != msgs[k].opcode) fail("retire opcode");
    if (dir && status != msgs[k].status)
      fail($sformatf("retire status %0d, expected %0d", status, msgs[k].status));
    msgs[k].retired = 1;
    head[dir][q]++;
    retired_total[dir]++;
    if (q != FULL_QP) retired_other++;
    open_count[dir][q]--;
    if (!dir) begin
      for (int i = 0; i < rx_opened[q].size(); i++) begin
        if (rx_opened[q][i] == msn) begin
          rx_opened[q].delete(i);
          break;
        end
      end
    end
  endtask

  function automatic void check_cqe(int c, cqe_t e);
    bit dir;
    int q;
    int m;
    int k;
    dir = !e.flags[CQE_FLAG_RECV];
    q   = int'(e.qpn);
    if (q >= NQP) fail("CQE of unknown QP");
    if (cq_of(q, dir) != c) fail("CQE on the wrong CQ");
    m = cqe_last[dir][q] + 1;
    while (msgs.exists(key_of(dir, q, m)) && !msgs[key_of(dir, q, m)].need_cqe) m++;
    k = key_of(dir, q, m);
    if (!msgs.exists(k)) fail($sformatf("CQE with no expected message q%0d d%0d", q, dir));
    if (int'(e.msn) != m)
      fail($sformatf("CQE order q%0d d%0d msn %0d expected %0d", q, dir, e.msn, m));
    if (int'(e.gen) != msgs[k].gen) fail("CQE gen");
    if (e.opcode != 8'(msgs[k].opcode)) fail("CQE opcode");
    if (int'(e.byte_len) != msgs[k].mlen) fail("CQE byte_len");
    if (e.status != 8'(msgs[k].status))
      fail($sformatf("CQE status %0d expected %0d", e.status, msgs[k].status));
    if (dir) begin
      if (e.wr_id != 64'(msgs[k].wr_id)) fail("CQE wr_id");
      if (e.flags[CQE_FLAG_IMM] || e.imm != 0 || e.recv_idx != 0) fail("send CQE fields");
    end else begin
      if (e.wr_id != 0) fail("receive CQE wr_id");
      if (msgs[k].opcode == OP_WRITE_IMM) begin
        if (!e.flags[CQE_FLAG_IMM] || int'(e.imm) != msgs[k].imm) fail("CQE immediate");
      end else if (e.flags[CQE_FLAG_IMM]) fail("CQE IMM flag");
      if (msgs[k].opcode == OP_SEND && int'(e.recv_idx) != msgs[k].recv_idx) fail("CQE recv_idx");
    end
    if (!msgs[k].done && msgs[k].status != ST_FLUSH) fail("CQE before the message was done");
    cqe_last[dir][q] = m;
    cqe_count++;
  endfunction

  // CQE write sink and host memory
  logic [HOST_PORTS-1:0] aw_rdy;
  logic [HOST_PORTS-1:0] w_rdy;
  int axi_ready_pct;

  logic [HOST_PORTS-1:0] aw_vld;
  logic [HOST_PORTS-1:0] w_vld;
  logic [HOST_PORTS-1:0] b_vld;
  axi_b_t b_out[HOST_PORTS];
  logic [HOST_PORTS-1:0] err_vld;
  cqe_err_t err_at[HOST_PORTS];
  axi_req_t aw_req[HOST_PORTS];
  axi_w_t w_beat[HOST_PORTS];

  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_sink
    assign aw_vld[p]          = cqe_wr[p].aw_valid;
    assign w_vld[p]           = cqe_wr[p].w_valid;
    assign aw_req[p]          = cqe_wr[p].aw;
    assign w_beat[p]          = cqe_wr[p].w;
    assign cqe_wr[p].aw_ready = aw_rdy[p];
    assign cqe_wr[p].w_ready  = w_rdy[p];
    assign cqe_wr[p].b_valid  = b_vld[p];
    assign cqe_wr[p].b        = b_out[p];
    assign err_vld[p]         = cqe_err[p].valid;
    assign err_at[p]          = cqe_err[p].data;
  end

  // Write responses of CQEs, in W order per port, some answered with an error.
  typedef struct {
    int       due;
    axi_req_t aw;
    bit       err;
    cqe_err_t where;
  } bresp_t;

  bresp_t b_q[HOST_PORTS][$];
  cqe_err_t exp_err[HOST_PORTS][$];
  int b_err_pct;
  int b_err_sent;
  int b_err_seen;

  task automatic respond_port(int p);
    if (b_q[p].size() > 0 && b_q[p][0].due <= cycle) begin
      bresp_t r;
      r = b_q[p].pop_front();
      b_vld[p] <= 1'b1;
      b_out[p].user <= r.aw.user;
      b_out[p].err <= r.err;
      if (r.err) begin
        exp_err[p].push_back(r.where);
        b_err_sent++;
      end
    end else begin
      b_vld[p] <= 1'b0;
    end
  endtask

  task automatic check_err_port(int p);
    if (err_vld[p]) begin
      if (exp_err[p].size() == 0) fail("CQE write error reported without an error response");
      else begin
        cqe_err_t e;
        e = exp_err[p].pop_front();
        if (err_at[p] !== e)
          fail($sformatf(
               "CQE write error names CQ %0d slot %0d, expected CQ %0d slot %0d",
               err_at[p].cq,
               err_at[p].index,
               e.cq,
               e.index
               ));
        b_err_seen++;
      end
    end
  endtask

  function automatic int cq_of_addr(longint addr);
    for (int c = 0; c < CQS; c++) begin
      if (cq_on[c] && addr >= cq_base[c] && addr < cq_base[c] + (longint'(32) << cq_log2[c]))
        return c;
    end
    return -1;
  endfunction

  task automatic sink_port(int p, logic aw_hs, axi_req_t aw, logic w_hs, axi_w_t w);
    if (aw_hs) begin
      int c;
      if (aw.len != 0) fail("CQE burst longer than one beat");
      if (aw.addr[STEER] != p[0]) fail("CQE on the wrong host port");
      if (aw.addr[4:0] != 0) fail("CQE not aligned");
      c = cq_of_addr(aw.addr);
      if (c < 0) fail("CQE outside every CQ");
      issued[c]++;
      if (issued[c] - sw_ci[c] > (1 << cq_log2[c])) fail($sformatf("CQ %0d overflow", c));
      aw_queue[p].push_back(aw);
    end
    if (w_hs) begin
      axi_req_t a;
      int lane;
      cqe_t e;
      int k;
      bit dir;
      if (aw_queue[p].size() == 0) fail("W beat before its AW");
      a = aw_queue[p].pop_front();
      lane = int'(a.addr[6:5]);
      if (!w.last) fail("CQE W without last");
      if (w.strb != (AXI_SW'(32'hFFFF_FFFF) << (lane * 32))) fail("CQE strobes");
      e = cqe_t'(w.data >> (lane * 256));
      begin
        bresp_t r;
        int c;
        c = cq_of_addr(a.addr);
        r.due = cycle + $urandom_range(2, 40);
        r.aw = a;
        r.err = ($urandom_range(0, 99) < b_err_pct);
        r.where.cq = CQ_W'(c);
        r.where.index = 16'((a.addr - cq_base[c]) >> 5);
        b_q[p].push_back(r);
      end
      if (watch_qpn >= 0 && int'(e.qpn) == watch_qpn && place_busy)
        fail($sformatf("CQE of QP %0d msn %0d written before placement settled", e.qpn, e.msn));
      if (quiet_on && int'(e.qpn) == quiet_qpn)
        fail($sformatf("CQE of QP %0d msn %0d written after the destroy was done", e.qpn, e.msn));
      cq_mem[a.addr] = e;
      dir = !e.flags[CQE_FLAG_RECV];
      k = key_of(dir, int'(e.qpn), int'(e.msn));
      if (msgs.exists(k)) begin
        int rel;
        msgs[k].release_time = cycle;
        msgs[k].released = 1;
        rel = release_before(dir, int'(e.qpn), int'(e.msn));
        if (msgs[k].lat_check && rel >= 0 && msgs[k].done && cycle >= lat_exempt_until) begin
          int start;
          start = (rel > msgs[k].done_time) ? rel : msgs[k].done_time;
          if (full_time[cq_of(int'(e.qpn), dir)] >= start - LAT_LIMIT) start = cycle;
          if (!dir && (stall_time >= start - LAT_LIMIT)) start = cycle;
          if (cycle - start > LAT_LIMIT) begin
            fail($sformatf(
                 "CQE latency %0d for q%0d d%0d msn %0d done %0d rel %0d",
                 cycle - start,
                 e.qpn,
                 dir,
                 e.msn,
                 msgs[k].done_time,
                 rel
                 ));
          end
          if (cycle - start > lat_max) begin
            lat_max = cycle - start;
            lat_max_at = $sformatf("q%0d d%0d msn %0d at cycle %0d", e.qpn, dir, e.msn, cycle);
          end
          lat_checked++;
        end
      end
    end
  endtask

  // software consumer of the CQ rings

  task automatic consume_cycle();
    for (int c = 0; c < CQS; c++) begin
      longint addr;
      int size;
      int slot;
      if (!cq_on[c]) continue;
      size = 1 << cq_log2[c];
      // the tracker may hold a CQE while its ring looks full
      if (issued[c] - dut_ci[c] >= size - 2) full_time[c] = cycle;
      if (cq_stall[c]) continue;
      slot = sw_ci[c] & (size - 1);
      addr = cq_base[c] + 64'(slot * 32);
      if (cq_mem.exists(addr) && cq_mem[addr].flags[CQE_FLAG_PHASE] == !sw_ci[c][cq_log2[c]]) begin
        check_cqe(c, cq_mem[addr]);
        sw_ci[c]++;
        db_pending[c] = 1;
      end
    end
  endtask

  function automatic bit pick_doorbell(output cq_db_t db);
    db = '0;
    if (db_storm) begin
      for (int i = 0; i < CQS; i++) begin
        int c;
        c = (db_rr + i) % CQS;
        if (cq_on[c] && !cq_stall[c]) begin
          db.cq = CQ_W'(c);
          db.ci = 16'(sw_ci[c]);
          db_pending[c] = 0;
          db_rr = c + 1;
          return 1;
        end
      end
    end
    for (int i = 0; i < CQS; i++) begin
      int c;
      c = (db_rr + i) % CQS;
      if (db_pending[c]) begin
        db.cq = CQ_W'(c);
        db.ci = 16'(sw_ci[c]);
        db.arm = ($urandom_range(0, 3) == 0);
        db_pending[c] = 0;
        db_rr = c + 1;
        return 1;
      end
    end
    return 0;
  endfunction

  // RANDOM MESSAGES
  function automatic opcode_e pick_opcode();
    case ($urandom_range(
        0, 3
    ))
      0: return OP_WRITE;
      1: return OP_WRITE_IMM;
      2: return OP_SEND;
      default: return OP_READ_REQ;
    endcase
  endfunction

  function automatic int pick_len();
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return $urandom_range(1, 64);
      2: return $urandom_range(65, 4096);
      default: return $urandom_range(4097, 12000);
    endcase
  endfunction

  function automatic void add_pieces(int k, bit send_side);
    int left;
    int gap;
    left = msgs[k].mlen;
    gap  = 4;
    while (left > 0) begin
      piece_t pc;
      pc.amount = (left > 4096) ? $urandom_range(1, 4096) : left;
      left -= pc.amount;
      pc.cnt_idx = msgs[k].cnt_idx;
      pc.qpn = msgs[k].qpn;
      pc.gen = msgs[k].gen;
      pc.err = 0;
      pc.send_side = send_side;
      pc.key = k;
      gap += $urandom_range(0, 20);
      pc.not_before = cycle + gap;
      pieces.push_back(pc);
    end
  endfunction

  function automatic msg_t new_msg(int q, bit dir, int m, opcode_e opcode, int mlen);
    msg_t x;
    x = '{default: 0, opcode: OP_WRITE, status: ST_OK};
    x.valid = 1;
    x.qpn = q;
    x.dir = dir;
    x.msn = m;
    x.gen = gen[q];
    x.opcode = opcode;
    x.mlen = mlen;
    x.imm = $urandom;
    x.recv_idx = $urandom_range(0, 32'hFFFFFF);
    x.rdjob = $urandom_range(0, RDJOB_NUM - 1);
    x.wr_id = {$urandom, $urandom};
    x.cnt_idx = chunk[dir][q] * 8 + m % 8;
    x.need_cqe = dir || (opcode == OP_SEND) || (opcode == OP_WRITE_IMM);
    x.status = ST_OK;
    x.lat_check = (q != FULL_QP);
    return x;
  endfunction

  function automatic verdict_t open_verdict(int k);
    verdict_t v;
    v = '0;
    v.kind = CTX_PKT;
    v.decision = VD_ACCEPT;
    v.qpn = QPN_W'(msgs[k].qpn);
    v.gen = GEN_W'(msgs[k].gen);
    v.cnt_idx = CNT_IDX_W'(msgs[k].cnt_idx);
    v.msg_open = 1'b1;
    v.rdjob = RDJOB_W'(msgs[k].rdjob);
    v.desc.th.opcode = msgs[k].opcode;
    v.desc.th.msn = MSN_W'(msgs[k].msn);
    v.desc.th.mlen = 32'(msgs[k].mlen);
    v.desc.th.imm = 32'(msgs[k].imm);
    v.desc.th.recv_idx = 24'(msgs[k].recv_idx);
    return v;
  endfunction

  function automatic msgopen_t open_item(int k);
    msgopen_t o;
    o = '0;
    o.qpn = QPN_W'(msgs[k].qpn);
    o.gen = GEN_W'(msgs[k].gen);
    o.msn = MSN_W'(msgs[k].msn);
    o.cnt_idx = CNT_IDX_W'(msgs[k].cnt_idx);
    o.opcode = msgs[k].opcode;
    o.len = 32'(msgs[k].mlen);
    o.wr_id = 64'(msgs[k].wr_id);
    o.wqe_idx = 16'(msgs[k].msn);
    return o;
  endfunction

  // receive side: a message whose MSN lies in the window opens in any order
  function automatic bit try_rx_open(output verdict_t v);
    int q;
    int m;
    int k;
    q = $urandom_range(0, NQP - 1);
    v = '0;
    if (!live[q]) return 0;
    m = head[0][q] + $urandom_range(0, 7);
    // without traffic only the holes below the highest opened MSN are filled
    if (!traffic && m >= rx_top[q]) return 0;
    k = key_of(0, q, m);
    if (msgs.exists(k)) return 0;
    if (chunk[0][q] < 0) begin
      if (stash[0].size() == 0) return 0;
      chunk[0][q] = int'(stash[0].pop_front());
    end
    msgs[k] = new_msg(q, 0, m, pick_opcode(), pick_len());
    open_count[0][q]++;
    rx_opened[q].push_back(m);
    if (m >= rx_top[q]) rx_top[q] = m + 1;
    if (msgs[k].mlen == 0 || msgs[k].opcode == OP_READ_REQ) begin
      mark_done(k);
    end else begin
      add_pieces(k, 0);
    end
    v = open_verdict(k);
    total_msgs++;
    return 1;
  endfunction

  function automatic verdict_t noise_verdict();
    verdict_t v;
    v = '0;
    v.kind = ($urandom_range(0, 1) == 0) ? CTX_PKT : CTX_RETIRE;
    v.decision = ($urandom_range(0, 1) == 0) ? VD_ACCEPT : VD_DROP;
    v.msg_open = (v.decision == VD_DROP);
    v.qpn = QPN_W'($urandom_range(0, NQP - 1));
    v.cnt_idx = CNT_IDX_W'($urandom_range(0, CNTS - 1));
    v.desc.th.mlen = 32'd5;
    return v;
  endfunction

  function automatic bit try_tx_open(output msgopen_t o);
    int q;
    int m;
    int k;
    q = $urandom_range(0, NQP - 1);
    o = '0;
    if (!live[q]) return 0;
    m = next_open[1][q];
    if (m >= msg_limit || m >= head[1][q] + 8) return 0;
    if (chunk[1][q] < 0) begin
      if (stash[1].size() == 0) return 0;
      chunk[1][q] = int'(stash[1].pop_front());
    end
    k = key_of(1, q, m);
    msgs[k] = new_msg(q, 1, m, pick_opcode(), pick_len());
    next_open[1][q]++;
    open_count[1][q]++;
    o = open_item(k);
    total_msgs++;
    return 1;
  endfunction

  function automatic bit try_ack(output msgack_t a);
    int q;
    q = $urandom_range(0, NQP - 1);
    a = '0;
    if (!live[q] || ack_next[q] >= next_open[1][q]) return 0;
    if ($urandom_range(0, 3) != 0) return 0;
    // an acknowledgment follows the open by at least a packet round trip
    if (msgs[key_of(
            1, q, ack_next[q]
        )].open_time == 0 || cycle < msgs[key_of(
            1, q, ack_next[q]
        )].open_time + 20)
      return 0;
    a.qpn = QPN_W'(q);
    a.gen = GEN_W'(gen[q]);
    a.msn = MSN_W'(ack_next[q]);
    a.status = ($urandom_range(0, 19) == 0) ? ST_REMOTE_INV : ST_OK;
    ack_next[q]++;
    return 1;
  endfunction

  // CYCLE DRIVER
  always @(posedge clk) begin
    if (!rst_n) begin
      verdict.valid <= 1'b0;
      bytes.valid <= 1'b0;
      msgopen.valid <= 1'b0;
      msgack.valid <= 1'b0;
      cq_db.valid <= 1'b0;
      op_retire.ready <= 1'b0;
      tx_retire.ready <= 1'b0;
      rx_chunk.ready <= 1'b0;
      tx_chunk.ready <= 1'b0;
      rx_chunk_free.valid <= 1'b0;
      tx_chunk_free.valid <= 1'b0;
      aw_rdy <= '0;
      w_rdy <= '0;
      b_vld <= '0;
      rx_want.valid <= 1'b0;
      tx_want.valid <= 1'b0;
      for (int p = 0; p < HOST_PORTS; p++) begin
        b_q[p].delete();
        exp_err[p].delete();
      end
      bytes_busy = 0;
      open_busy = 0;
      ack_busy = 0;
      verdict_quiet = 0;
    end else begin
      // handshakes of the cycle that ends now
      for (int p = 0; p < HOST_PORTS; p++) begin
        sink_port(p, aw_vld[p] && aw_rdy[p], aw_req[p], w_vld[p] && w_rdy[p], w_beat[p]);
        check_err_port(p);
        respond_port(p);
      end
      if (cq_irq.valid) begin
        int c;
        c = int'(cq_irq.data);
        if (c >= CQS || !cq_irq_on[c] || !cq_armed[c])
          fail("interrupt from a CQ that was not armed");
        cq_armed[c] = 0;
        irq_count++;
      end
      if (rx_chunk.valid && rx_chunk.ready) begin
        stash[0].push_back(rx_chunk.data);
        if (pool_mode == 4) begin
          if (!rx_owner.valid || int'(rx_owner.data) != take_for[0])
            fail("receive chunk taken for a QP that does not own it");
          got_for[0].push_back(take_for[0]);
          take_for[0] = -1;
        end
      end
      if (tx_chunk.valid && tx_chunk.ready) begin
        stash[1].push_back(tx_chunk.data);
        if (pool_mode == 4) begin
          if (!tx_owner.valid || int'(tx_owner.data) != take_for[1])
            fail("send chunk taken for a QP that does not own it");
          got_for[1].push_back(take_for[1]);
          take_for[1] = -1;
        end
      end
      if (cnt.valid) begin
        if (cnt.data != cnt_id_t'(CNT_CHUNK_WAITS)) fail("count event of another id");
        waits_counted++;
      end
      if (cq_full.valid) begin
        if (cq_full.data != cnt_id_t'(CNT_CQ_FULL)) fail("full CQ event of another id");
        full_counted++;
      end
      rx_want.valid <= 1'b0;
      tx_want.valid <= 1'b0;
      if (want_q[0].size() > 0) begin
        rx_want.valid <= 1'b1;
        rx_want.data  <= QPN_W'(want_q[0].pop_front());
      end
      if (want_q[1].size() > 0) begin
        tx_want.valid <= 1'b1;
        tx_want.data  <= QPN_W'(want_q[1].pop_front());
      end
      if (bytes.valid && bytes.ready) begin
        int k;
        bytes_busy = 0;
        k = bytes_key;
        if (!bytes_stale && msgs.exists(k)) begin
          msgs[k].received += int'(bytes_hold.bytes);
          if (bytes_hold.err) begin
            // The QP would now go to ERROR, so the other write responses of
            // the message must not land on a counter reused by its QP.
            piece_t left[$];
            foreach (pieces[i]) if (pieces[i].key != k) left.push_back(pieces[i]);
            pieces = left;
            err_seen++;
            msgs[k].status = ST_LOCAL_HOST;
            msgs[k].acked  = 1;
            mark_done(k);
          end else if (msgs[k].received == msgs[k].mlen) begin
            if (!msgs[k].dir || msgs[k].acked) mark_done(k);
          end
        end
      end
      if (msgopen.valid && msgopen.ready) begin
        int k;
        open_busy = 0;
        k = key_of(1, int'(open_hold.qpn), int'(open_hold.msn));
        if (msgs.exists(k)) msgs[k].open_time = cycle;
        if (msgs.exists(k) && msgs[k].opcode == OP_READ_REQ && !msgs[k].hold_data) add_pieces(k, 1);
      end
      if (msgack.valid && msgack.ready) begin
        int k;
        ack_busy = 0;
        k = key_of(1, int'(ack_hold.qpn), int'(ack_hold.msn));
        if (msgs.exists(k)) begin
          msgs[k].acked = 1;
          if (ack_hold.status != ST_OK && msgs[k].status == ST_OK) msgs[k].status = ack_hold.status;
          if (msgs[k].opcode != OP_READ_REQ || msgs[k].received == msgs[k].mlen) mark_done(k);
        end
      end
      if (cq_db.valid && cq_db.ready) begin
        dut_ci[int'(cq_db.data.cq)] = int'(cq_db.data.ci);
        if (cq_db.data.arm) cq_armed[int'(cq_db.data.cq)] = 1;
      end
      if (op_retire.valid && op_retire.ready) begin
        ctx_op_t r;
        int q;
        int k;
        r = op_retire.data;
        q = int'(r.qpn);
        if (r.kind != CTX_RETIRE) fail("op_retire kind");
        count_retire(0, q, int'(r.msn), r.opcode, ST_OK);
        k = key_of(0, q, int'(r.msn));
        if (int'(r.gen) != msgs[k].gen) fail("op_retire gen");
        if (r.opcode == OP_READ_REQ && int'(r.rdjob) != msgs[k].rdjob) fail("op_retire rdjob");
        if (open_count[0][q] == 0) begin
          free_q[0].push_back(chunk_t'(chunk[0][q]));
          chunk[0][q] = -1;
        end
      end
      if (tx_retire.valid && tx_retire.ready) begin
        retire_t r;
        int q;
        int k;
        r = tx_retire.data;
        q = int'(r.qpn);
        count_retire(1, q, int'(r.msn), r.opcode, r.status);
        k = key_of(1, q, int'(r.msn));
        if (int'(r.cnt_idx) != msgs[k].cnt_idx) fail("tx_retire cnt_idx");
        if (int'(r.gen) != msgs[k].gen)
          fail($sformatf("tx_retire gen %0d, expected %0d", r.gen, msgs[k].gen));
        if (r.opcode == OP_READ_REQ) begin
          if (!rd_pending.exists(int'(r.cnt_idx))) rd_pending[int'(r.cnt_idx)] = 0;
          rd_pending[int'(r.cnt_idx)]++;
        end
        if (open_count[1][q] == 0 && chunk[1][q] >= 0) begin
          free_q[1].push_back(chunk_t'(chunk[1][q]));
          chunk[1][q] = -1;
        end
      end
      if (rdtab_clr.valid) begin
        if (!rd_pending.exists(int'(rdtab_clr.data)) || rd_pending[int'(rdtab_clr.data)] == 0) begin
          fail("rdtab_clr without its Read retirement");
        end
        rd_pending[int'(rdtab_clr.data)]--;
      end
      if (qp_err.valid) begin
        if (qp_err.data.status != ST_LOCAL_HOST) fail("qp_err status");
        if (!(bytes.valid && bytes.ready && bytes_hold.err) && err_seen == 0)
          fail("unexpected qp_err");
      end
      consume_cycle();

      // next cycle
      rx_chunk_free.valid <= (free_q[0].size() > 0);
      if (free_q[0].size() > 0) rx_chunk_free.data <= free_q[0].pop_front();
      tx_chunk_free.valid <= (free_q[1].size() > 0);
      if (free_q[1].size() > 0) tx_chunk_free.data <= free_q[1].pop_front();

      verdict.valid <= 1'b0;
      if (verdict.hold) verdict_quiet = 0;
      else verdict_quiet++;
      if (verdict_quiet > 0) begin
        verdict_t v;
        if (dq_verdict.size() > 0) begin
          verdict.valid <= 1'b1;
          verdict.data  <= dq_verdict.pop_front();
        end else if ($urandom_range(0, 3) == 0) begin
          if (traffic && $urandom_range(0, 4) == 0) begin
            verdict.valid <= 1'b1;
            verdict.data  <= noise_verdict();
            noise_sent++;
          end else if (try_rx_open(v)) begin
            verdict.valid <= 1'b1;
            verdict.data  <= v;
          end
        end
      end

      if (!bytes_busy && dq_bytes.size() > 0) begin
        bytes_hold  = dq_bytes.pop_front();
        bytes_stale = 1;
        bytes_busy  = 1;
      end else if (!bytes_busy && pieces.size() > 0 && $urandom_range(0, 2) == 0) begin
        int i;
        i = $urandom_range(0, pieces.size() - 1);
        if (pieces[i].not_before <= cycle) begin
          bytes_hold.cnt_idx = CNT_IDX_W'(pieces[i].cnt_idx);
          bytes_hold.qpn = QPN_W'(pieces[i].qpn);
          bytes_hold.gen = GEN_W'(pieces[i].gen);
          bytes_hold.bytes = 13'(pieces[i].amount);
          bytes_hold.err = 1'b0;
          bytes_hold.send_side = pieces[i].send_side;
          if (err_request && !pieces[i].send_side && pieces[i].qpn != FULL_QP &&
              msgs[pieces[i].key].received + pieces[i].amount < msgs[pieces[i].key].mlen) begin
            bytes_hold.err = 1'b1;
            err_request = 0;
            msgs[pieces[i].key].lat_check = 0;
          end
          bytes_key   = pieces[i].key;
          bytes_stale = 0;
          pieces.delete(i);
          bytes_busy = 1;
        end
      end else if (!bytes_busy && traffic && $urandom_range(0, 30) == 0) begin
        // byte event of another generation, to be ignored
        bytes_hold.cnt_idx = CNT_IDX_W'($urandom_range(0, CNTS - 1));
        bytes_hold.qpn = QPN_W'($urandom_range(0, NQP - 1));
        bytes_hold.gen = GEN_W'(8'h80 | $urandom_range(0, 127));
        bytes_hold.bytes = 13'($urandom_range(1, 4096));
        bytes_hold.err = 1'b0;
        bytes_hold.send_side = 1'($urandom_range(0, 1));
        bytes_stale = 1;
        bytes_busy = 1;
        stale_sent++;
      end
      bytes.valid <= bytes_busy;
      bytes.data  <= bytes_hold;

      if (!open_busy && dq_open.size() > 0) begin
        open_hold = dq_open.pop_front();
        open_busy = 1;
      end else if (!open_busy && traffic && $urandom_range(0, 4) == 0) begin
        if (try_tx_open(open_hold)) open_busy = 1;
      end
      msgopen.valid <= open_busy;
      msgopen.data  <= open_hold;

      if (!ack_busy && dq_ack.size() > 0) begin
        ack_hold = dq_ack.pop_front();
        ack_busy = 1;
      end else if (!ack_busy) begin
        if (try_ack(ack_hold)) ack_busy = 1;
      end
      msgack.valid <= ack_busy;
      msgack.data  <= ack_hold;

      if (!cq_db.valid || cq_db.ready) begin
        cq_db_t db;
        cq_db.valid <= pick_doorbell(db);
        cq_db.data  <= db;
      end

      op_retire.ready <= !retire_stall && ($urandom_range(0, 9) < 8);
      tx_retire.ready <= ($urandom_range(0, 9) < 8);
      case (pool_mode)
        1: begin
          rx_chunk.ready <= 1'b0;
          tx_chunk.ready <= 1'b1;
        end
        2: begin
          rx_chunk.ready <= 1'b1;
          tx_chunk.ready <= 1'b0;
        end
        4: begin
          rx_chunk.ready <= rx_owner.valid && (int'(rx_owner.data) == take_for[0]);
          tx_chunk.ready <= tx_owner.valid && (int'(tx_owner.data) == take_for[1]);
        end
        5: begin
          rx_chunk.ready <= 1'b1;
          tx_chunk.ready <= 1'b1;
        end
        default: begin
          rx_chunk.ready <= (stash[0].size() < 3);
          tx_chunk.ready <= (stash[1].size() < 3);
        end
      endcase
      for (int p = 0; p < HOST_PORTS; p++) begin
        aw_rdy[p] <= ($urandom_range(0, 99) < axi_ready_pct);
        w_rdy[p]  <= ($urandom_range(0, 99) < axi_ready_pct);
      end
    end
  end

  // TEST SEQUENCE
  function automatic bit all_retired();
    foreach (msgs[k]) begin
      if (!msgs[k].retired && !msgs[k].abandoned) return 0;
    end
    return pieces.size() == 0;
  endfunction

  function automatic bit all_consumed();
    for (int q = 0; q < NQP; q++) begin
      for (int d = 0; d < 2; d++) begin
        int m;
        m = cqe_last[d][q] + 1;
        while (msgs.exists(
            key_of(1'(d), q, m)
        )) begin
          if (msgs[key_of(1'(d), q, m)].need_cqe && !msgs[key_of(1'(d), q, m)].abandoned) return 0;
          m++;
        end
      end
    end
    return 1;
  endfunction

  task automatic wait_idle(int limit);
    int start;
    start = cycle;
    while (!(all_retired() && all_consumed() && !open_busy && !ack_busy && !bytes_busy)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        foreach (msgs[k]) begin
          if (!msgs[k].retired && !msgs[k].abandoned) begin
            $display(
                "open q%0d d%0d m%0d op %0d len %0d got %0d acked %0d done %0d status %0d head %0d",
                msgs[k].qpn, msgs[k].dir, msgs[k].msn, msgs[k].opcode, msgs[k].mlen,
                msgs[k].received, msgs[k].acked, msgs[k].done, msgs[k].status,
                head[msgs[k].dir][msgs[k].qpn]);
          end
        end
        $display("pieces %0d busy %0d %0d %0d", pieces.size(), open_busy, ack_busy, bytes_busy);
        fail("traffic did not drain");
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic drop_qp_messages(int q);
    msg_t   keep[int];
    piece_t left[$];
    foreach (msgs[kk]) if (msgs[kk].qpn != q) keep[kk] = msgs[kk];
    msgs = keep;
    foreach (pieces[i]) if (pieces[i].qpn != q) left.push_back(pieces[i]);
    pieces = left;
    head[0][q] = 0;
    head[1][q] = 0;
    next_open[1][q] = 0;
    rx_top[q] = 0;
    rx_opened[q].delete();
    open_count[0][q] = 0;
    open_count[1][q] = 0;
    ack_next[q] = 0;
    cqe_last[0][q] = -1;
    cqe_last[1][q] = -1;
  endtask

  task automatic return_chunks(int q);
    for (int d = 0; d < 2; d++) begin
      if (chunk[d][q] >= 0) begin
        free_q[d].push_back(chunk_t'(chunk[d][q]));
        chunk[d][q] = -1;
      end
    end
  endtask

  task automatic take_chunk(bit dir, int q);
    while (chunk[dir][q] < 0 && stash[dir].size() == 0) @(posedge clk);
    if (chunk[dir][q] < 0) chunk[dir][q] = int'(stash[dir].pop_front());
  endtask

  // The pool is swept full, send takes it down to the reserve, receive takes the rest.
  task automatic pool_test();
    bit seen[CHUNKS];
    repeat (CHUNKS * 4 + 50) @(posedge clk);
    if (stash[1].size() != CHUNKS - RESERVE) begin
      fail($sformatf("send took %0d chunks, expected %0d", stash[1].size(), CHUNKS - RESERVE));
    end
    pool_mode = 2;
    repeat (CHUNKS + 20) @(posedge clk);
    if (stash[0].size() != RESERVE)
      fail($sformatf("receive took %0d chunks, expected %0d", stash[0].size(), RESERVE));
    pool_mode = 3;
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < stash[d].size(); i++) begin
        if (seen[int'(stash[d][i])]) fail("chunk handed out twice");
        seen[int'(stash[d][i])] = 1;
      end
    end
    // return every chunk, half through each free port
    for (int i = 0; i < CHUNKS; i++) free_q[i%2].push_back(chunk_t'(i));
    stash[0].delete();
    stash[1].delete();
    repeat (CHUNKS + 10) @(posedge clk);
    pool_mode = 0;
  endtask

  // CHUNK WAITERS
  int take_for[2];
  int got_for[2][$];
  int want_q[2][$];
  int waits_counted;
  int full_counted;  // retirements held by a full CQ

  task automatic expect_grant(bit dir, int q);
    int start;
    start = cycle;
    take_for[dir] = q;
    while (take_for[dir] >= 0) begin
      @(posedge clk);
      if (cycle - start > 200) begin
        fail($sformatf("no %s grant for QP %0d", dir ? "send" : "receive", q));
        take_for[dir] = -1;
      end
    end
  endtask

  task automatic free_chunks(int n);
    for (int i = 0; i < n; i++) begin
      free_q[0].push_back(stash[0].pop_front());
    end
    repeat (n + 10) @(posedge clk);
  endtask

  // RECEIVE RESERVE
  // The send register is loaded under the small reserve, then the reserve is raised and send
  // takes every chunk it is offered, or only a grant when a send waiter queues first, and
  // receive takes the rest. A send allocation is made only while the chunks not given out
  // exceed the reserve.
  localparam int RESERVE_QP = 10;

  task automatic give_back_all();
    pool_mode = 4;
    take_for[0] = -1;
    take_for[1] = -1;
    for (int d = 0; d < 2; d++) begin
      while (stash[d].size() > 0) free_q[d].push_back(stash[d].pop_front());
    end
    repeat (CHUNKS + 20) @(posedge clk);
  endtask

  task automatic reserve_case(int reserve, bit waiter);
    bit seen[CHUNKS];
    int free;
    int sends;
    int mark;
    give_back_all();
    if (rx_owner.valid || tx_owner.valid || pool_short) fail("pool not idle for the reserve test");
    cfg.rx_reserve = 10'(reserve);
    repeat (5) @(posedge clk);

    free  = CHUNKS;
    sends = 0;
    while (free > reserve && (!waiter || sends == 0)) begin
      free--;
      sends++;
    end

    if (waiter) begin
      mark = waits_counted;
      take_for[1] = RESERVE_QP;
      want_q[1] = '{RESERVE_QP};
      repeat (20) @(posedge clk);
      if (waits_counted - mark != 1) fail("send waiter not counted");
    end else begin
      pool_mode = 1;
    end
    repeat (CHUNKS * 4 + 50) @(posedge clk);
    if (stash[1].size() != sends) begin
      fail($sformatf("send took %0d chunks at reserve %0d, expected %0d", stash[1].size(), reserve,
                     sends));
    end

    pool_mode = 2;
    repeat (CHUNKS * 2 + 20) @(posedge clk);
    if (stash[0].size() != CHUNKS - sends) begin
      fail($sformatf("receive took %0d chunks at reserve %0d, expected %0d", stash[0].size(),
                     reserve, CHUNKS - sends));
    end
    for (int d = 0; d < 2; d++) begin
      foreach (stash[d][i]) begin
        if (seen[int'(stash[d][i])]) fail("chunk handed out twice");
        seen[int'(stash[d][i])] = 1;
      end
    end

    // a waiter left at the reserve is served once it is lowered
    cfg.rx_reserve = 10'(RESERVE);
    if (waiter && sends == 0) begin
      give_back_all();
      expect_grant(1, RESERVE_QP);
    end
  endtask

  task automatic reserve_test();
    reserve_case(CHUNKS, 1'b1);
    reserve_case(CHUNKS, 1'b0);
    reserve_case(CHUNKS + 5, 1'b0);
    reserve_case(128, 1'b0);
    reserve_case(1023, 1'b0);
    reserve_case(CHUNKS - 1, 1'b0);
    reserve_case(CHUNKS - 1, 1'b1);
    give_back_all();
    pool_mode = 0;
  endtask

  // QPs outside the traffic model, driven by bare commands
  int bare_gen[QPS];

  task automatic bare_cmd(cmd_op_e op, int q, qp_state_e state);
    cmd_t x;
    x = '0;
    x.op = op;
    x.qpn = QPN_W'(q);
    if (op != CMD_QP_ERROR) bare_gen[q] = (bare_gen[q] + 1) & 32'h7F;
    x.gen = GEN_W'(bare_gen[q]);
    x.cfg.state = state;
    x.cfg.send_cq = CQ_W'(send_cq(q));
    x.cfg.recv_cq = CQ_W'(recv_cq(q));
    run_cmd(x);
  endtask

  task automatic expect_no_grant(bit dir, string what);
    repeat (20) @(posedge clk);
    if (dir ? tx_owner.valid : rx_owner.valid) begin
      fail($sformatf("%s grant to QP %0d %s", dir ? "send" : "receive",
                     dir ? tx_owner.data : rx_owner.data, what));
    end
  endtask

  // A waiter that is reset, destroyed, or for receive moved to ERROR, leaves its queue
  // and is never granted, and a grant it holds passes on at once. Its wants are
  // ignored until the next command, and a send waiter stays through ERROR.
  task automatic waiter_cancel_test();
    int mark;
    int start;
    for (int q = 12; q < 16; q++) begin
      bare_cmd(CMD_QP_CREATE, q, QPS_RESET);
      bare_cmd(CMD_QP_MODIFY, q, QPS_RTR);
      bare_cmd(CMD_QP_MODIFY, q, QPS_RTS);
    end
    pool_mode = 5;
    repeat (CHUNKS + 20) @(posedge clk);
    pool_mode = 4;
    take_for[0] = -1;
    take_for[1] = -1;
    repeat (10) @(posedge clk);
    if (rx_chunk.valid || tx_chunk.valid || pool_short) fail("pool not empty for the cancel test");

    // receive waiters 14, 15 and 12, then 15 destroyed and 12 moved to ERROR
    mark = waits_counted;
    want_q[0] = '{14, 15, 12};
    repeat (20) @(posedge clk);
    bare_cmd(CMD_QP_DESTROY, 15, QPS_NONE);
    want_q[0] = '{15};
    repeat (20) @(posedge clk);
    bare_cmd(CMD_QP_ERROR, 12, QPS_ERROR);
    if (waits_counted - mark != 3)
      fail($sformatf("%0d receive joins counted, expected 3", waits_counted - mark));
    free_chunks(1);
    expect_grant(0, 14);
    free_chunks(1);
    expect_no_grant(0, "after its QP was destroyed or moved to ERROR");
    if (!rx_chunk.valid) fail("receive chunk not offered after the cancelled waiters");
    if (pool_short) fail("pool short with only cancelled waiters");

    // a held receive grant passes on when its QP moves to ERROR
    want_q[0] = '{13, 14};
    repeat (20) @(posedge clk);
    if (!rx_owner.valid || rx_owner.data != QPN_W'(13)) fail("receive grant not given to QP 13");
    start = cycle;
    bare_cmd(CMD_QP_MODIFY, 13, QPS_ERROR);
    expect_grant(0, 14);
    if (cycle - start > 400)
      fail($sformatf("receive grant passed on %0d cycles after the command", cycle - start));

    // send waiters 12 (in ERROR), 15 and 14, then 15 destroyed
    bare_cmd(CMD_QP_CREATE, 15, QPS_RESET);
    bare_cmd(CMD_QP_MODIFY, 15, QPS_RTR);
    bare_cmd(CMD_QP_MODIFY, 15, QPS_RTS);
    mark = waits_counted;
    want_q[1] = '{12, 15, 14};
    repeat (20) @(posedge clk);
    bare_cmd(CMD_QP_DESTROY, 15, QPS_NONE);
    if (waits_counted - mark != 3)
      fail($sformatf("%0d send joins counted, expected 3", waits_counted - mark));
    free_chunks(RESERVE + 3);
    expect_grant(1, 12);
    expect_grant(1, 14);
    expect_no_grant(1, "after its QP was destroyed");
    if (pool_short) fail("pool short after the send waiters were served");

    // a held send grant passes on when its QP is reset
    bare_cmd(CMD_QP_MODIFY, 14, QPS_ERROR);
    want_q[1] = '{14, 13};
    repeat (20) @(posedge clk);
    if (!tx_owner.valid || tx_owner.data != QPN_W'(14)) fail("send grant not given to QP 14");
    start = cycle;
    bare_cmd(CMD_QP_MODIFY, 14, QPS_RESET);
    expect_grant(1, 13);
    if (cycle - start > 400)
      fail($sformatf("send grant passed on %0d cycles after the command", cycle - start));
    repeat (20) @(posedge clk);
    if (pool_short) fail("pool short after the cancel test");
  endtask

  // With the pool empty, refused QPs queue per direction and freed chunks go to them in
  // order. Send waiters are served only above the receive reserve, and a grant that is
  // not taken passes to the next waiter after 2 ms.
  task automatic waiter_test();
    int mark;
    pool_mode = 5;
    repeat (CHUNKS * 3 + 50) @(posedge clk);
    if (stash[0].size() + stash[1].size() != CHUNKS) fail("pool not emptied for the waiter test");
    if (pool_short) fail("pool short without waiters");

    // without a reserve the send register may hold the last chunk, and receive takes it over
    cfg.rx_reserve = '0;
    pool_mode = 4;
    take_for[0] = -1;
    take_for[1] = -1;
    free_chunks(2);
    mark = stash[0].size();
    if (!tx_chunk.valid || !rx_chunk.valid) fail("both registers not loaded");
    pool_mode = 2;
    repeat (10) @(posedge clk);
    if (stash[0].size() - mark != 2) fail("receive did not take the chunk held for send");
    if (tx_chunk.valid) fail("send register still holds a chunk");
    cfg.rx_reserve = 10'(RESERVE);
    pool_mode = 4;
    take_for[0] = -1;
    take_for[1] = -1;
    mark = waits_counted;
    want_q[0] = '{5, 9, 5, 3};
    want_q[1] = '{7, 7, 11};
    repeat (20) @(posedge clk);
    if (waits_counted - mark != 5)
      fail($sformatf("%0d joins counted, expected 5", waits_counted - mark));
    if (!pool_short) fail("pool not short with waiters");

    // receive waiters take chunks of the reserve, send waiters only those above it
    free_chunks(RESERVE);
    expect_grant(0, 5);
    expect_grant(0, 9);
    expect_grant(0, 3);
    repeat (100) @(posedge clk);
    if (tx_owner.valid || tx_chunk.valid) fail("send grant below the receive reserve");
    if (!pool_short) fail("pool not short while send waiters wait");
    free_chunks(4);
    expect_grant(1, 7);
    repeat (50) @(posedge clk);
    if (tx_chunk.valid) fail("send chunk handed out at the reserve");
    free_chunks(1);
    expect_grant(1, 11);
    repeat (20) @(posedge clk);
    if (tx_chunk.valid) fail("send chunk handed out at the reserve");
    if (pool_short) fail("pool short after every waiter was served");

    // an unclaimed grant passes on after 2 ms
    cfg.us_cycles = 10'd2;
    want_q[0] = '{12, 13};
    repeat (10) @(posedge clk);
    if (!rx_owner.valid || rx_owner.data != QPN_W'(12)) fail("grant not given to the first waiter");
    mark = cycle;
    take_for[0] = 13;
    while (take_for[0] >= 0 && cycle - mark < 6000) @(posedge clk);
    if (take_for[0] >= 0) fail("grant never passed to the second waiter");
    else if (cycle - mark < 2000 * 2 - 20)
      fail($sformatf("grant passed on after %0d cycles, before 2 ms", cycle - mark));
    take_for[0] = -1;
    repeat (20) @(posedge clk);
    if (pool_short) fail("pool short after the grant passed on");
    cfg.us_cycles = 10'd0;
    waiter_cancel_test();

    // every chunk back to the pool
    pool_mode = 3;
    for (int d = 0; d < 2; d++) begin
      while (stash[d].size() > 0) free_q[d].push_back(stash[d].pop_front());
    end
    repeat (CHUNKS + 20) @(posedge clk);
    stash[0].delete();
    stash[1].delete();
    pool_mode = 0;
    repeat (CHUNKS + 20) @(posedge clk);
  endtask

  // Flush: open send messages post FLUSH CQEs in order, receive messages are abandoned.
  task automatic flush_test(int q);
    int k;
    int base_msn;
    traffic = 0;
    wait_idle(20000);
    live[q]  = 0;
    base_msn = next_open[1][q];
    take_chunk(1, q);
    // a Read acknowledged without its data, a Write acknowledged, then two
    // messages that are not acknowledged; none has retired, so all four flush
    for (int i = 0; i < 4; i++) begin
      k = key_of(1, q, base_msn + i);
      msgs[k] = new_msg(q, 1, base_msn + i, (i == 0) ? OP_READ_REQ : OP_WRITE, 100 + i);
      msgs[k].hold_data = 1;
      msgs[k].status = ST_FLUSH;
      msgs[k].lat_check = 0;
      next_open[1][q]++;
      open_count[1][q]++;
      dq_open.push_back(open_item(k));
    end
    repeat (50) @(posedge clk);
    for (int i = 0; i < 2; i++) begin
      msgack_t a;
      a = '0;
      a.qpn = QPN_W'(q);
      a.gen = GEN_W'(gen[q]);
      a.msn = MSN_W'(base_msn + i);
      a.status = ST_OK;
      dq_ack.push_back(a);
    end
    ack_next[q] = base_msn + 4;
    // two receive messages without their bytes
    take_chunk(0, q);
    for (int i = 0; i < 2; i++) begin
      int m;
      m = head[0][q] + i;
      k = key_of(0, q, m);
      msgs[k] = new_msg(q, 0, m, OP_SEND, 500);
      msgs[k].abandoned = 1;
      dq_verdict.push_back(open_verdict(k));
    end
    repeat (200) @(posedge clk);
    // the Read's data write fails, which holds it and every later message for the flush
    begin
      bytes_t b;
      k = key_of(1, q, base_msn);
      b = '0;
      b.cnt_idx = CNT_IDX_W'(msgs[k].cnt_idx);
      b.qpn = QPN_W'(q);
      b.gen = GEN_W'(gen[q]);
      b.bytes = 13'd40;
      b.err = 1'b1;
      b.send_side = 1'b1;
      msgs[k].status = ST_LOCAL_HOST;
      msgs[k].done = 1;
      dq_bytes.push_back(b);
    end
    repeat (200) @(posedge clk);
    if (head[1][q] != base_msn) fail("send messages retired before the flush");
    if (!msgs[key_of(1, q, base_msn+1)].done) fail("acknowledged Write not done");
    begin
      cmd_t x;
      int   start;
      x = '0;
      x.op = CMD_QP_ERROR;
      x.qpn = QPN_W'(q);
      x.gen = GEN_W'(gen[q]);
      watch_qpn = q;
      place_hold = 300;
      start = cycle;
      run_cmd(x);
      place_hold = 0;
      watch_qpn  = -1;
      if (place_done_time - start < 300) fail("placement model did not hold the command");
    end
    if (head[1][q] != base_msn + 4) fail("flush did not retire every send message");
    for (int i = 0; i < 4; i++) begin
      if (!msgs[key_of(1, q, base_msn+i)].released) fail("flush done before its CQEs were written");
    end
    // late bytes for the abandoned receive counters are ignored
    for (int i = 0; i < 2; i++) begin
      bytes_t b;
      k = key_of(0, q, head[0][q] + i);
      b = '0;
      b.cnt_idx = CNT_IDX_W'(msgs[k].cnt_idx);
      b.qpn = QPN_W'(q);
      b.gen = GEN_W'(gen[q]);
      b.bytes = 13'd500;
      dq_bytes.push_back(b);
    end
    wait_idle(20000);
    repeat (200) @(posedge clk);
    // the pipeline and the scheduler return their chunks
    return_chunks(q);
    drop_qp_messages(q);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RESET);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RTR);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RTS);
    live[q] = 1;
  endtask

  // RESET while send CQEs of the QP wait behind stalled CQE writes of two
  // other QPs, so their counters are not yet read. The scheduler gives the
  // send chunk back as it takes the command, and every chunk on offer is taken
  // at once, so a chunk the tracker has not finished with would go to another
  // holder while its counters are still to be read.
  task automatic restart_chunk_test(int q);
    int k;
    int base_msn[NQP];
    int ready_pct;
    int fill[3];
    fill = '{5, 6, q};
    traffic = 0;
    wait_idle(20000);
    ready_pct = axi_ready_pct;
    axi_ready_pct = 0;
    foreach (fill[f]) begin
      live[fill[f]] = 0;
      base_msn[fill[f]] = next_open[1][fill[f]];
      take_chunk(1, fill[f]);
      for (int i = 0; i < 6; i++) begin
        k = key_of(1, fill[f], base_msn[fill[f]] + i);
        msgs[k] = new_msg(fill[f], 1, base_msn[fill[f]] + i, OP_WRITE, 100 + i);
        msgs[k].lat_check = 0;
        next_open[1][fill[f]]++;
        open_count[1][fill[f]]++;
        dq_open.push_back(open_item(k));
      end
    end
    repeat (100) @(posedge clk);
    foreach (fill[f]) begin
      for (int i = 0; i < 6; i++) begin
        msgack_t a;
        a = '0;
        a.qpn = QPN_W'(fill[f]);
        a.gen = GEN_W'(gen[fill[f]]);
        a.msn = MSN_W'(base_msn[fill[f]] + i);
        a.status = ST_OK;
        dq_ack.push_back(a);
      end
      ack_next[fill[f]] = base_msn[fill[f]] + 6;
      repeat (30) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    if (head[1][q] != base_msn[q]) fail("a send message retired while CQEs of other QPs could not be written");
    pool_mode = 1;
    fork
      qp_cmd(CMD_QP_MODIFY, q, QPS_RESET);
      begin
        repeat (2) @(posedge clk);
        free_q[1].push_back(chunk_t'(chunk[1][q]));
        chunk[1][q] = -1;
        repeat (300) @(posedge clk);
        axi_ready_pct = ready_pct;
      end
    join
    // the RESET discards what the tracker had not retired, and nothing of the QP retires after it
    for (int i = 0; i < 6; i++) begin
      k = key_of(1, q, base_msn[q] + i);
      if (!msgs[k].retired) msgs[k].abandoned = 1;
    end
    wait_idle(20000);
    $display("[%0d] %0d of 6 send messages retired before the RESET was done", cycle, head[1][q] - base_msn[q]);
    for (int d = 0; d < 2; d++) begin
      while (stash[d].size() > 0) free_q[d].push_back(stash[d].pop_front());
    end
    pool_mode = 0;
    repeat (CHUNKS + 20) @(posedge clk);
    drop_qp_messages(q);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RTR);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RTS);
    foreach (fill[f]) live[fill[f]] = 1;
  endtask

  // Destroy discards every completion of the QP that has not retired. Open send
  // messages, done or not, retire to the scheduler with FLUSH and the new
  // generation but write no CQE, and open receive messages are dropped.
  task automatic destroy_test(int q);
    int flushed;
    int base_msn;
    int k;
    traffic = 1;
    repeat (300) @(posedge clk);
    traffic = 0;
    // three messages are opened below, within the eight of the send window
    begin
      int guard = 0;
      while (next_open[1][q] + 3 > head[1][q] + 8) begin
        @(posedge clk);
        if (++guard > 20000) fail("send window of the QP to destroy did not drain");
      end
    end
    live[q] = 0;
    repeat (300) @(posedge clk);
    base_msn = next_open[1][q];
    take_chunk(1, q);
    // a Read whose data never comes, then two Writes that are acknowledged and
    // so done, but wait behind the Read
    for (int i = 0; i < 3; i++) begin
      k = key_of(1, q, base_msn + i);
      msgs[k] = new_msg(q, 1, base_msn + i, (i == 0) ? OP_READ_REQ : OP_WRITE, 200 + i);
      msgs[k].hold_data = 1;
      next_open[1][q]++;
      open_count[1][q]++;
      dq_open.push_back(open_item(k));
    end
    repeat (50) @(posedge clk);
    for (int i = 1; i < 3; i++) begin
      msgack_t a;
      a = '0;
      a.qpn = QPN_W'(q);
      a.gen = GEN_W'(gen[q]);
      a.msn = MSN_W'(base_msn + i);
      a.status = ST_OK;
      dq_ack.push_back(a);
    end
    repeat (100) @(posedge clk);
    if (!msgs[key_of(1, q, base_msn + 2)].done) fail("acknowledged Write before the destroy not done");
    if (msgs[key_of(1, q, base_msn + 2)].retired) fail("Write behind an open Read retired");
    flushed = 0;
    foreach (msgs[kk]) begin
      if (msgs[kk].qpn == q && !msgs[kk].retired && msgs[kk].dir) begin
        flushed++;
        if (msgs[kk].status == ST_OK) msgs[kk].status = ST_FLUSH;
        msgs[kk].gen = (gen[q] + 1) & 32'h7F;
        msgs[kk].lat_check = 0;
        msgs[kk].need_cqe = 0;
      end
    end
    quiet_qpn = q;
    qp_cmd(CMD_QP_DESTROY, q, QPS_NONE);
    foreach (msgs[kk]) begin
      if (msgs[kk].qpn == q && msgs[kk].dir && !msgs[kk].retired)
        fail("send message of a destroyed QP not retired when the destroy was done");
      if (msgs[kk].qpn == q && !msgs[kk].retired && !msgs[kk].dir) msgs[kk].abandoned = 1;
    end
    begin
      piece_t left[$];
      foreach (pieces[i]) if (pieces[i].qpn != q) left.push_back(pieces[i]);
      pieces = left;
    end
    traffic = 1;
    repeat (500) @(posedge clk);
    traffic = 0;
    wait_idle(20000);
    if (flushed < 3) fail($sformatf("%0d send messages open at the destroy, expected at least 3", flushed));
    $display("[%0d] destroy discarded the completions of %0d send messages", cycle, flushed);
    quiet_qpn = -1;
    return_chunks(q);
    drop_qp_messages(q);
    qp_cmd(CMD_QP_CREATE, q, QPS_RESET);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RTR);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RTS);
    live[q] = 1;
  endtask

  // Destroy while the send CQ is full. The retirement held by the CQ and the
  // one behind it are discarded, and the command needs no room in the CQ.
  task automatic destroy_full_test(int q);
    int base_msn;
    int c;
    int size;
    int k;
    int start;
    traffic = 0;
    wait_idle(20000);
    live[q] = 0;
    c = send_cq(q);
    size = 1 << cq_log2[c];
    cq_stall[c] = 1;
    base_msn = next_open[1][q];
    take_chunk(1, q);
    for (int i = 0; i < size + 2; i++) begin
      k = key_of(1, q, base_msn + i);
      msgs[k] = new_msg(q, 1, base_msn + i, OP_WRITE, 64 + i);
      next_open[1][q]++;
      open_count[1][q]++;
      dq_open.push_back(open_item(k));
    end
    repeat (50) @(posedge clk);
    for (int i = 0; i < size + 2; i++) begin
      msgack_t a;
      a = '0;
      a.qpn = QPN_W'(q);
      a.gen = GEN_W'(gen[q]);
      a.msn = MSN_W'(base_msn + i);
      a.status = ST_OK;
      dq_ack.push_back(a);
    end
    ack_next[q] = base_msn + size + 2;
    repeat (300) @(posedge clk);
    if (head[1][q] != base_msn + size)
      fail($sformatf("%0d send messages retired into a CQ of %0d entries", head[1][q] - base_msn, size));
    for (int i = size; i < size + 2; i++) begin
      k = key_of(1, q, base_msn + i);
      msgs[k].status = ST_FLUSH;
      msgs[k].gen = (gen[q] + 1) & 32'h7F;
      msgs[k].need_cqe = 0;
    end
    quiet_qpn = q;
    start = cycle;
    fork
      qp_cmd(CMD_QP_DESTROY, q, QPS_NONE);
      begin
        repeat (2000) @(posedge clk);
        fail("destroy waited for room in the full CQ");
      end
    join_any
    disable fork;
    if (head[1][q] != base_msn + size + 2) fail("destroy did not retire the messages held by the full CQ");
    $display("[%0d] destroy beside a full CQ done in %0d cycles", cycle, cycle - start);
    cq_stall[c] = 0;
    wait_idle(20000);
    repeat (100) @(posedge clk);
    quiet_qpn = -1;
    drop_qp_messages(q);
    qp_cmd(CMD_QP_CREATE, q, QPS_RESET);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RTR);
    qp_cmd(CMD_QP_MODIFY, q, QPS_RTS);
    live[q] = 1;
  endtask

  initial begin
    int other_before;
    int full_mark;
    cfg = '0;
    cfg.steer_bit = 6'(STEER);
    cfg.rx_reserve = 10'(RESERVE);
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    for (int q = 0; q < NQP; q++) gen[q] = q * 3;
    traffic = 0;
    err_request = 0;
    err_seen = 0;
    retire_stall = 0;
    stall_time = -(1 << 20);
    lat_exempt_until = 0;
    place_hold = 0;
    watch_qpn = -1;
    quiet_qpn = -1;
    quiet_on = 0;
    waits_counted = 0;
    full_counted = 0;
    take_for[0] = -1;
    take_for[1] = -1;
    b_err_pct = 0;
    b_err_sent = 0;
    b_err_seen = 0;
    pool_mode = 1;
    msg_limit = 1 << 20;
    axi_ready_pct = 75;
    clear_model();
    done_seen = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);

    // command in the first cycle after reset, held through the sweep
    rst_n <= 1'b1;
    begin
      cmd_t x;
      x = '0;
      x.op = CMD_MR_WRITE;
      cmd.cmd   <= x;
      cmd.valid <= 1'b1;
      @(posedge clk);
      @(posedge clk);
      if (cmd.ready || msgopen.ready || bytes.ready || cq_db.ready || rx_chunk.valid) begin
        fail("a port accepts during the sweep");
      end
      while (!cmd.ready) @(posedge clk);
      cmd.valid <= 1'b0;
      @(posedge clk);
      while (done_seen == 0) @(posedge clk);
    end
    $display("[%0d] sweep finished, first command done", cycle);

    pool_test();
    $display("[%0d] chunk pool: reserve held, every chunk handed out once", cycle);
    reserve_test();
    $display("[%0d] chunk pool: reserves at, above and one below the pool kept", cycle);

    bring_up();
    traffic = 1;
    repeat (6000) @(posedge clk);
    $display("[%0d] random traffic: %0d messages, %0d CQEs checked", cycle, total_msgs, cqe_count);

    // full CQ: its QP stops, every other QP goes on
    full_mark = full_counted;
    cq_stall[FULL_CQ] = 1;
    repeat (800) @(posedge clk);
    other_before = retired_other;
    repeat (3000) @(posedge clk);
    if (retired_other - other_before < 50) fail("other QPs stalled behind a full CQ");
    if (issued[FULL_CQ] - sw_ci[FULL_CQ] != (1 << cq_log2[FULL_CQ])) begin
      fail("full CQ was not filled while its software was stalled");
    end
    if (full_counted == full_mark) fail("a retirement held by the full CQ was not counted");

    // Doorbells of the other CQs on every cycle while two full CQs hold their QPs. They must not replay the held
    // retirements, which would take window slots from the acknowledgments and byte counts of the other QPs, so the
    // CQE latency bound holds on the other CQs.
    cq_stall[0] = 1;
    db_storm = 1;
    repeat (3000) @(posedge clk);
    db_storm = 0;
    cq_stall[0] = 0;
    cq_stall[FULL_CQ] = 0;
    $display("[%0d] full CQ held only its own QP", cycle);
    repeat (2000) @(posedge clk);

    // a pipeline that holds receive retire events stops no send retirement
    retire_stall = 1;
    stall_time   = 1 << 30;
    repeat (800) @(posedge clk);
    other_before = retired_total[1];
    repeat (3000) @(posedge clk);
    if (retired_total[1] - other_before < 50) fail("send retirements stalled behind the pipeline");
    retire_stall = 0;
    stall_time   = cycle;
    $display("[%0d] send retirements went on while receive retire events waited", cycle);
    repeat (2000) @(posedge clk);

    // write error completes its message at once
    err_request = 1;
    while (err_request) @(posedge clk);
    repeat (2000) @(posedge clk);
    traffic = 0;
    wait_idle(30000);
    if (err_seen != 1) fail("write error was not sent");
    $display("[%0d] write error completed its message", cycle);

    // CQE write errors are reported with their CQ and slot, and the CQs carry on
    b_err_pct = 10;
    traffic   = 1;
    repeat (3000) @(posedge clk);
    b_err_pct = 0;
    traffic   = 0;
    wait_idle(30000);
    repeat (100) @(posedge clk);
    if (b_err_sent < 10) fail("too few CQE write errors were sent");
    if (b_err_seen != b_err_sent)
      fail($sformatf("%0d CQE write errors sent, %0d reported", b_err_sent, b_err_seen));
    $display("[%0d] %0d CQE write errors reported", cycle, b_err_seen);

    flush_test(2);
    $display("[%0d] flush posted its CQEs in order", cycle);
    destroy_test(4);
    $display("[%0d] destroy retired open send messages without CQEs and dropped receive ones", cycle);
    destroy_full_test(FULL_QP);
    $display("[%0d] destroy discarded the retirements held by a full CQ", cycle);
    restart_chunk_test(1);
    $display("[%0d] send chunk given back at a RESET held until its CQEs were built", cycle);

    // reset in mid-traffic
    traffic = 1;
    repeat (1500) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    clear_model();
    traffic = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (msgopen.ready || bytes.ready || cq_db.ready || cmd.ready)
      fail("a port accepts during the sweep");
    while (!cmd.ready) @(posedge clk);
    for (int q = 0; q < NQP; q++) gen[q] = gen[q] + 5;
    bring_up();
    traffic = 1;
    axi_ready_pct = 60;
    repeat (5000) @(posedge clk);
    traffic = 0;
    wait_idle(40000);
    $display("[%0d] traffic after reset drained", cycle);

    // receive retirements held by the pipeline, then released with no later event to start them
    traffic = 1;
    retire_stall = 1;
    stall_time = 1 << 30;
    repeat (1500) @(posedge clk);
    traffic = 0;
    repeat (1500) @(posedge clk);
    retire_stall = 0;
    stall_time   = cycle;
    wait_idle(4000);
    $display("[%0d] held receive retirements drained with nothing else arriving", cycle);

    // Every CQ full at once, then returned by software alone. The CQEs of all CQs then wait for the write IDs
    // kept for them, so the latency bound does not hold until they are written.
    traffic = 1;
    full_mark = full_counted;
    for (int c = 0; c < CQS; c++) cq_stall[c] = 1;
    repeat (2000) @(posedge clk);
    traffic = 0;
    repeat (1500) @(posedge clk);
    if (full_counted - full_mark < 2) fail("retirements held by full CQs were not counted");
    lat_exempt_until = 1 << 30;
    for (int c = 0; c < CQS; c++) cq_stall[c] = 0;
    wait_idle(6000);
    lat_exempt_until = cycle;
    $display("[%0d] retirements held by full CQs drained with nothing else arriving", cycle);
    waiter_test();
    $display("[%0d] chunk waiters served in order, reserve kept, unclaimed and cancelled grants passed on", cycle);

    foreach (rd_pending[i]) if (rd_pending[i] != 0) fail("Read retired without rdtab_clr");
    if (lat_checked < 100) fail("too few CQE latencies measured");
    if (stale_sent == 0 || noise_sent == 0) fail("no stale events were sent");
    if (irq_count == 0) fail("no CQ interrupt was seen");
    // every held retirement posts its CQE later
    if (full_counted > cqe_count) fail($sformatf("%0d full-CQ holds counted for %0d CQEs", full_counted, cqe_count));
    $display("messages %0d, CQEs %0d, latencies checked %0d, worst %0d cycles (%s), interrupts %0d, full-CQ holds %0d",
             total_msgs, cqe_count, lat_checked, lat_max, lat_max_at, irq_count, full_counted);
    $display("TEST PASSED");
    $finish;
  end

endmodule
