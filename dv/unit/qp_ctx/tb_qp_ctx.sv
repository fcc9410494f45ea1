// Unit testbench of the queue-pair context pipeline against a serial model.
module tb_qp_ctx;
  import jsl_pkg::*;

  localparam int QPS = 16;
  localparam int QA_W = $clog2(QPS);
  localparam int BITMAPS = 4;
  localparam int PEERS = 8;
  localparam int ACTIVE = 6;  // QPs carrying traffic
  localparam int CHUNK_IDS = 12;
  localparam int RDJOB_IDS = 16;
  localparam int RUN_CYCLES = 40000;
  localparam int RESET_AT = 22000;
  localparam int WATCHDOG = 200000;
  localparam int unsigned PSN_MOD = 1 << PSN_W;
  localparam int MRS = 5;
  localparam int US_CYCLES = 8;  // a short microsecond, so that holes grow old under traffic
  localparam int M1_DELAY = 5;  // cycles from the grant to the first modify stage

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   failures = 0;
  cfg_t cfg;

  always #2 clk = !clk;

  // INTERFACES
  jsl_stream_if #(.T(rx_desc_t)) desc ();
  jsl_cmd_if cmd ();
  jsl_stream_if #(.T(ctx_op_t)) op_probe ();
  jsl_stream_if #(.T(ctx_op_t)) op_retire ();
  jsl_stream_if #(.T(ctx_op_t)) op_job ();
  jsl_stream_if #(.T(ctx_op_t)) op_rq ();
  jsl_lookup_if #(
      .REQ_T(chk_req_t),
      .RSP_T(chk_rsp_t)
  ) chk ();
  jsl_stream_if #(.T(chunk_t)) rx_chunk ();
  jsl_event_if #(.T(chunk_t)) rx_chunk_free ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_owner ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_want ();
  logic pool_short;
  jsl_stream_if #(.T(rdjob_t)) rdjob ();
  jsl_bcast_if #(.T(verdict_t)) v_place ();
  jsl_bcast_if #(.T(verdict_t)) v_cmpl ();
  jsl_bcast_if #(.T(verdict_t)) v_ack ();
  jsl_bcast_if #(.T(verdict_t)) v_retx ();
  jsl_bcast_if #(.T(verdict_t)) v_path ();
  jsl_bcast_if #(.T(verdict_t)) v_sched ();
  jsl_bcast_if #(.T(verdict_t)) v_csr ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();

  jsl_qp_ctx #(
      .QPS    (QPS),
      .BITMAPS(BITMAPS),
      .PEERS  (PEERS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .desc         (desc),
      .cmd          (cmd),
      .op_probe     (op_probe),
      .op_retire    (op_retire),
      .op_job       (op_job),
      .op_rq        (op_rq),
      .chk          (chk),
      .rx_chunk     (rx_chunk),
      .rx_owner     (rx_owner),
      .rx_chunk_free(rx_chunk_free),
      .rx_want      (rx_want),
      .pool_short   (pool_short),
      .rdjob        (rdjob),
      .v_place      (v_place),
      .v_cmpl       (v_cmpl),
      .v_ack        (v_ack),
      .v_retx       (v_retx),
      .v_path       (v_path),
      .v_sched      (v_sched),
      .v_csr        (v_csr),
      .qp_err       (qp_err)
  );

  // MEMORY REGIONS SEEN BY THE CHECK PORT MODEL
  typedef struct {
    bit valid;
    logic [MR_TAG_W-1:0] tag;
    logic [15:0] pd;
    logic [2:0] rights;
    longint unsigned base;
    longint unsigned len;
  } region_t;

  region_t mr[MRS];

  function automatic logic [KEY_W-1:0] key_of(int index);
    return {mr[index].tag, MR_IDX_W'(index)};
  endfunction

  function automatic chk_rsp_t check_model(chk_req_t req);
    chk_rsp_t rsp;
    int index;
    int need;
    rsp = '0;
    rsp.ok = 1'b1;
    if (req.kind == CHK_READ_RESP) begin
      if (req.rd_tag[0]) begin
        rsp.ok = 1'b0;
        rsp.cause = DROP_READ_TAG;
      end else if (req.rd_tag[1] || (longint'(req.addr) + req.len > longint'(req.mlen))) begin
        rsp.ok = 1'b0;
        rsp.cause = DROP_READ_LEN;
        rsp.cnt_idx = req.rd_tag[CNT_IDX_W-1:0];
      end else begin
        rsp.haddr   = 64'h5000_0000 + 64'(req.rd_tag) * 64'h1000 + req.addr;
        rsp.cnt_idx = req.rd_tag[CNT_IDX_W-1:0];
      end
      return rsp;
    end
    index = int'(req.key[MR_IDX_W-1:0]);
    need = (req.kind == CHK_SEND) ? RIGHT_LOCAL_WRITE :
           (req.kind == CHK_READ_REQ) ? RIGHT_REMOTE_READ : RIGHT_REMOTE_WRITE;
    if (index >= MRS || !mr[index].valid || mr[index].tag != req.key[KEY_W-1:MR_IDX_W]) begin
      rsp.ok = 1'b0;
      rsp.cause = DROP_KEY;
    end else if (mr[index].pd != req.pd) begin
      rsp.ok = 1'b0;
      rsp.cause = DROP_PD;
    end else if (!mr[index].rights[need]) begin
      rsp.ok = 1'b0;
      rsp.cause = DROP_ACCESS;
    end else if (req.addr < mr[index].base ||
                 req.addr + req.len > mr[index].base + mr[index].len) begin
      rsp.ok = 1'b0;
      rsp.cause = DROP_BOUNDS;
    end else begin
      rsp.haddr = req.addr;
    end
    return rsp;
  endfunction

  // REFERENCE MODEL STATE
  qp_state_e m_state[QPS];
  logic [GEN_W-1:0] m_gen[QPS];
  qp_cfg_t m_cfg[QPS];
  int unsigned m_cum[QPS];
  int unsigned m_high[QPS];
  bit m_has[QPS];
  bit m_rcv[QPS][WIN];
  bit m_nacked[QPS];  // hole at the cumulative point NACKed
  int unsigned m_tick[QPS];  // tick at which that hole was first overtaken
  bit m_started;  // the operation took a new tick for the hole at the cumulative point
  int unsigned tick_at[int];  // tick of the loss decision in each cycle
  int unsigned tb_us_count;
  int unsigned tb_tick;
  logic [15:0] m_pi[QPS];
  logic [15:0] m_ci[QPS];
  int unsigned m_head[QPS];
  bit m_open[QPS][MSG_WIN];
  logic [31:0] m_mlen[QPS][MSG_WIN];
  opcode_e m_mop[QPS][MSG_WIN];
  bit m_chunk_valid[QPS];
  int unsigned m_lag[QPS];  // retirements not advertised
  chunk_t m_chunk[QPS];
  int m_rd[QPS];  // Reads with READ_RESPs still to send
  int m_held[QPS];  // read job records held
  peer_t m_peer[PEERS];
  int m_avail;
  int free_stamp[$];

  // operations in the order the pipeline took them
  typedef struct {
    int acc;
    bit peer_write;
    ctx_kind_e kind;
    rx_desc_t desc;
    ctx_op_t op;
    cmd_t cmd;
    bit req_seen;
    chk_req_t req;
    chk_rsp_t rsp;
  } rec_t;

  typedef struct {
    verdict_t v;
    bit in_range;
  } expect_t;

  rec_t taken[$];

  function automatic rec_t blank_rec(ctx_kind_e kind, int acc);
    rec_t r;
    r.acc = acc;
    r.peer_write = 0;
    r.kind = kind;
    r.desc = '0;
    r.op = '0;
    r.cmd = '0;
    r.req_seen = 0;
    r.req = '0;
    r.rsp = '0;
    return r;
  endfunction
  expect_t expected[$];
  chunk_t exp_chunk_free[$];
  int exp_want[$];
  qp_err_t exp_err[$];

  // COVERAGE OF THE STIMULUS
  int seen_cause[DROP_CAUSES];
  int n_accept, n_gap, n_retire, n_chunk_free, n_probe, n_cmd, n_hold, n_dup_dead_key;
  int n_back_to_back, n_job, n_rq, n_fatal, n_first_cycle, n_cmd_meet;
  int n_mr_slot;
  int mr_slots[$];  // grant cycles of MR_WRITE commands
  int n_want, n_owned_refusal, n_frozen, n_thaw;
  int n_gap_arrival, n_gap_keep, n_gap_probe, n_young, n_restart;
  int last_cmd_cycle;
  int last_cmd_qp;

  function automatic int unsigned wrap(longint value);
    return int'(value & (PSN_MOD - 1));
  endfunction

  function automatic bit peer_match(rx_desc_t d, int q);
    peer_t p;
    p = m_peer[m_cfg[q].peer%PEERS];
    if (int'(m_cfg[q].peer) >= PEERS) return 1'b0;
    return p.valid && (p.ipv6 == d.ipv6) &&
           (d.ipv6 ? (p.ip == d.src_ip) : (p.ip[31:0] == d.src_ip[31:0]));
  endfunction

  function automatic chk_req_t expected_req(rx_desc_t d, int q);
    chk_req_t r;
    logic [23:0] ring_index;
    r = '0;
    r.qpn = QPN_W'(d.th.dqpn);
    r.gen = d.th.dgen;
    r.pd = m_cfg[q].pd;
    r.rd_tag = d.th.rd_tag;
    r.mlen = d.th.mlen;
    r.len = 32'(d.pay_len);
    case (d.th.opcode)
      OP_SEND: begin
        ring_index = d.th.recv_idx % (24'd1 << m_cfg[q].rq_log2);
        r.kind = CHK_SEND;
        r.key = m_cfg[q].rq_lkey;
        r.addr = m_cfg[q].rq_base + (64'(ring_index) << m_cfg[q].rq_slot_log2) + 64'(d.th.moff);
      end
      OP_READ_REQ: begin
        r.kind = CHK_READ_REQ;
        r.key  = d.th.rkey;
        r.addr = d.th.va;
        r.len  = d.th.mlen;
      end
      OP_READ_RESP: begin
        r.kind = CHK_READ_RESP;
        r.addr = 64'(d.th.moff);
      end
      default: begin
        r.kind = CHK_WRITE;
        r.key  = d.th.rkey;
        r.addr = d.th.va + 64'(d.th.moff);
      end
    endcase
    return r;
  endfunction

  task automatic fail(string what);
    failures++;
    if (failures < 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic model_reset();
    for (int q = 0; q < QPS; q++) begin
      m_state[q] = QPS_NONE;
      m_gen[q]   = '0;
      m_cfg[q]   = '0;
      m_cum[q]   = 0;
      m_high[q]  = 0;
      m_has[q]   = 0;
      for (int i = 0; i < WIN; i++) m_rcv[q][i] = 0;
      m_nacked[q] = 0;
      m_tick[q] = 0;
      m_pi[q] = '0;
      m_ci[q] = '0;
      m_head[q] = 0;
      for (int s = 0; s < MSG_WIN; s++) begin
        m_open[q][s] = 0;
        m_mlen[q][s] = '0;
        m_mop[q][s]  = OP_WRITE;
      end
      m_chunk_valid[q] = 0;
      m_chunk[q] = '0;
      m_lag[q] = 0;
      m_rd[q] = 0;
      m_held[q] = 0;
    end
    for (int p = 0; p < PEERS; p++) m_peer[p] = '0;
    m_avail = BITMAPS;
    free_stamp.delete();
    taken.delete();
    expected.delete();
    exp_chunk_free.delete();
    exp_want.delete();
    exp_err.delete();
  endtask

  // return the bitmap, chunk and open messages of a QP
  task automatic model_abandon(int q);
    if (m_has[q]) free_stamp.push_back(cycle);
    m_has[q] = 0;
    m_nacked[q] = 0;
    for (int i = 0; i < WIN; i++) m_rcv[q][i] = 0;
    for (int s = 0; s < MSG_WIN; s++) m_open[q][s] = 0;
    if (m_chunk_valid[q]) exp_chunk_free.push_back(m_chunk[q]);
    m_chunk_valid[q] = 0;
    m_lag[q] = 0;
  endtask

  function automatic void model_state(int q, int acc, inout verdict_t v);
    int unsigned age;
    int unsigned limit;
    v.cum_psn = PSN_W'(m_cum[q]);
    v.credit = MSN_W'(m_head[q] - m_lag[q]);
    v.sack_present = m_has[q];
    v.sack = '0;
    if (m_has[q]) begin
      for (int i = 0; i < WIN; i++) v.sack[i] = m_rcv[q][(m_cum[q]+i)%WIN];
    end
    v.gap_wait = m_has[q] && !m_nacked[q] && (m_state[q] inside {QPS_RTR, QPS_RTS});
    // ticks left until the hole is old, as read in the first modify cycle
    age = (tick_at[acc+M1_DELAY] - m_tick[q]) & ((1 << TICK_W) - 1);
    limit = (m_cfg[q].reorder_us == 0) ? 2 : m_cfg[q].reorder_us + 1;
    v.gap_left = (age >= limit) ? '0 : LEFT_W'(limit - age);
    v.gap_start = m_started;
    v.peer = m_cfg[q].peer;
    v.rqpn = m_cfg[q].rqpn;
    v.rgen = m_cfg[q].rgen;
    v.recv_cq = m_cfg[q].recv_cq;
  endfunction

  // A hole is old once R + 1 ticks have passed since its tick, with 0 taken as 1.
  function automatic bit hole_due(int q, int acc);
    int unsigned age;
    int unsigned limit;
    age = (tick_at[acc+M1_DELAY] - m_tick[q]) & ((1 << TICK_W) - 1);
    limit = (m_cfg[q].reorder_us == 0) ? 2 : m_cfg[q].reorder_us + 1;
    return m_has[q] && !m_nacked[q] && (age >= limit);
  endfunction

  task automatic gap_nack(int q, inout verdict_t v);
    v.nack = NACK_GAP;
    v.nack_psn = PSN_W'(m_cum[q]);
    m_nacked[q] = 1;
    n_gap++;
  endtask

  // SERIAL MODEL OF ONE PACKET
  task automatic model_packet(input rec_t r, inout verdict_t v, output bit in_range);
    rx_desc_t d;
    opcode_e op;
    int q;
    bit tracked, control, window, state_ok;
    int unsigned p, c, ahead, behind, slot;
    bit is_new, is_dup, need_bmp, msn_out, slot_open, need_chunk, fatal, prot, chunk_ok, due;
    drop_e cause;
    chk_req_t req;
    chk_rsp_t rsp;
    logic [32:0] msg_end, slot_size;
    d = r.desc;
    op = d.th.opcode;
    v.desc = d;
    // a chunk held for another QP is not offered to this one
    chunk_ok = rx_chunk.valid && (!rx_owner.valid || int'(rx_owner.data) == int'(d.th.dqpn));
    v.qpn = QPN_W'(d.th.dqpn);
    in_range = d.th.dqpn < QPS;
    if (!in_range) begin
      v.decision = VD_DROP;
      v.cause = DROP_QPN_RANGE;
      seen_cause[DROP_QPN_RANGE]++;
      return;
    end
    q = int'(d.th.dqpn);
    tracked = op inside {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ, OP_READ_RESP};
    control = op inside {OP_ACK, OP_ACK_REQ, OP_PROBE, OP_PROBE_REPLY};
    window = op inside {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ};
    state_ok = control ? (m_state[q] == QPS_RTS) : (m_state[q] inside {QPS_RTR, QPS_RTS});
    cause = DROP_NONE;
    prot = 0;
    p = d.th.psn;
    c = m_cum[q];
    ahead = wrap(longint'(p) - c);
    behind = wrap(longint'(c) - p);
    is_new = 0;
    is_dup = 0;
    if (ahead < WIN) begin
      if (m_has[q] && m_rcv[q][p%WIN]) is_dup = 1;
      else is_new = 1;
    end else if (behind >= 1 && behind <= WIN) begin
      is_dup = 1;
    end
    slot = d.th.msn % MSG_WIN;
    msn_out = wrap(longint'(d.th.msn) - m_head[q]) >= MSG_WIN;
    slot_open = !msn_out && m_open[q][slot];
    need_bmp = (ahead != 0) && !m_has[q];
    need_chunk = !slot_open && !m_chunk_valid[q];
    msg_end = 33'(d.th.moff) + 33'(d.pay_len);
    slot_size = 33'd1 << m_cfg[q].rq_slot_log2;
    req = expected_req(d, q);
    rsp = r.rsp;
    if (tracked) begin
      if (!r.req_seen) fail($sformatf("no check request for qp %0d psn %0h", q, p));
      else if (r.req !== req) begin
        fail($sformatf("check request of qp %0d psn %0h: %p, expected %p", q, p, r.req, req));
      end
    end

    if (!state_ok) cause = DROP_QP_STATE;
    else if (d.th.dgen != m_gen[q]) cause = DROP_GEN;
    else if (!peer_match(d, q)) cause = DROP_SRC;
    else if (control) cause = DROP_NONE;
    else if (!tracked) cause = DROP_OPCODE_ROLE;
    else if (is_dup) cause = DROP_DUPLICATE;
    else if (!is_new) cause = DROP_PSN_WINDOW;
    else if ((op == OP_READ_REQ && d.pay_len != 0) || (op == OP_READ_RESP && m_state[q] == QPS_RTR) ||
             (window && slot_open && m_mop[q][slot] != op))
      cause = DROP_OPCODE_ROLE;
    else if (msg_end > 33'(d.th.mlen)) cause = DROP_MSG_RANGE;
    else if (int'(d.pay_len) > (1 << m_cfg[q].mtu_log2)) cause = DROP_PAY_MTU;
    else if (!rsp.ok) begin
      prot  = 1;
      cause = rsp.cause;
      // a refused READ_RESP names its Read, so the requester can fail it
      if (op == OP_READ_RESP && cause != DROP_READ_TAG) v.cnt_idx = rsp.cnt_idx;
    end else if (op == OP_SEND && (16'(d.th.recv_idx) - m_ci[q]) >= (m_pi[q] - m_ci[q]))
      cause = DROP_RQ_EMPTY;
    else if (op == OP_SEND && (msg_end > slot_size || 33'(d.th.mlen) > slot_size))
      cause = DROP_RQ_OVERRUN;
    else if (need_bmp && m_avail == 0) cause = DROP_BMP_POOL;
    else if (window && (msn_out || (need_chunk && !chunk_ok))) cause = DROP_MSG_WINDOW;
    else if (window && slot_open && m_mlen[q][slot] != d.th.mlen) cause = DROP_MSG_LEN;
    else if (op == OP_READ_REQ && (m_rd[q] >= m_cfg[q].max_rd || m_held[q] >= RD_HELD ||
                                   !rdjob.valid))
      cause = DROP_READ_JOBS;

    v.cause = cause;
    v.decision = (cause == DROP_NONE) ? VD_ACCEPT : (cause == DROP_DUPLICATE) ? VD_DUP : VD_DROP;
    if (cause == DROP_MSG_WINDOW && !msn_out) begin
      exp_want.push_back(q);
      n_want++;
      if (rx_chunk.valid) n_owned_refusal++;
    end
    v.nack = NACK_NONE;
    v.nack_psn = d.th.psn;
    if (prot) v.nack = NACK_PROT;
    else if (cause inside {DROP_OPCODE_ROLE, DROP_MSG_RANGE, DROP_PAY_MTU, DROP_MSG_LEN, DROP_RQ_OVERRUN})
      v.nack = NACK_INVALID;
    else if (cause inside {DROP_BMP_POOL, DROP_MSG_WINDOW, DROP_READ_JOBS}) v.nack = NACK_RESOURCE;
    else if (cause == DROP_RQ_EMPTY) v.nack = NACK_RNR;
    fatal = (v.nack == NACK_PROT) || (v.nack == NACK_INVALID);
    seen_cause[cause]++;
    if (cause == DROP_DUPLICATE && tracked && !check_model(req).ok) n_dup_dead_key++;

    if (fatal) begin
      qp_err_t e;
      n_fatal++;
      m_state[q] = QPS_ERROR;
      model_abandon(q);
      e.qpn = QPN_W'(q);
      e.gen = m_gen[q];
      e.status = (v.nack == NACK_INVALID) ? ST_REMOTE_INV :
                 (op == OP_READ_RESP) ? ST_LOCAL_PROT : ST_REMOTE_PROT;
      exp_err.push_back(e);
    end

    // Every packet that reaches the PSN check looks at the age of the oldest hole.
    due = hole_due(q, r.acc);
    if (m_has[q] && !m_nacked[q] && !due && state_ok && d.th.dgen == m_gen[q]) n_young++;

    if (cause == DROP_NONE && tracked) begin
      int unsigned new_cum;
      n_accept++;
      if (ahead == 0) begin
        new_cum = wrap(longint'(c) + 1);
        while (m_has[q] && m_rcv[q][new_cum%WIN]) begin
          m_rcv[q][new_cum%WIN] = 0;
          new_cum = wrap(longint'(new_cum) + 1);
        end
        m_cum[q] = new_cum;
        if (m_has[q] && wrap(longint'(m_high[q]) - new_cum) >= WIN) begin
          m_has[q] = 0;
          m_nacked[q] = 0;
          free_stamp.push_back(cycle);
        end else if (m_has[q]) begin
          // the next hole starts young
          m_tick[q] = tick_at[r.acc+M1_DELAY];
          m_nacked[q] = 0;
          m_started = 1;
          n_restart++;
        end
      end else begin
        if (!m_has[q]) begin
          m_avail--;
          m_has[q]  = 1;
          m_high[q] = p;
          m_tick[q] = tick_at[r.acc+M1_DELAY];
          m_nacked[q] = 0;
          m_started = 1;
        end else begin
          if (ahead > wrap(longint'(m_high[q]) - c)) m_high[q] = p;
          if (due) begin
            gap_nack(q, v);
            n_gap_arrival++;
          end
        end
        m_rcv[q][p%WIN] = 1;
      end
      v.haddr = rsp.haddr;
      if (window) begin
        if (!slot_open) begin
          v.msg_open = 1;
          m_open[q][slot] = 1;
          m_mlen[q][slot] = d.th.mlen;
          m_mop[q][slot] = op;
          if (!m_chunk_valid[q]) begin
            m_chunk_valid[q] = 1;
            m_chunk[q] = rx_chunk.data;
          end
        end
        v.cnt_idx = {m_chunk[q], 3'(slot)};
      end
      if (op == OP_READ_REQ) begin
        v.rdjob = rdjob.data;
        m_held[q]++;
        if (d.th.mlen != 0) m_rd[q]++;
      end
      if (op == OP_READ_RESP) v.cnt_idx = rsp.cnt_idx;
    end else if (cause == DROP_NONE) begin
      n_accept++;
    end else if (state_ok && d.th.dgen == m_gen[q] && peer_match(d, q) && tracked && !control &&
                 v.nack == NACK_NONE && due) begin
      gap_nack(q, v);
      n_gap_keep++;
    end
    v.gen = m_gen[q];
  endtask

  // SERIAL MODEL OF ONE COMMAND
  task automatic model_command(input rec_t r, inout verdict_t v, output bit in_range);
    int   q;
    cmd_t k;
    k = r.cmd;
    v.qpn = k.qpn;
    in_range = k.qpn < QPS;
    n_cmd++;
    if (!in_range) return;
    q = int'(k.qpn);
    case (k.op)
      CMD_QP_CREATE: begin
        m_cfg[q] = k.cfg;
        m_state[q] = QPS_RESET;
        m_gen[q] = k.gen;
        m_cum[q] = k.cfg.recv_psn;
        m_head[q] = 0;
        m_pi[q] = '0;
        m_ci[q] = '0;
        m_rd[q] = 0;
        m_held[q] = 0;
        model_abandon(q);
      end
      CMD_QP_MODIFY: begin
        qp_state_e old;
        old = m_state[q];
        m_cfg[q] = k.cfg;
        m_state[q] = k.cfg.state;
        m_gen[q] = k.gen;
        m_rd[q] = 0;
        m_held[q] = 0;
        if ((k.cfg.state == QPS_RTR && old != QPS_RTR) || k.cfg.state == QPS_RESET) begin
          m_cum[q]  = k.cfg.recv_psn;
          m_head[q] = 0;
          model_abandon(q);
        end
        if (k.cfg.state == QPS_RESET) begin
          m_pi[q] = '0;
          m_ci[q] = '0;
        end
        if (k.cfg.state == QPS_ERROR) model_abandon(q);
      end
      CMD_QP_DESTROY: begin
        m_state[q] = QPS_NONE;
        m_gen[q] = k.gen;
        m_head[q] = 0;
        m_pi[q] = '0;
        m_ci[q] = '0;
        m_rd[q] = 0;
        m_held[q] = 0;
        model_abandon(q);
      end
      CMD_QP_ATTR: m_cfg[q].reorder_us = k.cfg.reorder_us;
      CMD_QP_ERROR: begin
        if (m_state[q] != QPS_NONE) begin
          m_state[q] = QPS_ERROR;
          model_abandon(q);
        end
      end
      default: ;
    endcase
    v.gen = m_gen[q];
  endtask

  // SERIAL MODEL OF ONE INTERNAL OPERATION
  task automatic model_internal(input rec_t r, inout verdict_t v, output bit in_range);
    int q;
    ctx_op_t o;
    o = r.op;
    v.qpn = o.qpn;
    v.gen = o.gen;
    in_range = o.qpn < QPS;
    if (!in_range) return;
    q = int'(o.qpn);
    case (r.kind)
      CTX_RETIRE: begin
        v.retire_msn = o.msn;
        v.retire_opcode = o.opcode;
        v.rdjob = o.rdjob;
        if (o.gen == m_gen[q] && m_state[q] inside {QPS_RTR, QPS_RTS}) begin
          bit any;
          n_retire++;
          m_head[q] = wrap(longint'(o.msn) + 1);
          m_open[q][o.msn%MSG_WIN] = 0;
          if (o.opcode == OP_SEND) m_ci[q]++;
          any = 0;
          for (int s = 0; s < MSG_WIN; s++) any |= m_open[q][s];
          if (!any && m_chunk_valid[q]) begin
            exp_chunk_free.push_back(m_chunk[q]);
            m_chunk_valid[q] = 0;
            n_chunk_free++;
          end
          // a holder of a receive chunk keeps its credit while the pool is short
          if (pool_short && m_chunk_valid[q]) begin
            m_lag[q]++;
            n_frozen++;
          end else begin
            if (m_lag[q] != 0) n_thaw++;
            m_lag[q] = 0;
            v.credit_moved = 1;
          end
        end
      end
      CTX_JOB_FREE: begin
        if (o.gen == m_gen[q] && m_state[q] != QPS_NONE && m_held[q] != 0) begin
          m_held[q]--;
          n_job++;
        end
      end
      CTX_JOB_SENT: begin
        if (o.gen == m_gen[q] && m_state[q] != QPS_NONE && m_rd[q] != 0) begin
          m_rd[q]--;
          n_job++;
        end
      end
      CTX_RQ_POST: begin
        if (m_state[q] != QPS_NONE) m_pi[q] = o.index[15:0];
        v.gen = m_gen[q];
        n_rq++;
      end
      default: begin
        // the ACK timer's probe decides on a hole with no later arrival, whatever its generation
        n_probe++;
        if (m_state[q] inside {QPS_RTR, QPS_RTS} && hole_due(q, r.acc)) begin
          gap_nack(q, v);
          n_gap_probe++;
        end
      end
    endcase
  endtask

  task automatic model_step(input rec_t r);
    expect_t e;
    e.v = '0;
    e.v.kind = r.kind;
    e.v.decision = VD_ACCEPT;
    e.v.cause = DROP_NONE;
    e.in_range = 0;
    e.v.hole_probe = (r.kind == CTX_PROBE) && r.op.hole;
    m_started = 0;
    while (free_stamp.size() != 0 && free_stamp[0] <= cycle - 2) begin
      void'(free_stamp.pop_front());
      m_avail++;
    end
    if (r.peer_write) begin
      if (r.cmd.index < PEERS) m_peer[r.cmd.index] = r.cmd.peer;
      return;
    end
    case (r.kind)
      CTX_PKT: model_packet(r, e.v, e.in_range);
      CTX_CMD: model_command(r, e.v, e.in_range);
      default: model_internal(r, e.v, e.in_range);
    endcase
    if (e.in_range) model_state(int'(e.v.qpn), r.acc, e.v);
    expected.push_back(e);
  endtask

  task automatic compare_verdict(verdict_t got, expect_t e);
    verdict_t x;
    string where;
    x = e.v;
    where = $sformatf("verdict kind %0d qp %0d psn %0h", x.kind, x.qpn, x.desc.th.psn);
    if (got.kind !== x.kind || got.decision !== x.decision || got.cause !== x.cause ||
        got.qpn !== x.qpn) begin
      fail($sformatf(
           "%s: kind %0d decision %0d cause %0d qp %0d, expected %0d %0d %0d %0d",
           where,
           got.kind,
           got.decision,
           got.cause,
           got.qpn,
           x.kind,
           x.decision,
           x.cause,
           x.qpn
           ));
      return;
    end
    if (x.kind == CTX_PKT && got.desc !== x.desc) fail($sformatf("%s: descriptor differs", where));
    if (!e.in_range) return;
    if (got.gen !== x.gen) fail($sformatf("%s: gen %0d, expected %0d", where, got.gen, x.gen));
    if (got.cum_psn !== x.cum_psn || got.credit !== x.credit) begin
      fail($sformatf(
           "%s: cum %0h credit %0h, expected %0h %0h",
           where,
           got.cum_psn,
           got.credit,
           x.cum_psn,
           x.credit
           ));
    end
    if (got.sack_present !== x.sack_present || (x.sack_present && got.sack !== x.sack)) begin
      fail($sformatf(
           "%s: sack %b %h, expected %b %h",
           where,
           got.sack_present,
           got.sack,
           x.sack_present,
           x.sack
           ));
    end
    if (got.nack !== x.nack || (x.nack != NACK_NONE && got.nack_psn !== x.nack_psn)) begin
      fail($sformatf(
           "%s: nack %0d at %0h, expected %0d at %0h",
           where,
           got.nack,
           got.nack_psn,
           x.nack,
           x.nack_psn
           ));
    end
    if (got.gap_wait !== x.gap_wait) begin
      fail($sformatf("%s: hole waiting %b, expected %b", where, got.gap_wait, x.gap_wait));
    end
    // The ACK generator takes no command verdict, so their ticks left are not checked.
    if (got.gap_start !== x.gap_start || got.hole_probe !== x.hole_probe ||
        (x.gap_wait && x.kind != CTX_CMD && got.gap_left !== x.gap_left)) begin
      fail($sformatf("%s: hole start %b, ticks left %0d, hole probe %b, expected %b %0d %b", where,
                     got.gap_start, got.gap_left, got.hole_probe, x.gap_start, x.gap_left, x.hole_probe));
    end
    if (got.peer !== x.peer || got.rqpn !== x.rqpn || got.rgen !== x.rgen ||
        got.recv_cq !== x.recv_cq) begin
      fail($sformatf("%s: configuration fields differ", where));
    end
    if (x.kind == CTX_PKT && x.decision == VD_DROP && x.desc.th.opcode == OP_READ_RESP &&
        x.nack == NACK_PROT && x.cause != DROP_READ_TAG && got.cnt_idx !== x.cnt_idx) begin
      fail($sformatf(
           "%s: refused READ_RESP names counter %0d, expected %0d", where, got.cnt_idx, x.cnt_idx));
    end
    if (x.kind == CTX_PKT && x.decision == VD_ACCEPT &&
        !(x.desc.th.opcode inside {OP_ACK, OP_ACK_REQ, OP_PROBE, OP_PROBE_REPLY})) begin
      if (got.haddr !== x.haddr || got.cnt_idx !== x.cnt_idx || got.msg_open !== x.msg_open) begin
        fail($sformatf(
             "%s: haddr %h cnt %0d open %b, expected %h %0d %b",
             where,
             got.haddr,
             got.cnt_idx,
             got.msg_open,
             x.haddr,
             x.cnt_idx,
             x.msg_open
             ));
      end
      if (x.desc.th.opcode == OP_READ_REQ && got.rdjob !== x.rdjob) begin
        fail($sformatf("%s: read job %0d, expected %0d", where, got.rdjob, x.rdjob));
      end
    end
    if (x.kind == CTX_RETIRE) begin
      if (got.retire_msn !== x.retire_msn || got.retire_opcode !== x.retire_opcode ||
          got.rdjob !== x.rdjob || got.credit_moved !== x.credit_moved) begin
        fail($sformatf("%s: retire fields differ", where));
      end
    end
  endtask

  // STIMULUS STATE
  logic [GEN_W-1:0] tb_gen[QPS];
  logic [15:0] tb_pi[QPS];
  bit tb_dead[QPS];
  rx_desc_t desc_q[$];
  ctx_op_t probe_q[$];
  ctx_op_t retire_q[$];
  ctx_op_t job_q[$];
  ctx_op_t rq_q[$];
  cmd_t cmd_q[$];
  chunk_t chunk_pool[$];
  rdjob_t rdjob_pool[$];
  bit cmd_wait_done;
  int hold_left[7];
  bit traffic;

  // completion side as the tracker would drive it
  typedef struct {
    bit open;
    logic [31:0] mlen;
    longint bytes;
    opcode_e opcode;
    rdjob_t rdjob;
  } tb_msg_t;
  tb_msg_t tb_msg[QPS][MSG_WIN];

  function automatic tb_msg_t blank_msg();
    tb_msg_t m;
    m.open   = 0;
    m.mlen   = '0;
    m.bytes  = 0;
    m.opcode = OP_WRITE;
    m.rdjob  = '0;
    return m;
  endfunction
  int unsigned tb_head[QPS];
  logic [GEN_W-1:0] tb_msg_gen[QPS];
  rx_desc_t recent[QPS][$];

  function automatic qp_cfg_t qp_config(int q, qp_state_e state);
    qp_cfg_t c;
    c = '0;
    c.state = state;
    c.peer = PEER_W'(q % 4);
    c.rqpn = WIRE_QPN_W'(100 + q);
    c.rgen = 8'd7;
    c.pd = 16'h11;
    c.mtu_log2 = (q == 4) ? 4'd10 : 4'd12;
    c.rq_base = 64'h3000_0000;
    c.rq_log2 = 4'd3;
    c.rq_slot_log2 = 5'd12;
    c.rq_lkey = key_of(3);
    c.recv_cq = CQ_W'(q);
    c.max_rd = 3'd2;
    c.reorder_us = 8'd4;
    c.recv_psn = (q < 2) ? PSN_W'(PSN_MOD - 40 - 7 * q) : PSN_W'(1000 * q + 5);
    return c;
  endfunction

  task automatic push_qp_cmd(cmd_op_e op, int q, qp_state_e state);
    cmd_t k;
    k = '0;
    k.op = op;
    k.qpn = QPN_W'(q);
    if (op != CMD_QP_ATTR && op != CMD_QP_ERROR) tb_gen[q] = tb_gen[q] + 8'd1;
    k.gen = tb_gen[q];
    k.cfg = qp_config(q, state);
    if (op == CMD_QP_ATTR) k.cfg.reorder_us = 8'($urandom_range(0, 12));
    cmd_q.push_back(k);
  endtask

  task automatic push_setup();
    for (int p = 0; p < 4; p++) begin
      cmd_t k;
      k = '0;
      k.op = CMD_PEER_WRITE;
      k.index = MR_IDX_W'(p);
      k.peer.valid = 1'b1;
      k.peer.ipv6 = (p == 2);
      k.peer.ip = (p == 2) ? {32'h20010db8, 64'h0, 32'h100 + p} : 128'(32'h0a000001 + p);
      k.peer.mac = 48'h02_00_00_00_00_00 + 48'(p);
      cmd_q.push_back(k);
    end
    begin
      cmd_t k;
      k = '0;
      k.op = CMD_MR_WRITE;
      cmd_q.push_back(k);
    end
    for (int q = 0; q < ACTIVE; q++) begin
      push_qp_cmd(CMD_QP_CREATE, q, QPS_RESET);
      push_qp_cmd(CMD_QP_MODIFY, q, QPS_RTR);
      push_qp_cmd(CMD_QP_MODIFY, q, QPS_RTS);
      tb_dead[q] = 0;
    end
  endtask

  task automatic tb_reset();
    desc_q.delete();
    probe_q.delete();
    retire_q.delete();
    job_q.delete();
    rq_q.delete();
    cmd_q.delete();
    chunk_pool.delete();
    rdjob_pool.delete();
    for (int i = 0; i < CHUNK_IDS; i++) chunk_pool.push_back(chunk_t'(i + 20));
    for (int i = 0; i < RDJOB_IDS; i++) rdjob_pool.push_back(rdjob_t'(i + 40));
    for (int q = 0; q < QPS; q++) begin
      tb_gen[q] = 8'(q * 16);
      tb_pi[q] = '0;
      tb_dead[q] = 1;
      tb_head[q] = 0;
      tb_msg_gen[q] = '0;
      recent[q].delete();
      for (int s = 0; s < MSG_WIN; s++) tb_msg[q][s] = blank_msg();
    end
    for (int i = 0; i < 7; i++) hold_left[i] = 0;
    cmd_wait_done = 0;
    model_reset();
  endtask

  // PACKET GENERATOR, STEERED BY THE MODEL SO THAT DEEP CHECKS ARE REACHED
  function automatic rx_desc_t make_packet(int q);
    rx_desc_t d;
    int r;
    int unsigned c, mtu, slot;
    opcode_e op;
    peer_t   p;
    d = '0;
    r = $urandom_range(0, 99);
    if (r < 30) op = OP_WRITE;
    else if (r < 40) op = OP_WRITE_IMM;
    else if (r < 62) op = OP_SEND;
    else if (r < 72) op = OP_READ_REQ;
    else if (r < 82) op = OP_READ_RESP;
    else if (r < 86) op = OP_ACK;
    else if (r < 89) op = OP_ACK_REQ;
    else if (r < 91) op = OP_PROBE;
    else if (r < 93) op = OP_PROBE_REPLY;
    else begin
      // resend an earlier packet of this QP
      if (recent[q].size() != 0) return recent[q][$urandom_range(0, recent[q].size()-1)];
      op = OP_WRITE;
    end
    d.th.opcode = op;
    d.th.dqpn   = WIRE_QPN_W'(q);
    if ($urandom_range(0, 199) == 0) d.th.dqpn = WIRE_QPN_W'(QPS + $urandom_range(0, 100));
    d.th.dgen = ($urandom_range(0, 99) < 3) ? tb_gen[q] + 8'd1 : tb_gen[q];
    p = m_peer[q%4];
    d.ipv6 = p.ipv6;
    d.src_ip = p.ip;
    if ($urandom_range(0, 99) < 3) d.src_ip[3:0] = d.src_ip[3:0] + 4'd1;
    d.ecn_ce = ($urandom_range(0, 9) == 0);
    d.udp_sport = 16'($urandom);
    d.row = ROW_W'($urandom);
    d.end_row = d.row + ROW_W'(2);
    d.pay_off = 8'($urandom_range(0, 200));

    c = m_cum[q];
    r = $urandom_range(0, 99);
    if (r < 30) d.th.psn = PSN_W'(c);
    else if (r < 75) d.th.psn = PSN_W'(wrap(longint'(c) + $urandom_range(1, 12)));
    else if (r < 85) d.th.psn = PSN_W'(wrap(longint'(c) - $urandom_range(1, WIN)));
    else if (r < 90) d.th.psn = PSN_W'($urandom);
    else d.th.psn = PSN_W'(wrap(longint'(c) + $urandom_range(13, WIN)));

    d.th.msn = MSN_W
        '(m_head[q] + (($urandom_range(0, 99) < 4) ? $urandom_range(8, 10) : $urandom_range(0, 5)));
    slot = d.th.msn % MSG_WIN;
    mtu = (q == 4) ? 1024 : 4096;
    if (m_open[q][slot] && $urandom_range(0, 99) < 97) begin
      d.th.mlen = m_mlen[q][slot];
      if ($urandom_range(0, 99) < 97) begin
        d.th.opcode = m_mop[q][slot];
        op = d.th.opcode;
      end
    end else begin
      case ($urandom_range(
          0, 4
      ))
        0: d.th.mlen = 0;
        1: d.th.mlen = 256;
        2: d.th.mlen = 1000;
        3: d.th.mlen = 4096;
        default: d.th.mlen = 8000;
      endcase
    end
    if (op == OP_SEND && d.th.mlen > 4096 && $urandom_range(0, 99) < 75) d.th.mlen = 3000;
    if (op == OP_READ_REQ) begin
      d.th.moff = 0;
      d.pay_len = ($urandom_range(0, 99) < 1) ? PAYLEN_W'(64) : '0;
    end else if (d.th.mlen == 0) begin
      d.th.moff = 0;
      d.pay_len = '0;
    end else begin
      int unsigned segments, segment;
      segments  = (d.th.mlen + mtu - 1) / mtu;
      segment   = $urandom_range(0, segments - 1);
      d.th.moff = segment * mtu;
      d.pay_len = PAYLEN_W'((d.th.mlen - d.th.moff > mtu) ? mtu : d.th.mlen - d.th.moff);
      if ($urandom_range(0, 99) < 1) d.pay_len = d.pay_len + PAYLEN_W'(100);
      if (q == 4 && $urandom_range(0, 99) < 5 && d.th.mlen >= 2048) begin
        d.th.moff = 0;
        d.pay_len = PAYLEN_W'(2048);
      end
    end

    case (op)
      OP_WRITE, OP_WRITE_IMM: begin
        r = $urandom_range(0, 99);
        if (r < 96) begin
          d.th.rkey = key_of(1);
          d.th.va   = mr[1].base + 64'($urandom_range(0, 1000) * 64);
        end else if (r < 97) begin
          d.th.rkey = key_of(2);
          d.th.va   = mr[2].base;
        end else if (r < 98) begin
          d.th.rkey = key_of(4);
          d.th.va   = mr[4].base;
        end else if (r < 99) begin
          d.th.rkey = key_of(1);
          d.th.va   = mr[1].base + mr[1].len - 64'd512;
        end else begin
          d.th.rkey = key_of(1) ^ 32'h0004_0000;
          d.th.va   = mr[1].base;
        end
        d.th.imm = $urandom;
      end
      OP_SEND: begin
        int unsigned posted;
        posted = 16'(m_pi[q] - m_ci[q]);
        d.th.recv_idx = 24'(m_ci[q] + 16'($urandom_range(0, posted)));
      end
      OP_READ_REQ: begin
        d.th.rkey = ($urandom_range(0, 99) < 98) ? key_of(2) : key_of(1);
        d.th.va = mr[2].base + 64'($urandom_range(0, 100) * 64);
        d.th.rd_tag = 24'($urandom);
      end
      OP_READ_RESP: begin
        d.th.rd_tag = {
          12'($urandom), 10'($urandom), ($urandom_range(0, 99) < 2), ($urandom_range(0, 99) < 2)
        };
      end
      default: ;
    endcase
    return d;
  endfunction

  // VERDICT SIDE: COMPLETION TRACKER STAND-IN
  task automatic follow_verdict(verdict_t v);
    int q;
    int slot;
    q = int'(v.qpn);
    if (v.kind == CTX_CMD || (v.nack inside {NACK_PROT, NACK_INVALID})) begin
      if (q < QPS) begin
        tb_head[q] = 0;
        tb_msg_gen[q] = v.gen;
        for (int s = 0; s < MSG_WIN; s++) tb_msg[q][s] = blank_msg();
        if (v.kind != CTX_CMD) tb_dead[q] = 1;
      end
      return;
    end
    if (v.kind != CTX_PKT || v.decision != VD_ACCEPT) return;
    if (!(v.desc.th.opcode inside {OP_WRITE, OP_WRITE_IMM, OP_SEND, OP_READ_REQ})) return;
    slot = v.desc.th.msn % MSG_WIN;
    if (recent[q].size() > 12) void'(recent[q].pop_front());
    recent[q].push_back(v.desc);
    if (v.msg_open) begin
      tb_msg[q][slot].open = 1;
      tb_msg[q][slot].mlen = v.desc.th.mlen;
      tb_msg[q][slot].bytes = 0;
      tb_msg[q][slot].opcode = v.desc.th.opcode;
      tb_msg[q][slot].rdjob = v.rdjob;
      tb_msg_gen[q] = v.gen;
    end
    tb_msg[q][slot].bytes += longint'(v.desc.pay_len);
  endtask

  task automatic retire_ready();
    for (int q = 0; q < ACTIVE; q++) begin
      int slot;
      slot = tb_head[q] % MSG_WIN;
      if (tb_msg[q][slot].open && (tb_msg[q][slot].bytes >= longint'(tb_msg[q][slot].mlen) ||
                                   tb_msg[q][slot].opcode == OP_READ_REQ) &&
          $urandom_range(
              0, 3
          ) == 0) begin
        ctx_op_t o;
        o = '0;
        o.kind = CTX_RETIRE;
        o.qpn = QPN_W'(q);
        o.gen = tb_msg_gen[q];
        o.msn = MSN_W'(tb_head[q]);
        o.opcode = tb_msg[q][slot].opcode;
        o.rdjob = tb_msg[q][slot].rdjob;
        retire_q.push_back(o);
        if (o.opcode == OP_READ_REQ) begin
          ctx_op_t j;
          j = '0;
          j.kind = CTX_JOB_SENT;
          j.qpn = o.qpn;
          j.gen = o.gen;
          j.rdjob = o.rdjob;
          if (tb_msg[q][slot].mlen != 0) job_q.push_back(j);
          j.kind = CTX_JOB_FREE;
          job_q.push_back(j);
        end
        tb_msg[q][slot] = blank_msg();
        tb_head[q]++;
      end
    end
  endtask

  // CHECK PORT SERVER
  logic rsp_valid_line[8];
  chk_rsp_t rsp_line[8];

  // STREAM SOURCES
  bit desc_v, probe_v, retire_v, job_v, rq_v, cmd_v, chunk_v, rdjob_v;
  bit owned_v, short_v;
  int owner_q, short_left;

  task automatic drive_sources();
    // descriptors, from the first cycle after reset
    if (!desc_v || desc.ready) begin
      if (desc_v) void'(desc_q.pop_front());
      desc_v = (desc_q.size() != 0) && (!traffic || $urandom_range(0, 9) != 0);
    end
    desc.valid <= desc_v;
    desc.data  <= desc_v ? desc_q[0] : '0;

    if (!probe_v || op_probe.ready) begin
      if (probe_v) void'(probe_q.pop_front());
      probe_v = (probe_q.size() != 0);
    end
    op_probe.valid <= probe_v;
    op_probe.data  <= probe_v ? probe_q[0] : '0;

    if (!retire_v || op_retire.ready) begin
      if (retire_v) void'(retire_q.pop_front());
      retire_v = (retire_q.size() != 0) && ($urandom_range(0, 3) != 0);
    end
    op_retire.valid <= retire_v;
    op_retire.data  <= retire_v ? retire_q[0] : '0;

    if (!job_v || op_job.ready) begin
      if (job_v) void'(job_q.pop_front());
      job_v = (job_q.size() != 0) && ($urandom_range(0, 7) == 0);
    end
    op_job.valid <= job_v;
    op_job.data  <= job_v ? job_q[0] : '0;

    if (!rq_v || op_rq.ready) begin
      if (rq_v) void'(rq_q.pop_front());
      rq_v = (rq_q.size() != 0);
    end
    op_rq.valid <= rq_v;
    op_rq.data  <= rq_v ? rq_q[0] : '0;

    if (cmd_v && cmd.ready) begin
      void'(cmd_q.pop_front());
      cmd_v = 0;
      cmd_wait_done = 1;
    end
    if (!cmd_v && !cmd_wait_done && cmd_q.size() != 0) cmd_v = 1;
    cmd.valid <= cmd_v;
    cmd.cmd   <= cmd_v ? cmd_q[0] : '0;

    if (chunk_v && rx_chunk.ready) begin
      void'(chunk_pool.pop_front());
      chunk_v = 0;
    end
    if (!chunk_v) begin
      chunk_v = (chunk_pool.size() != 0) && ($urandom_range(0, 9) < 8);
      owned_v = chunk_v && short_v && ($urandom_range(0, 9) < 4);
      owner_q = $urandom_range(0, ACTIVE - 1);
    end
    rx_chunk.valid <= chunk_v;
    rx_chunk.data  <= chunk_v ? chunk_pool[0] : '0;
    rx_owner.valid <= owned_v && chunk_v;
    rx_owner.data  <= QPN_W'(owner_q);

    // shortage phases of a few hundred cycles
    if (short_left != 0) short_left--;
    else begin
      short_v = !short_v;
      short_left = $urandom_range(100, 600);
    end
    pool_short <= short_v && traffic;

    if (rdjob_v && rdjob.ready) begin
      rdjob_pool.push_back(rdjob_pool.pop_front());
      rdjob_v = 0;
    end
    if (!rdjob_v) rdjob_v = ($urandom_range(0, 9) < 8);
    rdjob.valid <= rdjob_v;
    rdjob.data  <= rdjob_v ? rdjob_pool[0] : '0;

    // sink holds
    for (int i = 0; i < 7; i++) begin
      if (hold_left[i] != 0) hold_left[i]--;
      else if (traffic && $urandom_range(0, 999) < 3) hold_left[i] = $urandom_range(5, 60);
    end
    v_place.hold <= (hold_left[0] != 0);
    v_cmpl.hold  <= (hold_left[1] != 0);
    v_ack.hold   <= (hold_left[2] != 0);
    v_retx.hold  <= (hold_left[3] != 0);
    v_path.hold  <= (hold_left[4] != 0);
    v_sched.hold <= (hold_left[5] != 0);
    v_csr.hold   <= (hold_left[6] != 0);
  endtask

  task automatic quiet_sources();
    desc_v = 0;
    probe_v = 0;
    retire_v = 0;
    job_v = 0;
    rq_v = 0;
    cmd_v = 0;
    chunk_v = 0;
    rdjob_v = 0;
    desc.valid <= 1'b0;
    op_probe.valid <= 1'b0;
    op_retire.valid <= 1'b0;
    op_job.valid <= 1'b0;
    op_rq.valid <= 1'b0;
    cmd.valid <= 1'b0;
    rx_chunk.valid <= 1'b0;
    owned_v = 0;
    short_v = 0;
    short_left = 0;
    rx_owner.valid <= 1'b0;
    pool_short <= 1'b0;
    rdjob.valid <= 1'b0;
    chk.rsp_valid <= 1'b0;
    v_place.hold <= 1'b0;
    v_cmpl.hold <= 1'b0;
    v_ack.hold <= 1'b0;
    v_retx.hold <= 1'b0;
    v_path.hold <= 1'b0;
    v_sched.hold <= 1'b0;
    v_csr.hold <= 1'b0;
    for (int i = 0; i < 8; i++) rsp_valid_line[i] = 0;
  endtask

  // TRAFFIC
  task automatic make_traffic();
    int q;
    if (desc_q.size() < 6 && $urandom_range(0, 99) < 70) begin
      q = $urandom_range(0, ACTIVE - 1);
      if ($urandom_range(0, 99) < 25) begin
        // burst of one QP, back to back
        repeat ($urandom_range(2, 4)) desc_q.push_back(make_packet(q));
      end else begin
        desc_q.push_back(make_packet(q));
      end
    end
    if ($urandom_range(0, 99) < 6 && probe_q.size() < 2) begin
      ctx_op_t o;
      o = '0;
      o.kind = CTX_PROBE;
      o.qpn = QPN_W'($urandom_range(0, ACTIVE - 1));
      o.gen = tb_gen[o.qpn];
      o.hole = ($urandom_range(0, 1) == 0);
      probe_q.push_back(o);
    end
    if ($urandom_range(0, 99) < 2 && rq_q.size() < 2) begin
      ctx_op_t o;
      q = $urandom_range(0, ACTIVE - 1);
      if (16'(tb_pi[q] - m_ci[q]) < 16'd6) begin
        tb_pi[q] = tb_pi[q] + 16'($urandom_range(1, 2));
        o = '0;
        o.kind = CTX_RQ_POST;
        o.qpn = QPN_W'(q);
        o.index = 24'(tb_pi[q]);
        rq_q.push_back(o);
      end
    end
    if ($urandom_range(0, 999) < 2) begin
      // a stale retire and job return of an old generation
      ctx_op_t o;
      o = '0;
      o.kind = CTX_RETIRE;
      o.qpn = QPN_W'($urandom_range(0, ACTIVE - 1));
      o.gen = tb_gen[o.qpn] - 8'd5;
      o.msn = MSN_W'(tb_head[o.qpn]);
      o.opcode = OP_SEND;
      retire_q.push_back(o);
      o.kind = CTX_JOB_FREE;
      job_q.push_back(o);
    end
    retire_ready();
    if (cmd_q.size() == 0 && !cmd_wait_done) begin
      for (int k = 0; k < ACTIVE; k++) begin
        if (tb_dead[k] || m_state[k] == QPS_ERROR) begin
          tb_dead[k] = 0;
          tb_pi[k]   = '0;
          push_qp_cmd(CMD_QP_DESTROY, k, QPS_NONE);
          push_qp_cmd(CMD_QP_CREATE, k, QPS_RESET);
          push_qp_cmd(CMD_QP_MODIFY, k, QPS_RTR);
          push_qp_cmd(CMD_QP_MODIFY, k, QPS_RTS);
          break;
        end
      end
      if (cmd_q.size() == 0 && $urandom_range(0, 999) < 4) begin
        q = $urandom_range(0, ACTIVE - 1);
        case ($urandom_range(
            0, 2
        ))
          0: push_qp_cmd(CMD_QP_ATTR, q, QPS_RTS);
          1: push_qp_cmd(CMD_QP_ERROR, q, QPS_ERROR);
          default: begin
            push_qp_cmd(CMD_QP_MODIFY, q, QPS_ERROR);
          end
        endcase
      end
    end
  endtask

  // CYCLE PROCESS
  int last_desc_cycle;
  int last_desc_qp;

  always @(posedge clk) begin
    // microsecond ticks, one every US_CYCLES cycles from reset
    tick_at[cycle] = tb_tick;
    if (!rst_n) begin
      tb_us_count = 0;
      tb_tick = 0;
    end else if (tb_us_count + 1 >= US_CYCLES) begin
      tb_us_count = 0;
      tb_tick = (tb_tick + 1) & ((1 << TICK_W) - 1);
    end else begin
      tb_us_count++;
    end
    if (!rst_n) begin
      quiet_sources();
    end else begin
      // operations taken in the cycle that ends now
      if (desc.valid && desc.ready) begin
        rec_t r;
        r = blank_rec(CTX_PKT, cycle);
        r.desc = desc.data;
        taken.push_back(r);
        if (last_desc_cycle == cycle - 1 && last_desc_qp == int'(desc.data.th.dqpn)) begin
          n_back_to_back++;
        end
        if (last_desc_cycle == cycle - 2 && last_desc_qp == int'(desc.data.th.dqpn)) begin
          n_back_to_back++;
        end
        last_desc_cycle = cycle;
        last_desc_qp = int'(desc.data.th.dqpn);
        if (last_cmd_qp == int'(desc.data.th.dqpn) && cycle - last_cmd_cycle <= 7) n_cmd_meet++;
      end
      if (cmd.valid && cmd.ready) begin
        rec_t r;
        r = blank_rec(CTX_CMD, cycle);
        r.cmd = cmd.cmd;
        if (cmd.cmd.op == CMD_PEER_WRITE) begin
          r.peer_write = 1;
          taken.push_back(r);
        end else if (cmd.cmd.op == CMD_MR_WRITE) begin
          mr_slots.push_back(cycle);
        end else if (cmd.cmd.op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR,
                                        CMD_QP_ERROR}) begin
          taken.push_back(r);
          last_cmd_cycle = cycle;
          last_cmd_qp = int'(cmd.cmd.qpn);
        end
      end
      if (op_probe.valid && op_probe.ready) begin
        rec_t r;
        r = blank_rec(CTX_PROBE, cycle);
        r.op = op_probe.data;
        taken.push_back(r);
      end
      if (op_retire.valid && op_retire.ready) begin
        rec_t r;
        r = blank_rec(CTX_RETIRE, cycle);
        r.op = op_retire.data;
        taken.push_back(r);
      end
      if (op_job.valid && op_job.ready) begin
        rec_t r;
        r = blank_rec(op_job.data.kind, cycle);
        r.op = op_job.data;
        taken.push_back(r);
      end
      if (op_rq.valid && op_rq.ready) begin
        rec_t r;
        r = blank_rec(CTX_RQ_POST, cycle);
        r.op = op_rq.data;
        taken.push_back(r);
      end
      if (cmd.done) begin
        if (!cmd_wait_done) fail("command done without a command");
        cmd_wait_done = 0;
      end

      // check port: record the request and answer it CHK_LAT cycles later
      // An MR_WRITE's slot sends a request of its own kind two cycles after the grant.
      if (mr_slots.size() != 0 && mr_slots[0] < cycle - 2) begin
        fail("MR_WRITE without its slot request");
        void'(mr_slots.pop_front());
      end
      if (chk.req_valid && chk.req.kind == CHK_MR_WRITE) begin
        if (mr_slots.size() == 0 || mr_slots[0] != cycle - 2) begin
          fail("MR_WRITE slot request out of place");
        end else begin
          void'(mr_slots.pop_front());
          n_mr_slot++;
        end
        rsp_valid_line[(cycle+CHK_LAT)%8] = 1;
        rsp_line[(cycle+CHK_LAT)%8] = '0;
      end else if (chk.req_valid) begin
        bit found;
        found = 0;
        foreach (taken[i]) begin
          if (taken[i].acc == cycle - 2 && !taken[i].peer_write) begin
            taken[i].req_seen = 1;
            taken[i].req = chk.req;
            taken[i].rsp = check_model(chk.req);
            found = 1;
          end
        end
        if (!found) fail("check request without an operation");
        rsp_valid_line[(cycle+CHK_LAT)%8] = 1;
        rsp_line[(cycle+CHK_LAT)%8] = check_model(chk.req);
      end
      chk.rsp_valid <= rsp_valid_line[(cycle+1)%8];
      chk.rsp <= rsp_valid_line[(cycle+1)%8] ? rsp_line[(cycle+1)%8] : '0;
      rsp_valid_line[(cycle+1)%8] = 0;

      // model the operation whose commit cycle ends now
      while (taken.size() != 0 && taken[0].acc <= cycle - 6) begin
        rec_t r;
        r = taken.pop_front();
        model_step(r);
      end

      // verdicts
      if (v_place.valid) begin
        if (expected.size() == 0) fail("verdict without an operation");
        else begin
          expect_t e;
          e = expected.pop_front();
          compare_verdict(v_place.data, e);
          follow_verdict(v_place.data);
        end
        if (v_place.hold || v_ack.hold || v_csr.hold) n_hold++;
      end

      // returned chunks and error events
      if (rx_chunk_free.valid) begin
        if (exp_chunk_free.size() == 0) fail("unexpected chunk return");
        else if (rx_chunk_free.data !== exp_chunk_free.pop_front()) fail("wrong chunk returned");
        chunk_pool.push_back(rx_chunk_free.data);
      end
      if (rx_want.valid) begin
        if (exp_want.size() == 0) fail("unexpected chunk want");
        else if (int'(rx_want.data) != exp_want.pop_front()) fail("chunk want for the wrong QP");
      end
      if (qp_err.valid) begin
        if (exp_err.size() == 0) fail("unexpected error event");
        else if (qp_err.data !== exp_err.pop_front()) fail("wrong error event");
      end

      if (traffic) make_traffic();
      drive_sources();
    end
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired");
  end

  // SEQUENCE
  task automatic start_up();
    #1 rst_n = 1'b0;
    traffic = 0;
    tb_reset();
    repeat (4) @(posedge clk);
    // a descriptor waits from the first cycle after reset
    desc_q.push_back(make_packet(0));
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if (!desc.valid || desc.ready) fail("descriptor not waiting in the first cycle after reset");
    else n_first_cycle++;
    while (!dut.init_done) @(posedge clk);
    push_setup();
    while (cmd_q.size() != 0 || cmd_wait_done) @(posedge clk);
    traffic = 1;
  endtask

  task automatic drain();
    traffic = 0;
    repeat (400) @(posedge clk);
  endtask

  initial begin
    cfg   = '0;
    cfg.us_cycles = 10'(US_CYCLES);
    tb_us_count = 0;
    tb_tick = 0;
    mr[0] = '{default: 0};
    mr[1] = '{1'b1, 18'h1234, 16'h11, 3'b011, 64'h1000_0000, 64'h10_0000};
    mr[2] = '{1'b1, 18'h2345, 16'h11, 3'b100, 64'h2000_0000, 64'h10_0000};
    mr[3] = '{1'b1, 18'h3456, 16'h11, 3'b001, 64'h3000_0000, 64'h1_0000};
    mr[4] = '{1'b1, 18'h0456, 16'h22, 3'b010, 64'h4000_0000, 64'h4000};
    foreach (seen_cause[i]) seen_cause[i] = 0;
    {n_accept, n_gap, n_retire, n_chunk_free, n_probe, n_cmd, n_hold, n_dup_dead_key} = '0;
    {n_back_to_back, n_job, n_rq, n_fatal, n_first_cycle, n_cmd_meet, n_mr_slot} = '0;
    {n_want, n_owned_refusal, n_frozen, n_thaw} = '0;
    {n_gap_arrival, n_gap_keep, n_gap_probe, n_young, n_restart} = '0;
    last_cmd_cycle = -100;
    last_cmd_qp = -1;
    last_desc_cycle = -10;
    last_desc_qp = -1;
    start_up();
    while (cycle < RESET_AT) @(posedge clk);

    // reset in mid-traffic, then the same traffic again with one key revoked
    start_up();
    while (cycle < RESET_AT + 4000) @(posedge clk);
    mr[1].valid = 1'b0;
    while (cycle < RESET_AT + 5500) @(posedge clk);
    mr[1].valid = 1'b1;
    while (cycle < RUN_CYCLES) @(posedge clk);
    drain();

    if (expected.size() != 0 || taken.size() != 0) fail("operations left without a verdict");
    if (exp_want.size() != 0) fail("chunk refusals without a want");
    foreach (seen_cause[i]) begin
      drop_e cause;
      cause = drop_e'(i);
      if (seen_cause[i] == 0 && (cause inside {DROP_NONE, DROP_QPN_RANGE, DROP_QP_STATE,
          DROP_GEN, DROP_SRC, DROP_DUPLICATE, DROP_PSN_WINDOW, DROP_OPCODE_ROLE, DROP_MSG_RANGE,
          DROP_PAY_MTU, DROP_KEY, DROP_PD, DROP_ACCESS, DROP_BOUNDS, DROP_READ_TAG, DROP_READ_LEN,
          DROP_RQ_EMPTY, DROP_RQ_OVERRUN, DROP_BMP_POOL, DROP_MSG_WINDOW, DROP_MSG_LEN,
          DROP_READ_JOBS})) begin
        fail($sformatf("cause %s never seen", cause.name()));
      end
    end
    if (n_gap == 0 || n_retire == 0 || n_chunk_free == 0 || n_probe == 0 || n_cmd == 0 ||
        n_hold == 0 || n_dup_dead_key == 0 || n_back_to_back == 0 || n_job == 0 || n_rq == 0 ||
        n_fatal == 0 || n_first_cycle != 2 || n_cmd_meet == 0 || n_mr_slot == 0) begin
      fail($sformatf(
           "stimulus missed a case: gap %0d retire %0d chunk %0d probe %0d cmd %0d hold %0d dead key %0d b2b %0d job %0d rq %0d fatal %0d first %0d",
           n_gap,
           n_retire,
           n_chunk_free,
           n_probe,
           n_cmd,
           n_hold,
           n_dup_dead_key,
           n_back_to_back,
           n_job,
           n_rq,
           n_fatal,
           n_first_cycle
           ));
    end
    $display("accepted %0d, gap nacks %0d, retires %0d, fatal %0d, commands %0d, holds %0d",
             n_accept, n_gap, n_retire, n_fatal, n_cmd, n_hold);
    $display(
        "chunks %0d, probes %0d, dead-key duplicates %0d, same-QP pairs %0d, jobs %0d, posts %0d",
        n_chunk_free, n_probe, n_dup_dead_key, n_back_to_back, n_job, n_rq);
    $display("packets right behind a command of their QP %0d, MR_WRITE slots %0d", n_cmd_meet,
             n_mr_slot);
    $display("chunk wants %0d (%0d for a chunk held for another QP), frozen credits %0d, thawed %0d",
             n_want, n_owned_refusal, n_frozen, n_thaw);
    if (n_want == 0 || n_owned_refusal == 0 || n_frozen == 0 || n_thaw == 0) begin
      fail("stimulus missed a chunk refusal, a held chunk or a frozen credit");
    end
    $display("gap NACKs on arrival %0d, by a packet that commits nothing %0d, by a probe %0d; young holes %0d, restarts %0d",
             n_gap_arrival, n_gap_keep, n_gap_probe, n_young, n_restart);
    if (n_gap_arrival == 0 || n_gap_keep == 0 || n_gap_probe == 0 || n_young == 0 || n_restart == 0) begin
      fail("stimulus missed a case of the loss decision");
    end
    foreach (seen_cause[i]) if (seen_cause[i] != 0) $display("  %s %0d", drop_e'(i), seen_cause[i]);
    if (failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d mismatches", failures);
    end
  end

endmodule
