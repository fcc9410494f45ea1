// Unit testbench of the protection check and placement engine.
module tb_place;
  import jsl_pkg::*;

  localparam int MRS = 256;
  localparam int ROWS = 256;
  localparam longint unsigned WATCHDOG = 400000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;

  always #1 clk = !clk;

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
  jsl_cmd_if cmd ();
  jsl_lookup_if #(
      .REQ_T(chk_req_t),
      .RSP_T(chk_rsp_t)
  ) chk ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_lookup_if #(
      .REQ_T(rxbuf_req_t),
      .RSP_T(rxbuf_rsp_t)
  ) rxbuf_rd ();
  jsl_event_if #(.T(logic [ROW_W-1:0])) rxbuf_release ();
  jsl_axi_wr_if wr[HOST_PORTS] ();
  jsl_stream_if #(.T(bytes_t)) bytes ();
  jsl_event_if #(.T(rdtab_t)) rdtab_wr ();
  jsl_event_if #(.T(logic [CNT_IDX_W-1:0])) rdtab_clr ();

  jsl_place #(
      .MRS(MRS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd),
      .chk          (chk),
      .verdict      (verdict),
      .rxbuf_rd     (rxbuf_rd),
      .rxbuf_release(rxbuf_release),
      .wr           (wr),
      .bytes        (bytes),
      .rdtab_wr     (rdtab_wr),
      .rdtab_clr    (rdtab_clr)
  );

  // SHARED STATE
  // Knobs set by the test sequence
  int aw_ready_pct = 70;
  int w_ready_pct = 70;
  int b_lat_max = 60;
  int err_pct = 0;
  int bytes_ready_pct = 70;
  bit ignore_hold = 1'b1;

  // MR WRITE SLOTS
  // The context pipeline gives a taken MR_WRITE a slot a few cycles later. The slot's check
  // request carries the MR write mark, and its verdict cycle SLOT_TO_VERDICT cycles on stays
  // empty.
  localparam int SLOT_TO_VERDICT = 6;
  bit mark_owed = 1'b0;
  longint unsigned mark_at = 0;  // first cycle the slot may take
  int mark_index;
  mr_t mark_entry;
  longint unsigned slot_verdict = '1;  // cycle kept free of verdicts
  bit load_on = 1'b0;  // requests are driven and expected by the load

  // Placement model
  byte unsigned exp_mem[longint unsigned];
  bit written[longint unsigned];
  int unsigned vid_rem[int unsigned];  // bytes without a write response
  int unsigned vid_len[int unsigned];
  int unsigned vid_seen[int unsigned];  // bytes returned on the stream
  int unsigned vid_err_sent[int unsigned];
  int unsigned vid_err_seen[int unsigned];
  bit vid_send_side[int unsigned];
  int unsigned next_vid = 1;
  int unsigned driven_vid = 0;  // last verdict put on the bus
  longint unsigned bytes_written = 0;
  longint unsigned bytes_expected = 0;

  function automatic int unsigned vid_of(logic [GEN_W-1:0] gen, logic [QPN_W-1:0] qpn,
                                         logic [CNT_IDX_W-1:0] cnt_idx);
    return {gen, qpn, cnt_idx};
  endfunction

  // RX BUFFER MODEL
  logic [MAC_DW-1:0] rxmem[ROWS];
  logic [MAC_DW-1:0] rx_d1;
  logic [MAC_DW-1:0] rx_d2;
  logic rx_v1;
  logic rx_v2;
  int rows_used = 0;
  logic [ROW_W-1:0] row_alloc = '0;
  logic [ROW_W-1:0] rel_expect[$];
  int rel_rows[$];

  always @(posedge clk) begin
    rx_v1 <= rst_n && rxbuf_rd.req_valid;
    rx_d1 <= rxmem[rxbuf_rd.req];
    rx_v2 <= rst_n && rx_v1;
    rx_d2 <= rx_d1;
  end

  assign rxbuf_rd.rsp_valid = rx_v2;
  assign rxbuf_rd.rsp = rx_d2;

  // Released rows are overwritten at once, so a late read shows up as wrong data.
  always @(posedge clk) begin
    if (rst_n && rxbuf_release.valid) begin
      if (rel_expect.size() == 0) begin
        fail("release without a pending frame");
      end else begin
        logic [ROW_W-1:0] row;
        int count;
        if (rxbuf_release.data != rel_expect[0]) begin
          fail($sformatf("release of row %0d, expected %0d", rxbuf_release.data, rel_expect[0]));
        end
        count = rel_rows[0];
        row   = rel_expect[0] - ROW_W'(count);
        for (int r = 0; r < count; r++) begin
          for (int w = 0; w < MAC_DW / 32; w++) begin
            rxmem[row][w*32+:32] = $urandom;
          end
          row++;
        end
        rows_used -= count;
        void'(rel_expect.pop_front());
        void'(rel_rows.pop_front());
      end
    end
  end

  // HOST MEMORY MODEL
  typedef struct {
    longint unsigned addr;
    int beats;
    logic [AXI_USER_W-1:0] user;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [AXI_USER_W-1:0] user;
    bit err;
  } resp_t;

  longint unsigned bursts_done[HOST_PORTS];

  for (genvar p = 0; p < HOST_PORTS; p++) begin : g_host
    burst_t aw_q[$];
    resp_t b_q[$];
    int beat_no = 0;


    always @(posedge clk) begin
      if (!rst_n) begin
        aw_q.delete();
        b_q.delete();
        beat_no = 0;
        wr[p].aw_ready <= 1'b0;
        wr[p].w_ready  <= 1'b0;
        wr[p].b_valid  <= 1'b0;
      end else begin
        wr[p].aw_ready <= ($urandom_range(99) < aw_ready_pct);

        // requests
        if (wr[p].aw_valid && wr[p].aw_ready) begin
          burst_t b;
          b.addr  = wr[p].aw.addr;
          b.beats = int'(wr[p].aw.len) + 1;
          b.user  = wr[p].aw.user;
          if (b.addr[cfg.steer_bit] != p[0]) begin
            fail($sformatf("burst at %h on port %0d", b.addr, p));
          end
          if ((b.addr & 64'hfff) + 128 * b.beats > 4096) begin
            fail($sformatf("burst at %h of %0d beats crosses 4 KB", b.addr, b.beats));
          end
          if (b.beats > AXI_WR_MAX_BEATS) begin
            fail("burst over 16 beats");
          end
          aw_q.push_back(b);
        end

        // data beats
        if (wr[p].w_valid && wr[p].w_ready) begin
          longint unsigned base;
          base = aw_q[0].addr + 128 * beat_no;
          for (int j = 0; j < AXI_SW; j++) begin
            if (wr[p].w.strb[j]) begin
              longint unsigned a;
              a = base + j;
              if (!exp_mem.exists(a)) begin
                fail($sformatf(
                     "write outside any placement at %h, port %0d burst %h beat %0d",
                     a,
                     p,
                     aw_q[0].addr,
                     beat_no
                     ));
              end else if (written.exists(a)) begin
                fail($sformatf("byte at %h written twice", a));
              end else if (exp_mem[a] != wr[p].w.data[j*8+:8]) begin
                fail($sformatf("byte at %h is %h, expected %h", a, wr[p].w.data[j*8+:8], exp_mem[a]
                     ));
              end
              written[a] = 1'b1;
              bytes_written++;
            end
          end
          beat_no++;
          if (wr[p].w.last != (beat_no == aw_q[0].beats)) begin
            fail("wlast does not match the burst length");
          end
          if (beat_no == aw_q[0].beats) begin
            resp_t r;
            r.due  = cycle + longint'($urandom_range(b_lat_max));
            r.user = aw_q[0].user;
            r.err  = ($urandom_range(99) < err_pct);
            b_q.push_back(r);
            void'(aw_q.pop_front());
            beat_no = 0;
          end
        end

        // W is taken only behind a burst request, and ready is registered to avoid a race.
        wr[p].w_ready <= aw_q.size() != 0 && ($urandom_range(99) < w_ready_pct);

        // responses, any ready one, in random order
        wr[p].b_valid <= 1'b0;
        if (b_q.size() != 0) begin
          int pick;
          pick = $urandom_range(b_q.size() - 1);
          if (b_q[pick].due <= cycle) begin
            jsl_place_pkg::place_user_t u;
            int unsigned v;
            u = jsl_place_pkg::place_user_t
                '(b_q[pick].user[$bits(jsl_place_pkg::place_user_t)-1:0]);
            v = vid_of(u.gen, u.qpn, u.cnt_idx);
            wr[p].b_valid <= 1'b1;
            wr[p].b.user  <= b_q[pick].user;
            wr[p].b.err   <= b_q[pick].err;
            if (!vid_rem.exists(v) || vid_rem[v] < u.bytes) begin
              fail($sformatf("response bytes %0d for an unknown or full message %h", u.bytes, v));
            end else begin
              vid_rem[v] -= u.bytes;
            end
            if (b_q[pick].err) begin
              vid_err_sent[v]++;
            end
            bursts_done[p]++;
            b_q.delete(pick);
          end
        end
      end
    end
  end

  // BYTES STREAM SINK
  always @(posedge clk) begin
    if (!rst_n) begin
      bytes.ready <= 1'b0;
    end else begin
      bytes.ready <= ($urandom_range(99) < bytes_ready_pct);
      if (bytes.valid && bytes.ready) begin
        int unsigned v;
        v = vid_of(bytes.data.gen, bytes.data.qpn, bytes.data.cnt_idx);
        if (!vid_len.exists(v)) begin
          fail($sformatf("bytes for unknown message %h", v));
        end else begin
          vid_seen[v] += bytes.data.bytes;
          if (bytes.data.send_side != vid_send_side[v]) begin
            fail("send_side does not follow the opcode");
          end
          if (bytes.data.err) begin
            vid_err_seen[v]++;
          end
        end
      end
    end
  end

  // VERDICTS
  int hold_age = 0;
  bit send_now;

  always @(posedge clk) begin
    hold_age <= verdict.hold ? hold_age + 1 : 0;
  end

  // A verdict may still be sent a few cycles after hold rises, inside the slack.
  task automatic wait_verdict_slot();
    while (verdict.hold && !(ignore_hold && hold_age < 6 && $urandom_range(
        1
    ) == 1)) begin
      verdict.valid = 1'b0;
      @(negedge clk);
    end
  endtask

  task automatic send_verdict(int pay_len, logic [63:0] haddr, opcode_e opcode, decision_e decision,
                              ctx_kind_e kind, bit first = 1'b0);
    verdict_t vd;
    int unsigned v;
    int pay_off;
    int nrows;
    logic [ROW_W-1:0] row;
    byte unsigned payload[];

    vd = '0;
    pay_off = $urandom_range(40, 150);
    nrows = (pay_off + pay_len + 255) / 256;
    if (kind == CTX_PKT) begin
      while (rows_used + nrows > ROWS - 4) begin
        @(negedge clk);
        verdict.valid = 1'b0;
      end
      row = row_alloc;
      payload = new[pay_len];
      for (int i = 0; i < pay_len; i++) begin
        payload[i] = 8'($urandom);
      end
      for (int i = 0; i < nrows * 256; i++) begin
        logic [ROW_W-1:0] r;
        r = row + ROW_W'(i / 256);
        if (i >= pay_off && i < pay_off + pay_len) begin
          rxmem[r][(i%256)*8+:8] = payload[i-pay_off];
        end else begin
          rxmem[r][(i%256)*8+:8] = 8'($urandom);
        end
      end
      rows_used += nrows;
      row_alloc = row + ROW_W'(nrows);
      rel_expect.push_back(row_alloc);
      rel_rows.push_back(nrows);
    end

    v = next_vid;
    next_vid++;
    if (next_vid[11:0] == 0) begin
      next_vid++;
    end
    vd.kind = kind;
    vd.decision = decision;
    vd.cause = (decision == VD_ACCEPT) ? DROP_NONE : DROP_DUPLICATE;
    vd.desc.row = row;
    vd.desc.end_row = row_alloc;
    vd.desc.pay_off = 8'(pay_off);
    vd.desc.pay_len = PAYLEN_W'(pay_len);
    vd.desc.th.opcode = opcode;
    vd.qpn = v[23:12];
    vd.gen = v[31:24];
    vd.cnt_idx = v[11:0];
    vd.haddr = haddr;

    if (kind == CTX_PKT && decision == VD_ACCEPT && pay_len != 0 &&
        opcode inside {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_RESP}) begin
      for (int i = 0; i < pay_len; i++) begin
        exp_mem[haddr+i] = payload[i];
      end
      bytes_expected += pay_len;
      vid_rem[v] = pay_len;
      vid_len[v] = pay_len;
      vid_seen[v] = 0;
      vid_err_sent[v] = 0;
      vid_err_seen[v] = 0;
      vid_send_side[v] = (opcode == OP_READ_RESP);
    end

    if (!first) begin
      wait_verdict_slot();
      while (cycle == slot_verdict) begin
        verdict.valid = 1'b0;
        @(negedge clk);
        wait_verdict_slot();
      end
    end
    verdict.valid = 1'b1;
    verdict.data = vd;
    driven_vid = v;
    @(negedge clk);
    verdict.valid = 1'b0;
  endtask

  // Host addresses move up by 16 KB per packet, so placements never overlap.
  logic [63:0] host_cursor = 64'h0000_1234_0000_0000;

  function automatic logic [63:0] next_haddr(int align);
    logic [63:0] a;
    host_cursor += 64'h4000 + 64'({$urandom_range(3), 12'h000});
    a = host_cursor + 64'((align < 0) ? $urandom_range(4095) : align);
    return a;
  endfunction

  function automatic int pick_len();
    case ($urandom_range(
        7
    ))
      0: return 4096;
      1: return $urandom_range(1, 16);
      2: return $urandom_range(120, 136);
      3: return $urandom_range(1, 4096);
      4: return $urandom_range(2040, 2056);
      5: return 4096 - $urandom_range(0, 3);
      default: return $urandom_range(1, 1500);
    endcase
  endfunction

  // QP commands leave one CTX_CMD verdict in the pipeline; the traffic loop sends it when
  // it runs, and the command task sends it otherwise.
  bit traffic_on = 1'b0;
  bit cmd_verdict_owed = 1'b0;
  int unsigned cmd_verdict_vid;

  task automatic send_cmd_verdict();
    send_verdict(0, '0, OP_WRITE, VD_ACCEPT, CTX_CMD);
    cmd_verdict_vid  = driven_vid;
    cmd_verdict_owed = 1'b0;
  endtask

  task automatic random_traffic(int count);
    traffic_on = 1'b1;
    for (int n = 0; n < count; n++) begin
      int sel;
      opcode_e op;
      decision_e dec;
      if (cmd_verdict_owed && $urandom_range(3) == 0) begin
        send_cmd_verdict();
      end
      sel = $urandom_range(99);
      case ($urandom_range(
          3
      ))
        0: op = OP_WRITE;
        1: op = OP_WRITE_IMM;
        2: op = OP_SEND;
        default: op = OP_READ_RESP;
      endcase
      dec = VD_ACCEPT;
      if (sel < 6) begin
        dec = VD_DROP;
      end else if (sel < 10) begin
        dec = VD_DUP;
      end
      if (sel >= 10 && sel < 13) begin
        send_verdict(0, '0, OP_ACK, VD_ACCEPT, CTX_PKT);
      end else if (sel >= 13 && sel < 16) begin
        send_verdict(0, '0, OP_WRITE, VD_ACCEPT, CTX_RETIRE);
      end else begin
        send_verdict(pick_len(), next_haddr(-1), op, dec, CTX_PKT);
      end
      if ($urandom_range(9) == 0) begin
        repeat ($urandom_range(1, 20)) @(negedge clk);
      end
      if (n == count - 1) begin
        traffic_on = 1'b0;
      end
    end
  endtask

  // COMMANDS
  // Commands that take memory away must find every earlier burst answered at done.
  int cmd_waits = 0;
  int cmd_long_waits = 0;

  task automatic send_cmd(cmd_op_e op, int index, mr_t mr, qp_state_e state = QPS_RTS);
    int unsigned snapshot;
    longint unsigned start;
    bit is_qp;
    bit drains;
    longint unsigned done_at;
    is_qp = op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR, CMD_QP_ERROR};
    drains = op inside {CMD_MR_WRITE, CMD_QP_DESTROY, CMD_QP_ERROR} ||
        (op == CMD_QP_MODIFY && state == QPS_ERROR);
    @(negedge clk);
    cmd.valid = 1'b1;
    cmd.cmd = '0;
    cmd.cmd.op = op;
    cmd.cmd.index = MR_IDX_W'(index);
    cmd.cmd.mr = mr;
    cmd.cmd.cfg.state = state;
    while (!cmd.ready) begin
      @(negedge clk);
    end
    snapshot = driven_vid;
    start = cycle;
    cmd_verdict_owed = is_qp;
    if (op == CMD_MR_WRITE) begin
      mark_owed = 1'b1;
      mark_at = cycle + longint'($urandom_range(2, 8));
      mark_index = index;
      mark_entry = mr;
    end
    @(negedge clk);
    cmd.valid = 1'b0;
    while (!cmd.done) begin
      if (mark_owed && !load_on && cycle >= mark_at) begin
        chk_issue(mark_req());
      end else if (cmd_verdict_owed && !traffic_on && $urandom_range(3) == 0) begin
        send_cmd_verdict();
      end else begin
        @(negedge clk);
      end
      if (cycle - start > 20000) begin
        $fatal(1, "command never answered");
      end
    end
    done_at = cycle;
    if (mark_owed) begin
      fail("MR_WRITE done before its slot");
    end
    if (drains && is_qp) begin
      if (cmd_verdict_owed) begin
        fail("draining QP command done before its verdict");
      end
      snapshot = cmd_verdict_vid;
    end
    while (cmd_verdict_owed) begin
      if (!traffic_on) begin
        send_cmd_verdict();
      end else begin
        @(negedge clk);
      end
    end
    if (drains) begin
      cmd_waits++;
      if (cycle - start > 4) begin
        cmd_long_waits++;
      end
      foreach (vid_rem[v]) begin
        if (v <= snapshot && vid_rem[v] != 0) begin
          fail($sformatf("done while message %h still waits for %0d bytes", v, vid_rem[v]));
        end
      end
    end else if (done_at - start != 1) begin
      fail("ignored command not answered at once");
    end
    @(negedge clk);
    if (cmd.done) begin
      fail("done pulsed twice");
    end
  endtask

  // CHECK PORT MODEL
  mr_t mr_model[MRS];
  rdtab_t rd_model[CNT_NUM];
  bit rd_live[CNT_NUM];
  bit tables_ready = 1'b0;
  int req_mr_max = MRS - 1;  // highest MR index a random request names
  chk_rsp_t chk_exp[$];
  longint unsigned chk_due[$];
  bit chk_any[$];  // the response of an MR write's slot is not looked at
  int cause_hits[DROP_CAUSES];
  int chk_count = 0;

  always @(negedge clk) begin
    if (rst_n && chk.rsp_valid) begin
      if (chk_exp.size() == 0) begin
        fail("check response without request");
      end else begin
        if (chk_due[0] != cycle) begin
          fail($sformatf("check response latency, due %0d", chk_due[0]));
        end
        if (chk_any[0]) begin
          chk_count--;
        end else if (chk.rsp.ok != chk_exp[0].ok || chk.rsp.cause != chk_exp[0].cause ||
            (chk_exp[0].ok && (chk.rsp.haddr != chk_exp[0].haddr ||
             chk.rsp.cnt_idx != chk_exp[0].cnt_idx))) begin
          fail($sformatf(
               "check got ok %0d cause %s haddr %h cnt %0d, expected %0d %s %h %0d",
               chk.rsp.ok,
               chk.rsp.cause.name(),
               chk.rsp.haddr,
               chk.rsp.cnt_idx,
               chk_exp[0].ok,
               chk_exp[0].cause.name(),
               chk_exp[0].haddr,
               chk_exp[0].cnt_idx
               ));
        end
        if (!chk_any[0]) begin
          cause_hits[chk.rsp.cause]++;
        end
        chk_count++;
        void'(chk_exp.pop_front());
        void'(chk_due.pop_front());
        void'(chk_any.pop_front());
      end
    end
  end

  function automatic chk_rsp_t model_check(chk_req_t q);
    chk_rsp_t r;
    logic [127:0] target;
    logic [127:0] stop;
    logic [127:0] limit;
    logic [KEY_W-1:0] key;
    int idx;
    rdtab_t rd;
    mr_t mr;
    bit right;
    r = '0;
    key = q.key;
    target = 128'(q.addr);
    if (q.kind == CHK_READ_RESP) begin
      rd = rd_model[q.rd_tag[11:0]];
      if (!rd_live[q.rd_tag[11:0]] || rd.qpn != q.qpn || rd.gen != q.gen ||
          rd.msn[11:0] != q.rd_tag[23:12]) begin
        r.cause = DROP_READ_TAG;
        return r;
      end
      if (rd.len != q.mlen || 128'(q.addr) + 128'(q.len) > 128'(rd.len)) begin
        r.cause = DROP_READ_LEN;
        return r;
      end
      key = rd.lkey;
      target = 128'(rd.va) + 128'(q.addr);
      r.cnt_idx = rd.cnt_idx;
    end
    idx = int'(key[MR_IDX_W-1:0]);
    if (!tables_ready || idx >= MRS || !mr_model[idx].valid ||
        mr_model[idx].tag != key[KEY_W-1:MR_IDX_W]) begin
      r.cause = DROP_KEY;
      return r;
    end
    mr = mr_model[idx];
    if (mr.pd != q.pd) begin
      r.cause = DROP_PD;
      return r;
    end
    case (q.kind)
      CHK_WRITE: right = mr.rights[RIGHT_REMOTE_WRITE];
      CHK_READ_REQ: right = mr.rights[RIGHT_REMOTE_READ];
      default: right = mr.rights[RIGHT_LOCAL_WRITE];
    endcase
    if (!right) begin
      r.cause = DROP_ACCESS;
      return r;
    end
    stop  = target + 128'(q.len);
    limit = 128'(mr.base) + 128'(mr.len);
    if (target < 128'(mr.base) || stop > limit || stop > (128'(1) << 64)) begin
      r.cause = DROP_BOUNDS;
      return r;
    end
    r.ok = 1'b1;
    r.cause = DROP_NONE;
    r.haddr = target[63:0];
    return r;
  endfunction

  // The model takes an MR write's entry at its slot, so requests ahead of the slot see the old
  // entry and requests behind it the new one.
  task automatic expect_check(chk_req_t q);
    if (q.kind == CHK_MR_WRITE) begin
      if (!mark_owed) begin
        fail("MR write slot without a taken MR_WRITE");
      end
      if (mark_index < MRS) begin
        mr_model[mark_index] = mark_entry;
      end
      mark_owed = 1'b0;
      slot_verdict = cycle + SLOT_TO_VERDICT;
      chk_exp.push_back('0);
      chk_any.push_back(1'b1);
    end else begin
      chk_exp.push_back(model_check(q));
      chk_any.push_back(1'b0);
    end
    chk_due.push_back(cycle + CHK_LAT);
  endtask

  task automatic chk_issue(chk_req_t q);
    chk.req_valid = 1'b1;
    chk.req = q;
    expect_check(q);
    @(negedge clk);
    chk.req_valid = 1'b0;
  endtask

  function automatic chk_req_t mark_req();
    chk_req_t q;
    q = '0;
    q.kind = CHK_MR_WRITE;
    return q;
  endfunction

  // A write that the entry of the MR write being made allows, and that its old entry refuses
  // because the tag differs.
  function automatic chk_req_t probe_req();
    chk_req_t q;
    q = '0;
    q.kind = CHK_WRITE;
    q.key = {mark_entry.tag, MR_IDX_W'(mark_index)};
    q.pd = mark_entry.pd;
    q.addr = mark_entry.base;
    q.len = 1;
    return q;
  endfunction

  function automatic mr_t random_mr(int kind);
    mr_t mr;
    mr.valid = 1'b1;
    mr.tag = MR_TAG_W'($urandom);
    mr.pd = 16'($urandom_range(3));
    mr.rights = 3'($urandom);
    case (kind)
      0: begin
        mr.base = {32'($urandom), 32'($urandom)};
        mr.len  = 48'($urandom_range(1, 1 << 20));
      end
      1: begin
        mr.base = 64'hffff_ffff_ffff_f000 + 64'($urandom_range(0, 255));
        mr.len  = 48'($urandom_range(1024, 8192));
      end
      2: begin
        mr.base = 64'h0000_0001_ffff_ff00;
        mr.len  = 48'h0000_0000_1000;
      end
      default: begin
        mr.base = {32'($urandom), 32'($urandom)};
        mr.len  = 48'h8000_0000_0000;
      end
    endcase
    return mr;
  endfunction

  // Requests are built around table entries so every cause is reached.
  function automatic chk_req_t random_req();
    chk_req_t q;
    int idx;
    mr_t mr;
    int pick;
    q = '0;
    q.kind = chk_kind_e'($urandom_range(3));
    q.qpn = QPN_W'($urandom);
    q.gen = GEN_W'($urandom);
    q.len = $urandom_range(0, 3) == 0 ? $urandom_range(0, 8) : $urandom_range(0, 4096);
    idx = $urandom_range(req_mr_max);
    mr = mr_model[idx];
    q.pd = ($urandom_range(9) == 0) ? 16'($urandom) : mr.pd;
    q.key = {mr.tag, MR_IDX_W'(idx)};
    pick = $urandom_range(19);
    if (pick == 0) begin
      q.key[KEY_W-1:MR_IDX_W] = MR_TAG_W'($urandom);
    end else if (pick == 1) begin
      q.key[MR_IDX_W-1:0] = MR_IDX_W'($urandom);
    end
    case ($urandom_range(
        5
    ))
      0: q.addr = mr.base + 64'($urandom_range(0, 64));
      1: q.addr = mr.base + 64'(mr.len) - 64'(q.len) + 64'($urandom_range(0, 2));
      2: q.addr = mr.base - 64'($urandom_range(0, 3));
      3: q.addr = mr.base + 64'($urandom_range(0, 32'hffff_ffff)) % 64'(mr.len + 1);
      4: q.addr = {32'($urandom), 32'($urandom)};
      default: q.addr = 64'hffff_ffff_ffff_ffff - 64'($urandom_range(0, 4096));
    endcase
    if (q.kind == CHK_READ_RESP) begin
      int t;
      rdtab_t rd;
      t = $urandom_range(63);
      rd = rd_model[t];
      q.qpn = rd.qpn;
      q.gen = rd.gen;
      q.rd_tag = {rd.msn[11:0], 12'(t)};
      q.mlen = rd.len;
      q.addr = 64'($urandom_range(0, 3) == 0 ? rd.len - q.len + $urandom_range(0, 2) :
                   $urandom_range(0, rd.len));
      case ($urandom_range(
          11
      ))
        0: q.qpn = QPN_W'($urandom);
        1: q.gen = GEN_W'($urandom);
        2: q.rd_tag[23:12] = 12'($urandom);
        3: q.mlen = $urandom;
        4: q.addr[40] = 1'b1;
        default: ;
      endcase
      q.pd = ($urandom_range(9) == 0) ? 16'($urandom) : mr_model[rd.lkey[7:0]].pd;
    end
    return q;
  endfunction

  task automatic setup_tables();
    for (int i = 0; i < MRS; i++) begin
      mr_t mr;
      mr = random_mr($urandom_range(7) == 0 ? $urandom_range(1, 3) : 0);
      if ($urandom_range(15) == 0) begin
        mr.valid = 1'b0;
      end
      mr_model[i] = mr;
      send_cmd(CMD_MR_WRITE, i, mr);
    end
    // out of range index on a reduced table is ignored
    send_cmd(CMD_MR_WRITE, MRS + 3, random_mr(0));
    for (int t = 0; t < 64; t++) begin
      rdtab_t rd;
      int m;
      m = $urandom_range(MRS - 1);
      rd.valid = 1'b1;
      rd.cnt_idx = CNT_IDX_W'(t);
      rd.qpn = QPN_W'($urandom);
      rd.gen = GEN_W'($urandom);
      rd.msn = MSN_W'($urandom);
      rd.len = $urandom_range(1, 8192);
      rd.lkey = {mr_model[m].tag, MR_IDX_W'(m)};
      rd.va = mr_model[m].base + 64'($urandom_range(0, 64));
      rd_model[t] = rd;
      rd_live[t] = 1'b1;
      rdtab_wr.valid = 1'b1;
      rdtab_wr.data = rd;
      @(negedge clk);
    end
    rdtab_wr.valid = 1'b0;
    for (int t = 0; t < 64; t += 7) begin
      rd_live[t] = 1'b0;
      rdtab_clr.valid = 1'b1;
      rdtab_clr.data = CNT_IDX_W'(t);
      @(negedge clk);
    end
    rdtab_clr.valid = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic check_burst(int count);
    for (int n = 0; n < count; n++) begin
      chk_issue(random_req());
      if ($urandom_range(7) == 0) begin
        @(negedge clk);
      end
    end
    repeat (CHK_LAT + 2) @(negedge clk);
  endtask

  // MR WRITES UNDER A CHECK IN EVERY CYCLE
  // The slot of each MR write comes between two checks on the key it writes. The check ahead
  // must be refused by the old entry and the one behind accepted by the new one.
  bit load_stop = 1'b0;
  int load_takes = 0;
  int load_holds = 0;
  int load_gaps = 0;
  int probe_old = 0;
  int probe_new = 0;

  always @(posedge clk) begin
    if (rst_n && load_on) begin
      if (cmd.valid && cmd.ready && cmd.cmd.op == CMD_MR_WRITE) begin
        load_takes++;
      end
      if (verdict.hold) begin
        load_holds++;
      end
      if (chk.req_valid) begin
        expect_check(chk.req);
      end else begin
        load_gaps++;
      end
    end
  end

  task automatic mr_under_load(int writes);
    int first;
    req_mr_max = 7;
    load_takes = 0;
    load_holds = 0;
    load_gaps  = 0;
    probe_old  = 0;
    probe_new  = 0;
    load_stop  = 1'b0;
    @(negedge clk);
    fork
      begin
        load_on = 1'b1;
        chk.req_valid = 1'b1;
        while (!load_stop) begin
          if (mark_owed && cycle >= mark_at) begin
            chk.req = probe_req();
            if (model_check(chk.req).cause == DROP_KEY) begin
              probe_old++;
            end
            @(negedge clk);
            chk.req = mark_req();
            @(negedge clk);
            chk.req = probe_req();
            if (model_check(chk.req).ok) begin
              probe_new++;
            end
          end else begin
            chk.req = random_req();
          end
          @(negedge clk);
        end
        chk.req_valid = 1'b0;
        load_on = 1'b0;
      end
      begin
        repeat (20) @(negedge clk);
        first = chk_count;
        for (int n = 0; n < writes; n++) begin
          mr_t mr;
          int  i;
          i = $urandom_range(req_mr_max);
          mr = random_mr($urandom_range(3) == 0 ? $urandom_range(1, 3) : 0);
          mr.tag = mr_model[i].tag + MR_TAG_W'($urandom_range(1, 7));
          mr.rights[RIGHT_REMOTE_WRITE] = 1'b1;
          send_cmd(CMD_MR_WRITE, i, mr);
        end
        repeat (20) @(negedge clk);
        load_stop = 1'b1;
      end
    join
    repeat (CHK_LAT + 2) @(negedge clk);
    $display("MR writes under load: %0d taken, %0d checks, %0d hold cycles, %0d check gaps",
             load_takes, chk_count - first, load_holds, load_gaps);
    $display("MR write slots: %0d checks ahead refused by the old entry, %0d behind accepted",
             probe_old, probe_new);
    if (load_takes != writes) begin
      fail($sformatf("%0d of %0d MR writes taken under load", load_takes, writes));
    end
    if (load_holds != 0 || load_gaps != 0) begin
      fail("MR writes held the pipeline or left a check cycle empty");
    end
    if (probe_old != writes || probe_new != writes) begin
      fail("MR write slots not probed on both sides");
    end
    check_burst(400);
    req_mr_max = MRS - 1;
  endtask

  // DRAIN AND FINAL CHECKS
  task automatic drain();
    longint unsigned start;
    start = cycle;
    while (rel_expect.size() != 0 || bytes_written != bytes_expected ||
           g_host[0].b_q.size() != 0 || g_host[1].b_q.size() != 0 || bytes.valid ||
           !all_seen()) begin
      @(negedge clk);
      if (cycle - start > 100000) begin
        $fatal(1, "placement did not drain: %0d of %0d bytes, %0d releases pending", bytes_written,
               bytes_expected, rel_expect.size());
      end
    end
    repeat (20) @(negedge clk);
    foreach (vid_len[v]) begin
      if (vid_seen[v] != vid_len[v]) begin
        fail($sformatf("message %h returned %0d of %0d bytes", v, vid_seen[v], vid_len[v]));
      end
      if (vid_err_seen[v] != vid_err_sent[v]) begin
        fail($sformatf("message %h errors %0d, expected %0d", v, vid_err_seen[v], vid_err_sent[v]));
      end
    end
  endtask

  function automatic bit all_seen();
    foreach (vid_len[v]) begin
      if (vid_seen[v] != vid_len[v]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic clear_models();
    chk_exp.delete();
    chk_due.delete();
    chk_any.delete();
    mark_owed = 1'b0;
    slot_verdict = '1;
    exp_mem.delete();
    written.delete();
    vid_rem.delete();
    vid_len.delete();
    vid_seen.delete();
    vid_err_sent.delete();
    vid_err_seen.delete();
    vid_send_side.delete();
    rel_expect.delete();
    rel_rows.delete();
    rows_used = 0;
    bytes_written = 0;
    bytes_expected = 0;
  endtask

  task automatic do_reset(int len);
    rst_n = 1'b0;
    verdict.valid = 1'b0;
    chk.req_valid = 1'b0;
    cmd.valid = 1'b0;
    rdtab_wr.valid = 1'b0;
    rdtab_clr.valid = 1'b0;
    repeat (len) @(negedge clk);
    clear_models();
    tables_ready = 1'b0;
    for (int t = 0; t < CNT_NUM; t++) begin
      rd_live[t] = 1'b0;
    end
    rst_n = 1'b1;
  endtask

  // THROUGHPUT
  // Back-to-back 4 KB packets at one alignment, with an ideal host, must keep up with the line.
  task automatic throughput(int align, int count);
    longint unsigned start;
    longint unsigned stop;
    longint unsigned first_byte;
    logic [63:0] a;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    bytes_ready_pct = 100;
    b_lat_max = 0;
    ignore_hold = 1'b0;
    host_cursor = (host_cursor & ~64'hfff) + 64'h10_0000;
    a = host_cursor + 64'(align);
    host_cursor += 64'(count) * 64'd4096 + 64'h1000;
    first_byte = bytes_written;
    start = cycle;
    for (int n = 0; n < count; n++) begin
      send_verdict(4096, a, OP_WRITE, VD_ACCEPT, CTX_PKT);
      a += 64'd4096;
    end
    while (bytes_written != bytes_expected) begin
      @(negedge clk);
    end
    stop = cycle;
    $display("throughput at alignment %0d: %0d packets of 4 KB in %0d cycles, %0.2f cycles each",
             align, count, stop - start, real'(stop - start) / count);
    if (real'(stop - start) / count > 32.5) begin
      fail($sformatf("placement slower than the line at alignment %0d", align));
    end
    drain();
    ignore_hold = 1'b1;
  endtask

  // SEQUENCE
  initial begin
    cfg = '0;
    cfg.steer_bit = 6'd12;
    verdict.valid = 1'b0;
    verdict.data = '0;
    chk.req_valid = 1'b0;
    chk.req = '0;
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    rdtab_wr.valid = 1'b0;
    rdtab_wr.data = '0;
    rdtab_clr.valid = 1'b0;
    rdtab_clr.data = '0;
    for (int r = 0; r < ROWS; r++) begin
      rxmem[r] = '0;
    end
    for (int t = 0; t < CNT_NUM; t++) begin
      rd_live[t]  = 1'b0;
      rd_model[t] = '0;
    end
    for (int i = 0; i < MRS; i++) begin
      mr_model[i] = '0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // first cycle after reset: a check and a verdict during the sweep
    fork
      chk_issue(random_req());
      send_verdict(300, next_haddr(100), OP_WRITE, VD_ACCEPT, CTX_PKT, 1'b1);
    join
    if (cmd.ready || !verdict.hold) begin
      fail("command port open or hold low during the sweep");
    end
    while (!cmd.ready) begin
      @(negedge clk);
    end
    tables_ready = 1'b1;

    // protection check
    setup_tables();
    check_burst(4000);
    $display("check port: %0d requests", chk_count);
    mr_under_load(24);

    // placement at many sizes and alignments, with backpressure
    random_traffic(300);
    drain();
    $display("placement: %0d bytes checked", bytes_written);

    // steering on another bit and write errors
    cfg.steer_bit = 6'd13;
    err_pct = 10;
    random_traffic(150);
    drain();
    cfg.steer_bit = 6'd12;
    err_pct = 0;

    // commands while writes are outstanding
    b_lat_max = 300;
    fork
      random_traffic(200);
      begin
        repeat (20) begin
          cmd_op_e op;
          repeat ($urandom_range(10, 200)) @(negedge clk);
          case ($urandom_range(
              5
          ))
            0: op = CMD_QP_DESTROY;
            1: op = CMD_QP_ERROR;
            2: op = CMD_QP_MODIFY;
            3: op = CMD_PEER_WRITE;
            default: op = CMD_MR_WRITE;
          endcase
          if (op == CMD_MR_WRITE) begin
            int i;
            i = $urandom_range(MRS - 1);
            send_cmd(op, i, mr_model[i]);
          end else begin
            send_cmd(op, 0, '0, $urandom_range(1) ? QPS_ERROR : QPS_RTS);
          end
        end
      end
    join
    drain();
    b_lat_max = 60;
    if (cmd_long_waits == 0) begin
      fail("no command had to wait for writes");
    end
    $display("commands: %0d waited, %0d of them for outstanding writes", cmd_waits, cmd_long_waits);

    // reset in mid-traffic, then a verdict and a check in the first cycle after it
    fork
      begin : traffic
        random_traffic(100);
      end
      begin
        repeat (400) @(negedge clk);
        disable traffic;
      end
    join
    do_reset(3);
    fork
      chk_issue(random_req());
      send_verdict(4096, next_haddr(7), OP_SEND, VD_ACCEPT, CTX_PKT, 1'b1);
    join
    while (!cmd.ready) begin
      @(negedge clk);
    end
    tables_ready = 1'b1;
    setup_tables();
    check_burst(500);
    random_traffic(100);
    drain();

    // line rate
    throughput(0, 40);
    throughput(100, 40);
    throughput(4095, 40);

    for (int c = 1; c < DROP_CAUSES; c++) begin
      if (c inside {DROP_READ_TAG, DROP_READ_LEN, DROP_KEY, DROP_PD, DROP_ACCESS, DROP_BOUNDS} &&
          cause_hits[c] == 0) begin
        fail($sformatf("check cause %s never hit", drop_e'(c)));
      end
    end
    $display("causes: ok %0d tag %0d len %0d key %0d pd %0d access %0d bounds %0d",
             cause_hits[DROP_NONE], cause_hits[DROP_READ_TAG], cause_hits[DROP_READ_LEN],
             cause_hits[DROP_KEY], cause_hits[DROP_PD], cause_hits[DROP_ACCESS],
             cause_hits[DROP_BOUNDS]);

    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
