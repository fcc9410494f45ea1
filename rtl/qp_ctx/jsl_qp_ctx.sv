// Queue-pair context pipeline of the receive path.
module jsl_qp_ctx
  import jsl_pkg::*;
  import jsl_qp_ctx_pkg::*;
#(
    parameter int QPS = QP_NUM,
    parameter int BITMAPS = BMP_NUM,
    parameter int PEERS = PEER_NUM,
    parameter int WINDOW = WIN
) (
    input logic                clk,
    input logic                rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                cfg,            // only the microsecond length is used
    /* verilator lint_on UNUSEDSIGNAL */
          jsl_stream_if.dst    desc,           // rx_desc_t
          jsl_cmd_if.unit      cmd,
          jsl_stream_if.dst    op_probe,       // ctx_op_t
          jsl_stream_if.dst    op_retire,      // ctx_op_t
          jsl_stream_if.dst    op_job,         // ctx_op_t
          jsl_stream_if.dst    op_rq,          // ctx_op_t
          jsl_lookup_if.client chk,            // chk_req_t, chk_rsp_t
          jsl_stream_if.dst    rx_chunk,       // chunk_t
          jsl_event_if.dst     rx_owner,       // logic [QPN_W-1:0], level
          jsl_event_if.src     rx_chunk_free,  // chunk_t
          jsl_event_if.src     rx_want,        // logic [QPN_W-1:0]
    input logic                pool_short,
          jsl_stream_if.dst    rdjob,          // rdjob_t
          jsl_bcast_if.src     v_place,        // verdict_t
          jsl_bcast_if.src     v_cmpl,
          jsl_bcast_if.src     v_ack,
          jsl_bcast_if.src     v_retx,
          jsl_bcast_if.src     v_path,
          jsl_bcast_if.src     v_sched,
          jsl_bcast_if.src     v_csr,
          jsl_event_if.src     qp_err          // qp_err_t
);

  localparam int QA_W = (QPS > 1) ? $clog2(QPS) : 1;
  localparam int PA_W = (PEERS > 1) ? $clog2(PEERS) : 1;
  localparam int BI_W = (BITMAPS > 1) ? $clog2(BITMAPS) : 1;
  localparam int SWEEP = (QPS > PEERS) ? QPS : PEERS;
  localparam int SW_W = $clog2(SWEEP) + 1;
  localparam int SOURCES = 5;
  localparam int SRC_CMD = 0;
  localparam int SRC_RETIRE = 1;
  localparam int SRC_JOB = 2;
  localparam int SRC_RQ = 3;
  localparam int SRC_PROBE = 4;
  localparam int DYN_W = $bits(ctx_dyn_t);
  localparam int MSG_W = $bits(ctx_msg_t);

  // Stages: 0 arbitration and context read, 1 check request, 2 peer and
  // bitmap data, 3 and 4 wait for the check answer, 5 and 6 modify, 7
  // write-back, 8 verdict.
  localparam int ST_M1 = 5;
  localparam int ST_M2 = 6;
  localparam int ST_WB = 7;
  localparam int ST_V = 8;

  function automatic logic qp_in_range(logic [WIRE_QPN_W-1:0] qpn);
    return qpn < WIRE_QPN_W'(QPS);
  endfunction

  function automatic logic [QA_W-1:0] addr_of(logic [QPN_W-1:0] qpn);
    return qpn[QA_W-1:0];
  endfunction

  // INIT SWEEP
  logic sweeping;
  logic [SW_W-1:0] sweep_index;
  logic psn_ready;
  logic init_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping    <= 1'b1;
      sweep_index <= '0;
    end else if (sweeping) begin
      sweep_index <= sweep_index + SW_W'(1);
      if (sweep_index == SW_W'(SWEEP - 1)) begin
        sweeping <= 1'b0;
      end
    end
  end

  assign init_done = !sweeping && psn_ready;

  // MICROSECOND TICKS
  logic [9:0] us_count;
  logic us_tick;
  logic [TICK_W-1:0] tick_now;

  assign us_tick = (us_count + 10'd1 >= cfg.us_cycles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_count <= '0;
      tick_now <= '0;
    end else begin
      us_count <= us_tick ? '0 : us_count + 10'd1;
      if (us_tick) begin
        tick_now <= tick_now + TICK_W'(1);
      end
    end
  end

  // VERDICT HOLD
  logic hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= v_place.hold || v_cmpl.hold || v_ack.hold || v_retx.hold ||
                v_path.hold || v_sched.hold || v_csr.hold;
    end
  end

  // PIPELINE REGISTERS
  ctx_pipe_t pipe[1:ST_V];
  ctx_pipe_t a_pipe;
  logic [QA_W-1:0] a_addr;

  // write-back stage
  logic w_write;
  ctx_dyn_t w_dyn;
  logic w_msg_we;
  ctx_msg_t w_msg;
  logic [WINDOW-1:0] w_bitmap;

  // COMMANDS
  cmd_op_e cmd_q_op;
  logic [GEN_W-1:0] cmd_q_gen;
  qp_state_e cmd_q_state;
  logic [PSN_W-1:0] cmd_q_recv_psn;
  logic cmd_busy;
  logic cmd_free_done;
  logic cmd_is_qp;
  logic cmd_take;

  assign cmd_is_qp = cmd.cmd.op inside {CMD_QP_CREATE, CMD_QP_MODIFY, CMD_QP_DESTROY,
                                        CMD_QP_ATTR, CMD_QP_ERROR};

  // ARBITRATION
  logic desc_grant;
  logic [SOURCES-1:0] op_valid;
  logic [SOURCES-1:0] op_free;
  logic [SOURCES-1:0] op_grant;
  logic [QA_W-1:0] op_addr[SOURCES];

  assign op_valid[SRC_CMD] = cmd.valid && !cmd_busy && !cmd_free_done;
  assign op_valid[SRC_RETIRE] = op_retire.valid;
  assign op_valid[SRC_JOB] = op_job.valid;
  assign op_valid[SRC_RQ] = op_rq.valid;
  assign op_valid[SRC_PROBE] = op_probe.valid;
  assign op_free = {{(SOURCES - 1) {1'b0}}, !cmd_is_qp};
  assign op_addr[SRC_CMD] = cmd.cmd.qpn[QA_W-1:0];
  assign op_addr[SRC_RETIRE] = op_retire.data.qpn[QA_W-1:0];
  assign op_addr[SRC_JOB] = op_job.data.qpn[QA_W-1:0];
  assign op_addr[SRC_RQ] = op_rq.data.qpn[QA_W-1:0];
  assign op_addr[SRC_PROBE] = op_probe.data.qpn[QA_W-1:0];

  jsl_qp_ctx_arb #(
      .SOURCES(SOURCES),
      .AW     (QA_W)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (init_done && !hold_q),
      .desc_valid(desc.valid),
      .desc_addr (desc.data.th.dqpn[QA_W-1:0]),
      .op_valid  (op_valid),
      .op_addr   (op_addr),
      .op_free   (op_free),
      .last_valid(pipe[1].valid),
      .last_addr (addr_of(pipe[1].qpn)),
      .desc_grant(desc_grant),
      .op_grant  (op_grant)
  );

  assign desc.ready = desc_grant;
  assign cmd.ready = op_grant[SRC_CMD];
  assign op_retire.ready = op_grant[SRC_RETIRE];
  assign op_job.ready = op_grant[SRC_JOB];
  assign op_rq.ready = op_grant[SRC_RQ];
  assign op_probe.ready = op_grant[SRC_PROBE];
  assign cmd_take = op_grant[SRC_CMD];

  always_comb begin
    ctx_op_t op;
    a_pipe = '0;
    op = '0;
    if (desc_grant) begin
      a_pipe.valid = 1'b1;
      a_pipe.kind = CTX_PKT;
      a_pipe.qpn = desc.data.th.dqpn[QPN_W-1:0];
      a_pipe.in_range = qp_in_range(desc.data.th.dqpn);
      a_pipe.desc = desc.data;
    end else if (cmd_take) begin
      a_pipe.valid = cmd_is_qp;
      a_pipe.kind = CTX_CMD;
      a_pipe.qpn = cmd.cmd.qpn;
      a_pipe.in_range = qp_in_range(WIRE_QPN_W'(cmd.cmd.qpn));
    end else if (|op_grant) begin
      a_pipe.valid = 1'b1;
      if (op_grant[SRC_RETIRE]) begin
        a_pipe.kind = CTX_RETIRE;
        op = op_retire.data;
      end else if (op_grant[SRC_JOB]) begin
        a_pipe.kind = (op_job.data.kind == CTX_JOB_SENT) ? CTX_JOB_SENT : CTX_JOB_FREE;
        op = op_job.data;
      end else if (op_grant[SRC_RQ]) begin
        a_pipe.kind = CTX_RQ_POST;
        op = op_rq.data;
      end else begin
        a_pipe.kind = CTX_PROBE;
        op = op_probe.data;
      end
      a_pipe.qpn = op.qpn;
      a_pipe.in_range = qp_in_range(WIRE_QPN_W'(op.qpn));
      a_pipe.op = op;
    end
  end

  assign a_addr = addr_of(a_pipe.qpn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy      <= 1'b0;
      cmd_free_done <= 1'b0;
    end else begin
      cmd_free_done <= cmd_take && !cmd_is_qp;
      if (cmd_take && cmd_is_qp) begin
        cmd_busy <= 1'b1;
      end else if (pipe[ST_WB].valid && (pipe[ST_WB].kind == CTX_CMD)) begin
        cmd_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      cmd_q_op       <= cmd.cmd.op;
      cmd_q_gen      <= cmd.cmd.gen;
      cmd_q_state    <= cmd.cmd.cfg.state;
      cmd_q_recv_psn <= cmd.cmd.cfg.recv_psn;
    end
  end

  assign cmd.done = cmd_free_done || (pipe[ST_WB].valid && (pipe[ST_WB].kind == CTX_CMD));

  // CONFIGURATION TABLES
  ctx_cfg_t cmd_cfg;
  ctx_peer_t cmd_peer;
  ctx_cfg_t cfg_s1;
  logic [7:0] reorder_rdata;
  ctx_peer_t peer_rdata;

  always_comb begin
    cmd_cfg = '0;
    cmd_cfg.peer = cmd.cmd.cfg.peer;
    cmd_cfg.rqpn = cmd.cmd.cfg.rqpn;
    cmd_cfg.rgen = cmd.cmd.cfg.rgen;
    cmd_cfg.pd = cmd.cmd.cfg.pd;
    cmd_cfg.mtu_log2 = cmd.cmd.cfg.mtu_log2;
    cmd_cfg.rq_base = cmd.cmd.cfg.rq_base;
    cmd_cfg.rq_log2 = cmd.cmd.cfg.rq_log2;
    cmd_cfg.rq_slot_log2 = cmd.cmd.cfg.rq_slot_log2;
    cmd_cfg.rq_lkey = cmd.cmd.cfg.rq_lkey;
    cmd_cfg.recv_cq = cmd.cmd.cfg.recv_cq;
    cmd_cfg.max_rd = cmd.cmd.cfg.max_rd;
    cmd_peer.valid = cmd.cmd.peer.valid;
    cmd_peer.ipv6 = cmd.cmd.peer.ipv6;
    cmd_peer.ip = cmd.cmd.peer.ip;
  end

  jsl_qp_ctx_cfg #(
      .QPS  (QPS),
      .PEERS(PEERS),
      .QA_W (QA_W),
      .PA_W (PA_W),
      .SW_W (SW_W)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweeping     (sweeping),
      .sweep_index  (sweep_index),
      .cmd_take     (cmd_take),
      .cmd_op       (cmd.cmd.op),
      .cmd_addr     (cmd.cmd.qpn[QA_W-1:0]),
      .cmd_in_range (qp_in_range(WIRE_QPN_W'(cmd.cmd.qpn))),
      .cmd_index    (cmd.cmd.index),
      .cmd_cfg      (cmd_cfg),
      .cmd_reorder  (cmd.cmd.cfg.reorder_us),
      .cmd_peer     (cmd_peer),
      .cfg_re       (a_pipe.valid),
      .cfg_raddr    (a_addr),
      .stage1_cmd   (pipe[1].kind == CTX_CMD),
      .cfg_rdata    (cfg_s1),
      .reorder_rdata(reorder_rdata),
      .peer_re      (pipe[1].valid),
      .peer_rdata   (peer_rdata)
  );

  // RECEIVE STATE AND MESSAGE TABLES
  ctx_dyn_t dyn_rdata;
  ctx_msg_t msg_rdata;
  logic dyn_we;
  logic [QA_W-1:0] dyn_waddr;
  logic [QA_W+2:0] msg_raddr;
  logic [QA_W+2:0] w_msg_addr;

  assign dyn_we = (sweeping && (sweep_index < SW_W'(QPS))) || w_write;
  assign dyn_waddr = sweeping ? sweep_index[QA_W-1:0] : addr_of(pipe[ST_WB].qpn);
  assign msg_raddr = {a_addr, a_pipe.desc.th.msn[2:0]};
  assign w_msg_addr = {addr_of(pipe[ST_WB].qpn), pipe[ST_WB].desc.th.msn[2:0]};

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH(DYN_W)
  ) u_dyn_ram (
      .clk  (clk),
      .re   (a_pipe.valid),
      .raddr(a_addr),
      .rdata(dyn_rdata),
      .we   (dyn_we),
      .waddr(dyn_waddr),
      .wdata(sweeping ? '0 : w_dyn)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS * MSG_WIN),
      .WIDTH(MSG_W)
  ) u_msg_ram (
      .clk  (clk),
      .re   (a_pipe.valid),
      .raddr(msg_raddr),
      .rdata(msg_rdata),
      .we   (w_msg_we),
      .waddr(w_msg_addr),
      .wdata(w_msg)
  );

  // FORWARDING
  // Every stage before the modify stage takes the write-back value of its
  // own QP, and the read stages also take it when the RAM write lands in
  // the cycle of their read, because the RAM then returns the old word.
  logic [ST_M1:1] hit;
  logic [ST_M1:1] msg_hit;
  logic read_fwd;
  ctx_dyn_t read_fwd_dyn;
  logic read_msg_fwd;
  ctx_msg_t read_msg_fwd_val;
  logic bm_fwd;
  logic [WINDOW-1:0] bm_fwd_val;

  ctx_dyn_t dyn_q[2:ST_M1];
  ctx_dyn_t dyn_e[1:ST_M1];
  ctx_msg_t msg_q[2:ST_M1];
  ctx_msg_t msg_e[1:ST_M1];
  logic [WINDOW-1:0] bm_q[3:ST_M1];
  logic [WINDOW-1:0] bm_e[2:ST_M1];
  logic [WINDOW-1:0] psn_rd_bitmap;

  always_comb begin
    for (int k = 1; k <= ST_M1; k++) begin
      hit[k] = w_write && (addr_of(pipe[ST_WB].qpn) == addr_of(pipe[k].qpn));
      msg_hit[k] = w_msg_we && (w_msg_addr == {addr_of(pipe[k].qpn), pipe[k].desc.th.msn[2:0]});
    end
  end

  always_comb begin
    dyn_e[1] = hit[1] ? w_dyn : (read_fwd ? read_fwd_dyn : dyn_rdata);
    msg_e[1] = msg_hit[1] ? w_msg : (read_msg_fwd ? read_msg_fwd_val : msg_rdata);
    for (int k = 2; k <= ST_M1; k++) begin
      dyn_e[k] = hit[k] ? w_dyn : dyn_q[k];
      msg_e[k] = msg_hit[k] ? w_msg : msg_q[k];
    end
    bm_e[2] = hit[2] ? w_bitmap : (bm_fwd ? bm_fwd_val : psn_rd_bitmap);
    for (int k = 3; k <= ST_M1; k++) begin
      bm_e[k] = hit[k] ? w_bitmap : bm_q[k];
    end
  end

  always_ff @(posedge clk) begin
    read_fwd         <= w_write && (addr_of(pipe[ST_WB].qpn) == a_addr);
    read_fwd_dyn     <= w_dyn;
    read_msg_fwd     <= w_msg_we && (w_msg_addr == msg_raddr);
    read_msg_fwd_val <= w_msg;
    bm_fwd           <= hit[1];
    bm_fwd_val       <= w_bitmap;
    for (int k = 2; k <= ST_M1; k++) begin
      dyn_q[k] <= dyn_e[k-1];
      msg_q[k] <= msg_e[k-1];
    end
    for (int k = 3; k <= ST_M1; k++) begin
      bm_q[k] <= bm_e[k-1];
    end
  end

  // OPERATION SHIFT
  ctx_cfg_t cfg_q[2:ST_V];
  logic [7:0] reorder_q[2:ST_M1];

  always_ff @(posedge clk) begin
    pipe[1] <= a_pipe;
    for (int k = 2; k <= ST_V; k++) begin
      pipe[k] <= pipe[k-1];
    end
    if (!rst_n) begin
      for (int k = 1; k <= ST_V; k++) begin
        pipe[k].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    cfg_q[2] <= cfg_s1;
    for (int k = 3; k <= ST_V; k++) begin
      cfg_q[k] <= cfg_q[k-1];
    end
    reorder_q[2] <= reorder_rdata;
    for (int k = 3; k <= ST_M1; k++) begin
      reorder_q[k] <= reorder_q[k-1];
    end
  end

  // PSN TRACKER
  logic psn_new;
  logic psn_dup;
  logic psn_pool_empty;
  logic [PSN_W-1:0] psn_cum;
  logic [PSN_W-1:0] psn_high;
  logic psn_bmp_valid;
  logic [BI_W-1:0] psn_bmp;
  logic psn_nacked;
  logic [TICK_W-1:0] psn_tick;
  logic psn_gap_nack;
  logic psn_gap_due;
  logic psn_gap_start;
  logic [LEFT_W-1:0] psn_gap_left;
  logic [LEFT_W-1:0] psn_gap_span;
  logic psn_commit;
  logic psn_release;
  logic sack_present;
  logic [WINDOW-1:0] sack;
  ctx_dyn_t m1_dyn;

  assign m1_dyn = dyn_e[ST_M1];

  jsl_rx_psn #(
      .WINDOW (WINDOW),
      .BITMAPS(BITMAPS)
  ) u_rx_psn (
      .clk(clk),
      .rst_n(rst_n),
      .ready(psn_ready),
      .rd_en(pipe[1].valid),
      .rd_index(dyn_e[1].bmp[BI_W-1:0]),
      .rd_bitmap(psn_rd_bitmap),
      .upd_valid(pipe[ST_M1].valid),
      .upd_track     (pipe[ST_M1].valid && (pipe[ST_M1].kind == CTX_PKT) && pipe[ST_M1].in_range &&
                      is_tracked(
          pipe[ST_M1].desc.th.opcode
      )),
      .upd_psn(pipe[ST_M1].desc.th.psn),
      .upd_cum(m1_dyn.cum),
      .upd_high(m1_dyn.high),
      .upd_bmp_valid(m1_dyn.bmp_valid),
      .upd_bmp(m1_dyn.bmp[BI_W-1:0]),
      .upd_bitmap(bm_e[ST_M1]),
      .upd_nacked(m1_dyn.gap_nacked),
      .upd_tick(m1_dyn.gap_tick),
      .upd_reorder(reorder_q[ST_M1]),
      .tick_now(tick_now),
      .res_new(psn_new),
      .res_dup(psn_dup),
      .res_pool_empty(psn_pool_empty),
      .res_cum(psn_cum),
      .res_high(psn_high),
      .res_bmp_valid(psn_bmp_valid),
      .res_bmp(psn_bmp),
      .res_nacked(psn_nacked),
      .res_tick(psn_tick),
      .res_gap_nack(psn_gap_nack),
      .res_gap_due(psn_gap_due),
      .res_gap_start(psn_gap_start),
      .res_gap_left(psn_gap_left),
      .res_gap_span(psn_gap_span),
      .res_commit(psn_commit),
      .res_release(psn_release),
      .wb_bitmap(w_bitmap),
      .sack_present(sack_present),
      .sack(sack)
  );

  // CHECKS AHEAD OF THE COMMIT
  ctx_flags_t m2_flags;
  ctx_dyn_t   m2_dyn;

  jsl_qp_ctx_flags #(
      .ST_M1(ST_M1),
      .ST_V (ST_V)
  ) u_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe      (pipe),
      .cfg_s1    (cfg_s1),
      .cfg_q     (cfg_q),
      .msg_e     (msg_e),
      .peer_rdata(peer_rdata),
      .m1_dyn    (m1_dyn),
      .mr_mark   (cmd_free_done && (cmd_q_op == CMD_MR_WRITE)),
      .req_valid (chk.req_valid),
      .req       (chk.req),
      .m2_flags  (m2_flags),
      .m2_dyn    (m2_dyn)
  );

  // MODIFY, SECOND CYCLE, WRITE-BACK AND VERDICT
  logic chunk_pop;
  logic chunk_mine;
  logic rdjob_pop;
  logic w_chunk_free;
  chunk_t w_chunk_freed;
  logic w_chunk_want;
  logic w_fatal;
  qp_err_t err;
  verdict_t verdict;

  // A chunk held for a waiting QP is taken only by that QP.
  assign chunk_mine = rx_chunk.valid && (!rx_owner.valid || (rx_owner.data == pipe[ST_M2].qpn));

  jsl_qp_ctx_commit #(
      .ST_M2 (ST_M2),
      .ST_WB (ST_WB),
      .ST_V  (ST_V),
      .WINDOW(WINDOW)
  ) u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .pipe          (pipe),
      .cfg_q         (cfg_q),
      .m2_dyn        (m2_dyn),
      .m2_flags      (m2_flags),
      .cmd_q_op      (cmd_q_op),
      .cmd_q_gen     (cmd_q_gen),
      .cmd_q_state   (cmd_q_state),
      .cmd_q_recv_psn(cmd_q_recv_psn),
      .chk_valid     (chk.rsp_valid),
      .chk_rsp       (chk.rsp),
      .psn_new       (psn_new),
      .psn_dup       (psn_dup),
      .psn_pool_empty(psn_pool_empty),
      .psn_cum       (psn_cum),
      .psn_high      (psn_high),
      .psn_bmp_valid (psn_bmp_valid),
      .psn_bmp       (BMP_IDX_W'(psn_bmp)),
      .psn_nacked    (psn_nacked),
      .psn_tick      (psn_tick),
      .psn_gap_nack  (psn_gap_nack),
      .psn_gap_due   (psn_gap_due),
      .psn_gap_start (psn_gap_start),
      .psn_gap_left  (psn_gap_left),
      .psn_gap_span  (psn_gap_span),
      .chunk_valid   (chunk_mine),
      .chunk_data    (rx_chunk.data),
      .pool_short    (pool_short),
      .rdjob_valid   (rdjob.valid),
      .rdjob_data    (rdjob.data),
      .sack_present  (sack_present),
      .sack          (sack),
      .psn_commit    (psn_commit),
      .psn_release   (psn_release),
      .chunk_pop     (chunk_pop),
      .rdjob_pop     (rdjob_pop),
      .w_write       (w_write),
      .w_dyn         (w_dyn),
      .w_msg_we      (w_msg_we),
      .w_msg         (w_msg),
      .w_chunk_free  (w_chunk_free),
      .w_chunk_freed (w_chunk_freed),
      .w_chunk_want  (w_chunk_want),
      .w_fatal       (w_fatal),
      .err           (err),
      .verdict       (verdict)
  );

  assign rx_chunk.ready      = pipe[ST_M2].valid && chunk_pop;
  assign rdjob.ready         = pipe[ST_M2].valid && rdjob_pop;

  assign rx_chunk_free.valid = w_chunk_free;
  assign rx_chunk_free.data  = w_chunk_freed;
  assign rx_want.valid       = w_chunk_want;
  assign rx_want.data        = pipe[ST_WB].qpn;

  assign qp_err.valid        = w_fatal;
  assign qp_err.data         = err;


  assign v_place.valid       = pipe[ST_V].valid;
  assign v_cmpl.valid        = pipe[ST_V].valid;
  assign v_ack.valid         = pipe[ST_V].valid;
  assign v_retx.valid        = pipe[ST_V].valid;
  assign v_path.valid        = pipe[ST_V].valid;
  assign v_sched.valid       = pipe[ST_V].valid;
  assign v_csr.valid         = pipe[ST_V].valid;
  assign v_place.data        = verdict;
  assign v_cmpl.data         = verdict;
  assign v_ack.data          = verdict;
  assign v_retx.data         = verdict;
  assign v_path.data         = verdict;
  assign v_sched.data        = verdict;
  assign v_csr.data          = verdict;

endmodule
