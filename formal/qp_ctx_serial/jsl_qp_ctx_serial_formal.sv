// Formal harness that compares the context pipeline with a serial copy of itself.
module jsl_qp_ctx_serial_formal
  import jsl_pkg::*;
  import jsl_qp_ctx_pkg::*;
#(
    parameter int OPS_IN = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [OPS_IN*28-1:0] list_in,  // operations, source, spacing and fields
    input logic [OPS_IN*13-1:0] answer_in  // port answers in the modify cycle, by entry
);

  localparam int QPS = 2;
  localparam int BITMAPS = 2;
  localparam int PEERS = 2;
  localparam int WINDOW = 8;
  localparam int OPS = OPS_IN;  // operations compared
  localparam int QA_W = 1;
  localparam int BI_W = 1;
  localparam int N_W = 3;
  localparam int DESC_BITS = 22;
  localparam int CMD_BITS = 22;  // widest of the three, so also the list width
  localparam int OP_BITS = 12;
  localparam int SIDE_BITS = 13;
  localparam int ST_S2 = 2;
  localparam int ST_M2 = 6;
  localparam int ST_WB = 7;
  localparam int ST_V = 8;

  // Sources as the arbiter numbers them, with the descriptor after the internal ones.
  localparam logic [2:0] SRC_CMD = 3'd0;
  localparam logic [2:0] SRC_RETIRE = 3'd1;
  localparam logic [2:0] SRC_JOB = 3'd2;
  localparam logic [2:0] SRC_RQ = 3'd3;
  localparam logic [2:0] SRC_PROBE = 3'd4;
  localparam logic [2:0] SRC_DESC = 3'd5;

  // OPERATIONS FROM A FEW FREE BITS
  function automatic rx_desc_t make_desc(logic [DESC_BITS-1:0] bits);
    rx_desc_t d;
    d = '0;
    d.th.opcode = opcode_e'(bits[3:0]);
    d.th.dqpn = WIRE_QPN_W'(bits[5:4]);
    d.th.dgen = GEN_W'(bits[6]);
    d.th.psn = PSN_W'(signed'(bits[10:7]));
    d.th.msn = MSN_W'(bits[14:11]);
    d.th.moff = 32'(bits[15]);
    d.th.mlen = 32'(bits[17:16]);
    d.pay_len = PAYLEN_W'(bits[19:18]);
    d.th.recv_idx = 24'(bits[20]);
    d.src_ip = 128'(bits[21]);
    return d;
  endfunction

  function automatic cmd_t make_cmd(logic [CMD_BITS-1:0] bits);
    cmd_t c;
    c = '0;
    c.op = cmd_op_e'({1'b0, bits[2:0]});
    c.qpn = QPN_W'(bits[4:3]);
    c.gen = GEN_W'(bits[5]);
    c.cfg.state = qp_state_e'(3'(bits[7:6]) + 3'd1);
    c.cfg.recv_psn = PSN_W'(signed'(bits[9:8]));
    c.cfg.peer = PEER_W'(bits[10]);
    c.cfg.mtu_log2 = bits[11] ? 4'd1 : 4'd3;
    c.cfg.rq_log2 = 4'(bits[12]);
    c.cfg.rq_slot_log2 = bits[13] ? 5'd2 : 5'd1;
    c.cfg.max_rd = bits[14] ? 3'd2 : 3'd1;
    c.cfg.reorder_us = bits[15] ? 8'd2 : 8'd0;
    c.index = MR_IDX_W'(bits[17:16]);
    c.peer.valid = bits[18];
    c.peer.ip = 128'(bits[19]);
    return c;
  endfunction

  function automatic ctx_op_t make_op(logic [OP_BITS-1:0] bits);
    ctx_op_t o;
    o = '0;
    o.kind = bits[0] ? CTX_JOB_SENT : CTX_JOB_FREE;
    o.qpn = QPN_W'(bits[2:1]);
    o.gen = GEN_W'(bits[3]);
    o.msn = MSN_W'(bits[7:4]);
    o.opcode = bits[8] ? OP_SEND : OP_WRITE;
    o.rdjob = RDJOB_W'(bits[9]);
    o.index = 24'(bits[11:10]);
    return o;
  endfunction

  function automatic logic is_qp_cmd(cmd_op_e op);
    return op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY, CMD_QP_ATTR, CMD_QP_ERROR};
  endfunction

  // PORT ANSWERS
  typedef struct packed {
    logic     chk_valid;
    chk_rsp_t chk;
    logic     chunk_valid;
    chunk_t   chunk;
    logic     owner_valid;
    logic [QPN_W-1:0] owner;
    logic     pool_short;
    logic     rdjob_valid;
    rdjob_t   rdjob;
  } side_t;

  function automatic side_t make_side(logic [SIDE_BITS-1:0] bits);
    side_t s;
    s = '0;
    s.chk_valid = bits[0];
    s.chk.ok = bits[1];
    case (bits[3:2])
      2'd0: s.chk.cause = DROP_NONE;
      2'd1: s.chk.cause = DROP_KEY;
      2'd2: s.chk.cause = DROP_BOUNDS;
      default: s.chk.cause = DROP_READ_LEN;
    endcase
    s.chk.haddr = 64'(bits[4]);
    s.chk.cnt_idx = CNT_IDX_W'(bits[5]);
    s.chunk_valid = bits[6];
    s.chunk = CHUNK_W'(bits[7]);
    s.owner_valid = bits[8];
    s.owner = QPN_W'(bits[9]);
    s.pool_short = bits[10];
    s.rdjob_valid = bits[11];
    s.rdjob = RDJOB_W'(bits[12]);
    return s;
  endfunction

  // RESULTS OF ONE OPERATION
  typedef struct packed {
    logic write;
    logic [QA_W-1:0] addr;
    ctx_dyn_t dyn;
    logic msg_write;
    logic [QA_W+2:0] msg_addr;
    ctx_msg_t msg;
    logic bmp_write;
    logic [BI_W-1:0] bmp_index;
    logic [WINDOW-1:0] bmp;
    logic bmp_free;
    logic [BI_W-1:0] bmp_free_index;
    logic chunk_free;
    chunk_t chunk;
    logic want;
    logic [QPN_W-1:0] want_qpn;
    logic err;
    qp_err_t err_data;
  } wb_t;

  typedef struct packed {
    logic     valid;
    chk_req_t req;
  } req_t;

  function automatic wb_t wb_mask(wb_t w);
    wb_t m;
    m = w;
    if (!w.write) begin
      m.addr = '0;
      m.dyn  = '0;
    end
    if (!w.msg_write) begin
      m.msg_addr = '0;
      m.msg = '0;
    end
    if (!w.bmp_write) begin
      m.bmp_index = '0;
      m.bmp = '0;
    end
    if (!w.bmp_free) begin
      m.bmp_free_index = '0;
    end
    if (!w.chunk_free) begin
      m.chunk = '0;
    end
    if (!w.want) begin
      m.want_qpn = '0;
    end
    if (!w.err) begin
      m.err_data = '0;
    end
    return m;
  endfunction

  // INTERFACES OF BOTH COPIES
  // Copy A takes the operations as its arbiter grants them, copy B takes the
  // same ones in the same order, one at a time.
  jsl_stream_if #(.T(rx_desc_t)) a_desc ();
  jsl_cmd_if a_cmd ();
  jsl_stream_if #(.T(ctx_op_t)) a_probe ();
  jsl_stream_if #(.T(ctx_op_t)) a_retire ();
  jsl_stream_if #(.T(ctx_op_t)) a_job ();
  jsl_stream_if #(.T(ctx_op_t)) a_rq ();
  jsl_lookup_if #(
      .REQ_T(chk_req_t),
      .RSP_T(chk_rsp_t)
  ) a_chk ();
  jsl_stream_if #(.T(chunk_t)) a_chunk ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) a_owner ();
  jsl_event_if #(.T(chunk_t)) a_chunk_free ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) a_want ();
  logic a_pool_short;
  jsl_stream_if #(.T(rdjob_t)) a_rdjob ();
  jsl_bcast_if #(.T(verdict_t)) a_v_place ();
  jsl_bcast_if #(.T(verdict_t)) a_v_cmpl ();
  jsl_bcast_if #(.T(verdict_t)) a_v_ack ();
  jsl_bcast_if #(.T(verdict_t)) a_v_retx ();
  jsl_bcast_if #(.T(verdict_t)) a_v_path ();
  jsl_bcast_if #(.T(verdict_t)) a_v_sched ();
  jsl_bcast_if #(.T(verdict_t)) a_v_csr ();
  jsl_event_if #(.T(qp_err_t)) a_qp_err ();

  jsl_stream_if #(.T(rx_desc_t)) b_desc ();
  jsl_cmd_if b_cmd ();
  jsl_stream_if #(.T(ctx_op_t)) b_probe ();
  jsl_stream_if #(.T(ctx_op_t)) b_retire ();
  jsl_stream_if #(.T(ctx_op_t)) b_job ();
  jsl_stream_if #(.T(ctx_op_t)) b_rq ();
  jsl_lookup_if #(
      .REQ_T(chk_req_t),
      .RSP_T(chk_rsp_t)
  ) b_chk ();
  jsl_stream_if #(.T(chunk_t)) b_chunk ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) b_owner ();
  jsl_event_if #(.T(chunk_t)) b_chunk_free ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) b_want ();
  logic b_pool_short;
  jsl_stream_if #(.T(rdjob_t)) b_rdjob ();
  jsl_bcast_if #(.T(verdict_t)) b_v_place ();
  jsl_bcast_if #(.T(verdict_t)) b_v_cmpl ();
  jsl_bcast_if #(.T(verdict_t)) b_v_ack ();
  jsl_bcast_if #(.T(verdict_t)) b_v_retx ();
  jsl_bcast_if #(.T(verdict_t)) b_v_path ();
  jsl_bcast_if #(.T(verdict_t)) b_v_sched ();
  jsl_bcast_if #(.T(verdict_t)) b_v_csr ();
  jsl_event_if #(.T(qp_err_t)) b_qp_err ();

  // The microsecond tick never turns within the bound, so a hole never ages and both copies
  // read the same time whenever they take an operation.
  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.us_cycles = '1;
  end

  jsl_qp_ctx #(
      .QPS    (QPS),
      .BITMAPS(BITMAPS),
      .PEERS  (PEERS),
      .WINDOW (WINDOW)
  ) u_a (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .desc         (a_desc),
      .cmd          (a_cmd),
      .op_probe     (a_probe),
      .op_retire    (a_retire),
      .op_job       (a_job),
      .op_rq        (a_rq),
      .chk          (a_chk),
      .rx_chunk     (a_chunk),
      .rx_owner     (a_owner),
      .rx_chunk_free(a_chunk_free),
      .rx_want      (a_want),
      .pool_short   (a_pool_short),
      .rdjob        (a_rdjob),
      .v_place      (a_v_place),
      .v_cmpl       (a_v_cmpl),
      .v_ack        (a_v_ack),
      .v_retx       (a_v_retx),
      .v_path       (a_v_path),
      .v_sched      (a_v_sched),
      .v_csr        (a_v_csr),
      .qp_err       (a_qp_err)
  );

  jsl_qp_ctx #(
      .QPS    (QPS),
      .BITMAPS(BITMAPS),
      .PEERS  (PEERS),
      .WINDOW (WINDOW)
  ) u_b (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .desc         (b_desc),
      .cmd          (b_cmd),
      .op_probe     (b_probe),
      .op_retire    (b_retire),
      .op_job       (b_job),
      .op_rq        (b_rq),
      .chk          (b_chk),
      .rx_chunk     (b_chunk),
      .rx_owner     (b_owner),
      .rx_chunk_free(b_chunk_free),
      .rx_want      (b_want),
      .pool_short   (b_pool_short),
      .rdjob        (b_rdjob),
      .v_place      (b_v_place),
      .v_cmpl       (b_v_cmpl),
      .v_ack        (b_v_ack),
      .v_retx       (b_v_retx),
      .v_path       (b_v_path),
      .v_sched      (b_v_sched),
      .v_csr        (b_v_csr),
      .qp_err       (b_qp_err)
  );

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // OPERATION LIST
  // The operations and the port answers are chosen once, in the reset cycle, and both copies
  // take them in list order. A offers each one after its own gap of 0 to 7 idle cycles and
  // takes it when its arbiter allows, so every distance up to the pipeline depth is reached.
  // B takes each one after the previous one has written back, on a fixed schedule that does
  // not depend on A.
  logic [2:0] list_src[OPS];
  logic [2:0] list_gap[OPS];  // idle cycles A waits before offering the operation
  logic [CMD_BITS-1:0] list_bits[OPS];
  side_t list_side[OPS];

  always_ff @(posedge clk) begin
    if (!started) begin
      for (int k = 0; k < OPS; k++) begin
        list_src[k]  <= (list_in[k*28+:3] > 3'd5) ? SRC_DESC : list_in[k*28+:3];
        list_gap[k]  <= list_in[k*28+3+:3];
        list_bits[k] <= list_in[k*28+6+:CMD_BITS];
        list_side[k] <= make_side(answer_in[k*SIDE_BITS+:SIDE_BITS]);
      end
    end
  end

  // ONE COPY'S SOURCES FROM THE LIST
  logic [N_W-1:0] a_taken;  // operations granted to A
  logic [2:0] a_wait;
  logic [N_W-1:0] b_taken;
  logic a_offer;
  logic b_offer;
  logic a_grant;
  logic b_grant;
  logic [2:0] a_src;
  logic [2:0] b_src;
  logic [CMD_BITS-1:0] a_bits;
  logic [CMD_BITS-1:0] b_bits;
  logic [N_W-1:0] a_count[4];  // entries past stage 2, modify, write-back and verdict
  logic [N_W-1:0] b_count[4];
  logic [ST_V:1] a_stage;
  logic [ST_V:1] b_stage;
  side_t a_side;
  side_t b_side;

  assign a_src = list_src[a_taken[1:0]];
  assign a_bits = list_bits[a_taken[1:0]];
  assign b_src = list_src[b_taken[1:0]];
  assign b_bits = list_bits[b_taken[1:0]];

  assign a_offer = (a_taken < N_W'(OPS)) && (a_wait == '0);
  assign b_offer = (b_taken < N_W'(OPS)) && (b_stage[ST_WB:1] == '0);

  assign a_desc.valid = a_offer && (a_src == SRC_DESC);
  assign a_desc.data = make_desc(DESC_BITS'(a_bits));
  assign a_cmd.valid = a_offer && (a_src == SRC_CMD);
  assign a_cmd.cmd = make_cmd(a_bits);
  assign a_retire.valid = a_offer && (a_src == SRC_RETIRE);
  assign a_retire.data = make_op(OP_BITS'(a_bits));
  assign a_job.valid = a_offer && (a_src == SRC_JOB);
  assign a_job.data = make_op(OP_BITS'(a_bits));
  assign a_rq.valid = a_offer && (a_src == SRC_RQ);
  assign a_rq.data = make_op(OP_BITS'(a_bits));
  assign a_probe.valid = a_offer && (a_src == SRC_PROBE);
  assign a_probe.data = make_op(OP_BITS'(a_bits));

  assign b_desc.valid = b_offer && (b_src == SRC_DESC);
  assign b_desc.data = make_desc(DESC_BITS'(b_bits));
  assign b_cmd.valid = b_offer && (b_src == SRC_CMD);
  assign b_cmd.cmd = make_cmd(b_bits);
  assign b_retire.valid = b_offer && (b_src == SRC_RETIRE);
  assign b_retire.data = make_op(OP_BITS'(b_bits));
  assign b_job.valid = b_offer && (b_src == SRC_JOB);
  assign b_job.data = make_op(OP_BITS'(b_bits));
  assign b_rq.valid = b_offer && (b_src == SRC_RQ);
  assign b_rq.data = make_op(OP_BITS'(b_bits));
  assign b_probe.valid = b_offer && (b_src == SRC_PROBE);
  assign b_probe.data = make_op(OP_BITS'(b_bits));

  assign a_grant = a_desc.ready || a_cmd.ready || a_retire.ready || a_job.ready ||
      a_rq.ready || a_probe.ready;
  assign b_grant = b_desc.ready || b_cmd.ready || b_retire.ready || b_job.ready ||
      b_rq.ready || b_probe.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_taken <= '0;
      b_taken <= '0;
      a_wait  <= list_gap[0];
    end else begin
      a_taken <= a_taken + N_W'(a_grant);
      b_taken <= b_taken + N_W'(b_grant);
      if (a_grant) begin
        a_wait <= (a_taken[1:0] == 2'(OPS - 1)) ? '0 : list_gap[a_taken[1:0]+2'd1];
      end else if (a_wait != '0) begin
        a_wait <= a_wait - 3'd1;
      end
    end
  end

  // PORT ANSWERS BY ENTRY
  // Both copies hear the same answer in the modify cycle of the same entry.
  assign a_side = a_stage[ST_M2] ? list_side[a_count[1][1:0]] : '0;
  assign b_side = b_stage[ST_M2] ? list_side[b_count[1][1:0]] : '0;

  assign a_chk.rsp_valid = a_side.chk_valid;
  assign a_chk.rsp = a_side.chk;
  assign a_chunk.valid = a_side.chunk_valid;
  assign a_chunk.data = a_side.chunk;
  assign a_owner.valid = a_side.owner_valid;
  assign a_owner.data = a_side.owner;
  assign a_pool_short = a_side.pool_short;
  assign a_rdjob.valid = a_side.rdjob_valid;
  assign a_rdjob.data = a_side.rdjob;

  assign b_chk.rsp_valid = b_side.chk_valid;
  assign b_chk.rsp = b_side.chk;
  assign b_chunk.valid = b_side.chunk_valid;
  assign b_chunk.data = b_side.chunk;
  assign b_owner.valid = b_side.owner_valid;
  assign b_owner.data = b_side.owner;
  assign b_pool_short = b_side.pool_short;
  assign b_rdjob.valid = b_side.rdjob_valid;
  assign b_rdjob.data = b_side.rdjob;

  assign a_v_place.hold = 1'b0;
  assign a_v_cmpl.hold = 1'b0;
  assign a_v_ack.hold = 1'b0;
  assign a_v_retx.hold = 1'b0;
  assign a_v_path.hold = 1'b0;
  assign a_v_sched.hold = 1'b0;
  assign a_v_csr.hold = 1'b0;

  assign b_v_place.hold = 1'b0;
  assign b_v_cmpl.hold = 1'b0;
  assign b_v_ack.hold = 1'b0;
  assign b_v_retx.hold = 1'b0;
  assign b_v_path.hold = 1'b0;
  assign b_v_sched.hold = 1'b0;
  assign b_v_csr.hold = 1'b0;

  // PIPELINE ENTRIES
  // Every grant enters the pipeline except a command that needs no QP slot,
  // and an entry reaches stage k exactly k cycles after its grant.
  logic a_enter;
  logic b_enter;

  assign a_enter = a_grant && !(a_cmd.ready && !is_qp_cmd(a_cmd.cmd.op));
  assign b_enter = b_grant && !(b_cmd.ready && !is_qp_cmd(b_cmd.cmd.op));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_stage <= '0;
      b_stage <= '0;
    end else begin
      a_stage <= {a_stage[ST_V-1:1], a_enter};
      b_stage <= {b_stage[ST_V-1:1], b_enter};
    end
  end

  // POOL ANSWER
  // An index freed in write-back can be popped from the next cycle on, so an allocation right
  // behind the release can find the pool empty where serial execution would not. That case is
  // left out.
  always_comb begin
    if (rst_n) begin
      assume (!(u_a.u_rx_psn.m2_valid && u_a.u_rx_psn.m2_need_bitmap &&
                !u_a.u_rx_psn.free_valid &&
                ((u_a.u_rx_psn.free_count != '0) || u_a.u_rx_psn.push_valid)));
    end
  end

  // RESULTS
  req_t a_req;
  req_t b_req;
  logic [1:0] a_pops;
  logic [1:0] b_pops;
  wb_t a_wb;
  wb_t b_wb;

  assign a_req.valid = a_chk.req_valid;
  assign a_req.req = a_chk.req_valid ? a_chk.req : '0;
  assign b_req.valid = b_chk.req_valid;
  assign b_req.req = b_chk.req_valid ? b_chk.req : '0;
  assign a_pops = {a_chunk.ready, a_rdjob.ready};
  assign b_pops = {b_chunk.ready, b_rdjob.ready};

  always_comb begin
    a_wb = '0;
    a_wb.write = u_a.w_write;
    a_wb.addr = u_a.dyn_waddr;
    a_wb.dyn = u_a.w_dyn;
    a_wb.msg_write = u_a.w_msg_we;
    a_wb.msg_addr = u_a.w_msg_addr;
    a_wb.msg = u_a.w_msg;
    a_wb.bmp_write = u_a.u_rx_psn.wb_write;
    a_wb.bmp_index = u_a.u_rx_psn.wb_index;
    a_wb.bmp = u_a.u_rx_psn.wb_bitmap;
    a_wb.bmp_free = u_a.u_rx_psn.wb_free;
    a_wb.bmp_free_index = u_a.u_rx_psn.wb_free_index;
    a_wb.chunk_free = a_chunk_free.valid;
    a_wb.chunk = a_chunk_free.data;
    a_wb.want = a_want.valid;
    a_wb.want_qpn = a_want.data;
    a_wb.err = a_qp_err.valid;
    a_wb.err_data = a_qp_err.data;
    a_wb = wb_mask(a_wb);
    b_wb = '0;
    b_wb.write = u_b.w_write;
    b_wb.addr = u_b.dyn_waddr;
    b_wb.dyn = u_b.w_dyn;
    b_wb.msg_write = u_b.w_msg_we;
    b_wb.msg_addr = u_b.w_msg_addr;
    b_wb.msg = u_b.w_msg;
    b_wb.bmp_write = u_b.u_rx_psn.wb_write;
    b_wb.bmp_index = u_b.u_rx_psn.wb_index;
    b_wb.bmp = u_b.u_rx_psn.wb_bitmap;
    b_wb.bmp_free = u_b.u_rx_psn.wb_free;
    b_wb.bmp_free_index = u_b.u_rx_psn.wb_free_index;
    b_wb.chunk_free = b_chunk_free.valid;
    b_wb.chunk = b_chunk_free.data;
    b_wb.want = b_want.valid;
    b_wb.want_qpn = b_want.data;
    b_wb.err = b_qp_err.valid;
    b_wb.err_data = b_qp_err.data;
    b_wb = wb_mask(b_wb);
  end

  // Each copy keeps its results by entry number.
  req_t a_req_rec[OPS];
  req_t b_req_rec[OPS];
  logic [1:0] a_pops_rec[OPS];
  logic [1:0] b_pops_rec[OPS];
  wb_t a_wb_rec[OPS];
  wb_t b_wb_rec[OPS];
  verdict_t a_v_rec[OPS];
  verdict_t b_v_rec[OPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 4; k++) begin
        a_count[k] <= '0;
        b_count[k] <= '0;
      end
    end else begin
      a_count[0] <= a_count[0] + N_W'(a_stage[ST_S2]);
      a_count[1] <= a_count[1] + N_W'(a_stage[ST_M2]);
      a_count[2] <= a_count[2] + N_W'(a_stage[ST_WB]);
      a_count[3] <= a_count[3] + N_W'(a_stage[ST_V]);
      b_count[0] <= b_count[0] + N_W'(b_stage[ST_S2]);
      b_count[1] <= b_count[1] + N_W'(b_stage[ST_M2]);
      b_count[2] <= b_count[2] + N_W'(b_stage[ST_WB]);
      b_count[3] <= b_count[3] + N_W'(b_stage[ST_V]);
    end
    if (a_stage[ST_S2]) a_req_rec[a_count[0][1:0]] <= a_req;
    if (a_stage[ST_M2]) a_pops_rec[a_count[1][1:0]] <= a_pops;
    if (a_stage[ST_WB]) a_wb_rec[a_count[2][1:0]] <= a_wb;
    if (a_stage[ST_V]) a_v_rec[a_count[3][1:0]] <= a_v_place.data;
    if (b_stage[ST_S2]) b_req_rec[b_count[0][1:0]] <= b_req;
    if (b_stage[ST_M2]) b_pops_rec[b_count[1][1:0]] <= b_pops;
    if (b_stage[ST_WB]) b_wb_rec[b_count[2][1:0]] <= b_wb;
    if (b_stage[ST_V]) b_v_rec[b_count[3][1:0]] <= b_v_place.data;
  end

  // PROPERTIES
  // Every entry that both copies have passed through a stage gave the same result there.
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < OPS; k++) begin
        if (a_count[0] > N_W'(k) && b_count[0] > N_W'(k)) begin
          assert (a_req_rec[k] == b_req_rec[k]);
        end
        if (a_count[1] > N_W'(k) && b_count[1] > N_W'(k)) begin
          assert (a_pops_rec[k] == b_pops_rec[k]);
        end
        if (a_count[2] > N_W'(k) && b_count[2] > N_W'(k)) begin
          assert (a_wb_rec[k] == b_wb_rec[k]);
        end
        if (a_count[3] > N_W'(k) && b_count[3] > N_W'(k)) begin
          assert (a_v_rec[k] == b_v_rec[k]);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (b_count[3] == N_W'(OPS) && a_count[3] == N_W'(OPS));
    end
  end

endmodule
