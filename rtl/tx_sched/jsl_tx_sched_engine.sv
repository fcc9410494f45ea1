// Per-QP send state and the decision of the next packet or fetch.
module jsl_tx_sched_engine
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter int QPS = QP_NUM,
    parameter int CHUNKS = CHUNK_NUM,
    localparam int QW = $clog2(QPS),
    localparam int CW = $clog2(CHUNKS)
) (
    input logic clk,
    input logic rst_n,
    jsl_cmd_if.unit cmd,
    jsl_stream_if.dst sq_db,  // sq_db_t
    jsl_stream_if.dst tx_retire,  // retire_t
    jsl_stream_if.dst rtq,  // rtq_t
    jsl_event_if.dst ackinfo,  // ackinfo_t
    jsl_stream_if.dst tx_chunk,  // chunk_t
    jsl_event_if.src tx_chunk_free,  // chunk_t
    input logic units_ready,
    // ready queue
    input logic pop_valid,
    input logic [QW-1:0] pop_qpn,
    output logic pop_ready,
    output logic requeue,
    output logic [QW-1:0] requeue_qpn,
    output logic ack_wake,
    output logic [QW-1:0] ack_wake_qpn,
    output logic retire_wake,
    input logic retire_wake_ready,
    output logic [QW-1:0] retire_wake_qpn,
    output logic db_wake,
    input logic db_wake_ready,
    output logic [QW-1:0] db_wake_qpn,
    output logic db_wake_fetching,
    output logic park,
    output logic [QW-1:0] park_qpn,
    output logic [2:1] stage_valid,
    output logic [2:1][QW-1:0] stage_qpn,
    // chunk pool
    input logic pool_short,
    input logic tx_owner_valid,
    input logic [QPN_W-1:0] tx_owner_qpn,
    output logic tx_want_valid,
    output logic [QPN_W-1:0] tx_want_qpn,
    output logic chunk_wait,
    input logic chunk_wait_space,
    // read jobs
    input logic run_valid,
    input job_run_t run,
    output logic run_ready,
    output logic free_valid,
    output job_free_t free,
    input logic [3:0] free_level,
    // packets and fetches
    output logic pkt_valid,
    output pkt_job_t pkt,
    input logic [3:0] pkt_level,
    output logic fetch_valid,
    output fetch_req_t fetch,
    input logic [2:0] fetch_level,
    input logic fetch_done,
    input logic [QW-1:0] fetch_done_qpn,
    input logic fetch_done_err,
    output logic halt_clr,
    output logic halt_set,
    output logic [QW-1:0] halt_qpn,
    output logic restarted,
    input logic reclaim_busy,  // read job records of a restart
    input logic lane_wr_valid,
    input logic [CNT_IDX_W-1:0] lane_wr_idx,
    input smt_lane_t lane_wr
);

  typedef struct packed {
    op_e                kind;
    logic [QW-1:0]      qpn;
    logic [GEN_W-1:0]   gen;
    logic [PSN_W-1:0]   psn;
    logic [RDJOB_W-1:0] job;
    logic [31:0]        mlen;
  } op_t;

  // PIPELINE
  op_t  op_s0;
  op_t  op_s1;
  op_t  op_s2;
  qp_t  qp_s2;
  ack_t ack_s2;
  qp_t  qp_rdata;
  ack_t ack_rdata;
  logic init_pipe;

  assign init_pipe = op_s1.kind == OP_SWEEP || op_s2.kind == OP_SWEEP;

  // RESET SWEEP
  logic          init_done;
  logic          sweeping;
  logic [QW-1:0] sweep_qpn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping  <= 1'b1;
      sweep_qpn <= '0;
      init_done <= 1'b0;
    end else begin
      if (sweeping) begin
        sweep_qpn <= sweep_qpn + 1'b1;
        if (sweep_qpn == QW'(QPS - 1)) begin
          sweeping <= 1'b0;
        end
      end
      init_done <= !sweeping && !init_pipe;
    end
  end

  // COMMAND LATCH
  logic cmd_busy;
  logic cmd_issue;
  logic cmd_inflight;
  logic cmd_repeat;

  cmd_latch_t    cmd_q;
  logic [QW-1:0] cmd_qpn;

  assign cmd_qpn = cmd_busy ? cmd_q.qpn[QW-1:0] : cmd.cmd.qpn[QW-1:0];

  always_ff @(posedge clk) begin
    if (cmd.valid && cmd.ready) begin
      cmd_q <= '{
          op: cmd.cmd.op,
          qpn: cmd.cmd.qpn,
          gen: cmd.cmd.gen,
          state: cmd.cmd.cfg.state,
          peer: cmd.cmd.cfg.peer,
          rqpn: cmd.cmd.cfg.rqpn,
          rgen: cmd.cmd.cfg.rgen,
          mtu_log2: cmd.cmd.cfg.mtu_log2,
          sq_base: cmd.cmd.cfg.sq_base,
          sq_log2: cmd.cmd.cfg.sq_log2,
          send_psn: cmd.cmd.cfg.send_psn,
          max_rd: cmd.cmd.cfg.max_rd
      };
    end
  end

  // RESTART HOLD
  // A command that restarts a QP (create, destroy, move to RESET) is taken only
  // while no WQE burst of the QP is out, so no burst opens WQEs after it. From
  // the cycle after it is presented, the QP fetches and decides nothing. A
  // fetch decided in the cycle the flag is read is still in the pipeline, so
  // busy_qpn holds the command until the flag shows it.
  logic           restart_op;
  logic           stop_valid;
  logic [ QW-1:0] stop_qpn;
  logic [QPS-1:0] fetching;  // at least one batch out

  assign restart_op = restarts_qp(cmd.cmd.op, cmd.cmd.cfg.state);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_valid <= 1'b0;
    end else begin
      stop_valid <= cmd.valid && !cmd_busy && !cmd_issue && restart_op;
    end
  end

  always_ff @(posedge clk) begin
    stop_qpn <= cmd.cmd.qpn[QW-1:0];
  end

  // RETRANSMIT EXPANSION
  logic [   8:0] rtq_step;
  logic          rtq_take;

  logic          s1_live;
  logic          s2_live;
  logic [QW-1:0] s1_qpn;
  logic [QW-1:0] s2_qpn;

  assign s1_live = op_s1.kind != OP_NONE;
  assign s2_live = op_s2.kind != OP_NONE;
  assign s1_qpn  = op_s1.qpn;
  assign s2_qpn  = op_s2.qpn;

  function automatic logic busy_qpn(logic [QW-1:0] qpn);
    return (s1_live && s1_qpn == qpn) || (s2_live && s2_qpn == qpn);
  endfunction

  // QUEUE ROOM
  // An operation that must not fail (command, job run, retransmission) is
  // issued only when its queue has room for it and for every operation ahead
  // of it that may push. A POP checks the queues when it decides, at s2, and
  // retries later if one is full. It is held at issue only while a resend
  // waits, so the resend is not starved by new data.
  localparam int JOBQ = 8;
  localparam int FREEQ = 8;
  localparam int FETCHQ = 4;

  function automatic int pushes_pkt(op_e kind);
    return int'(kind == OP_POP || kind == OP_RETX);
  endfunction

  function automatic int pushes_free(op_e kind);
    return int'(kind == OP_POP || kind == OP_CMD || kind == OP_RUN);
  endfunction

  logic pkt_room;
  logic free_room;
  logic pkt_space;
  logic free_space;
  logic fetch_space;

  assign pkt_room = int'(pkt_level) + pushes_pkt(op_s1.kind) + pushes_pkt(op_s2.kind) < JOBQ;
  assign free_room = int'(free_level) + pushes_free(op_s1.kind) + pushes_free(op_s2.kind) < FREEQ;
  assign pkt_space = int'(pkt_level) + pushes_pkt(op_s1.kind) < JOBQ;
  assign free_space = int'(free_level) + pushes_free(op_s1.kind) < FREEQ;
  assign fetch_space = int'(fetch_level) < FETCHQ;

  // ISSUE
  always_comb begin
    op_s0     = '0;
    cmd_issue = 1'b0;
    run_ready = 1'b0;
    pop_ready = 1'b0;
    rtq_take  = 1'b0;

    if (sweeping) begin
      op_s0.kind = OP_SWEEP;
      op_s0.qpn  = sweep_qpn;
    end else if (init_pipe || !init_done || !units_ready) begin
      op_s0.kind = OP_NONE;
    end else if ((cmd.valid && !cmd_busy && !(restart_op && fetching[cmd.cmd.qpn[QW-1:0]]) ||
                  cmd_repeat && !cmd_inflight) && free_room) begin
      if (!busy_qpn(cmd_qpn)) begin
        op_s0.kind = OP_CMD;
        op_s0.qpn  = cmd_qpn;
        cmd_issue  = 1'b1;
      end
    end else if (run_valid && free_room) begin
      if (!busy_qpn(run.qpn[QW-1:0])) begin
        op_s0.kind = OP_RUN;
        op_s0.qpn  = run.qpn[QW-1:0];
        op_s0.gen  = run.gen;
        op_s0.job  = run.job;
        op_s0.mlen = run.mlen;
        run_ready  = 1'b1;
      end
    end else if (rtq.valid && pkt_room) begin
      if (!busy_qpn(rtq.data.qpn[QW-1:0])) begin
        rtq_take = 1'b1;
        if (rtq.data.count != '0) begin
          op_s0.kind = OP_RETX;
          op_s0.qpn  = rtq.data.qpn[QW-1:0];
          op_s0.gen  = rtq.data.gen;
          op_s0.psn  = rtq.data.psn + PSN_W'(rtq_step);
        end
      end
    end else if (pop_valid && !rtq.valid) begin
      if (!busy_qpn(pop_qpn)) begin
        op_s0.kind = OP_POP;
        op_s0.qpn  = pop_qpn;
        pop_ready  = 1'b1;
      end
    end
  end

  assign cmd.ready = cmd_issue && !cmd_busy;
  assign rtq.ready = rtq_take && (rtq.data.count == '0 || 9'(rtq_step + 1'b1) >= rtq.data.count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rtq_step <= '0;
    end else if (rtq_take) begin
      rtq_step <= rtq.ready ? '0 : rtq_step + 1'b1;
    end
  end

  // STATE RAMS
  logic qp_we;
  qp_t qp_wdata;
  logic ack_we;
  logic [QW-1:0] ack_waddr;
  ack_t ack_wdata;

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(qp_t))
  ) u_qp_ram (
      .clk  (clk),
      .re   (op_s0.kind != OP_NONE),
      .raddr(op_s0.qpn),
      .rdata(qp_rdata),
      .we   (qp_we),
      .waddr(op_s2.qpn),
      .wdata(qp_wdata)
  );

  jsl_ram_1r1w #(
      .DEPTH(QPS),
      .WIDTH($bits(ack_t))
  ) u_ack_ram (
      .clk  (clk),
      .re   (op_s0.kind != OP_NONE),
      .raddr(op_s0.qpn),
      .rdata(ack_rdata),
      .we   (ack_we),
      .waddr(ack_waddr),
      .wdata(ack_wdata)
  );

  // RETIREMENTS AND DOORBELLS
  logic                 cmd_near;
  logic                 rt_hit;
  logic [CNT_IDX_W-1:0] rt_cnt_idx;
  logic [    MSN_W-1:0] ret_rdata;
  logic [    MSN_W-1:0] msn_retire;
  logic                 ret_clear;
  logic [         15:0] pi_rdata;
  logic [         15:0] pi_s2;
  logic                 pi_clear;

  assign cmd_near = op_s0.kind == OP_CMD || op_s1.kind == OP_CMD || op_s2.kind == OP_CMD ||
      sweeping || init_pipe || !init_done;

  // A doorbell waits while a command is presented or busy, because a command
  // may clear the producer index.
  jsl_tx_sched_side #(
      .QPS(QPS)
  ) u_side (
      .clk              (clk),
      .rst_n            (rst_n),
      .tx_retire        (tx_retire),
      .sq_db            (sq_db),
      .retire_hold      (cmd_near),
      .db_hold          (!init_done || cmd.valid || cmd_busy),
      .read             (op_s0.kind != OP_NONE),
      .read_qpn         (op_s0.qpn),
      .ret_rdata        (ret_rdata),
      .pi_rdata         (pi_rdata),
      .clear_all        (op_s2.kind == OP_SWEEP),
      .ret_clear        (ret_clear),
      .pi_clear         (pi_clear),
      .clear_qpn        (op_s2.qpn),
      .clear_gen        (cmd_q.gen),
      .rt_hit           (rt_hit),
      .rt_cnt_idx       (rt_cnt_idx),
      .retire_wake      (retire_wake),
      .retire_wake_ready(retire_wake_ready),
      .retire_wake_qpn  (retire_wake_qpn),
      .db_wake          (db_wake),
      .db_wake_ready    (db_wake_ready),
      .db_wake_qpn      (db_wake_qpn)
  );

  // SEND RECORD LANES
  // One RAM per MSN lane, indexed by chunk, so the eight records of a QP
  // are compared in one cycle and each record is written alone.
  smt_lane_t [MSN_LANES-1:0] lane_wqe;
  lane_psn_t [MSN_LANES-1:0] lane_psn;
  logic                      lane_psn_we;
  logic      [   LANE_W-1:0] lane_psn_sel;
  lane_psn_t                 lane_psn_wdata;

  for (genvar lane = 0; lane < MSN_LANES; lane++) begin : g_lane
    jsl_ram_1r1w #(
        .DEPTH(CHUNKS),
        .WIDTH($bits(smt_lane_t))
    ) u_wqe (
        .clk  (clk),
        .re   (op_s1.kind != OP_NONE),
        .raddr(qp_rdata.chunk[CW-1:0]),
        .rdata(lane_wqe[lane]),
        .we   (lane_wr_valid && lane_wr_idx[LANE_W-1:0] == LANE_W'(lane)),
        .waddr(lane_wr_idx[LANE_W+CW-1:LANE_W]),
        .wdata(lane_wr)
    );

    jsl_ram_1r1w #(
        .DEPTH(CHUNKS),
        .WIDTH($bits(lane_psn_t))
    ) u_psn (
        .clk  (clk),
        .re   (op_s1.kind != OP_NONE),
        .raddr(qp_rdata.chunk[CW-1:0]),
        .rdata(lane_psn[lane]),
        .we   (lane_psn_we && lane_psn_sel == LANE_W'(lane)),
        .waddr(qp_s2.chunk[CW-1:0]),
        .wdata(lane_psn_wdata)
    );
  end

  // RECORD FLAGS
  // A record counts as loaded one cycle after its lane write, so that a
  // lane read which sees the flag also sees the data.
  logic [CHUNKS*MSN_LANES-1:0] loaded;
  logic [             QPS-1:0] fetching2;  // two batches out
  logic [             QPS-1:0] halted;  // a fetch failed, no further fetch until a command
  logic [             QPS-1:0] wanting;  // a send chunk want sent and no chunk taken since
  logic                        loaded_set;
  logic [       CNT_IDX_W-1:0] loaded_idx;
  logic                        fetch_set;
  logic                        chunk_release;
  logic                        chunk_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_set <= 1'b0;
      loaded     <= '0;
      fetching   <= '0;
      fetching2  <= '0;
      halted     <= '0;
      wanting    <= '0;
    end else begin
      loaded_set <= lane_wr_valid;
      if (loaded_set) begin
        loaded[loaded_idx[LANE_W+CW-1:0]] <= 1'b1;
      end
      if (rt_hit) begin
        loaded[rt_cnt_idx[LANE_W+CW-1:0]] <= 1'b0;
      end
      // a chunk given back by a restart may hold records that never retired
      if (chunk_release) begin
        loaded[{qp_s2.chunk[CW-1:0], LANE_W'(0)}+:MSN_LANES] <= '0;
      end
      if (fetch_done && fetching2[fetch_done_qpn]) begin
        fetching2[fetch_done_qpn] <= 1'b0;
      end else if (fetch_done) begin
        fetching[fetch_done_qpn] <= 1'b0;
      end
      if (fetch_set && fetching[op_s2.qpn] &&
          !(fetch_done && fetch_done_qpn == op_s2.qpn && !fetching2[op_s2.qpn])) begin
        fetching2[op_s2.qpn] <= 1'b1;
      end else if (fetch_set) begin
        fetching[op_s2.qpn] <= 1'b1;
      end
      if (fetch_done && fetch_done_err) begin
        halted[fetch_done_qpn] <= 1'b1;
      end
      if (op_s2.kind == OP_CMD) begin
        halted[op_s2.qpn] <= 1'b0;
      end
      // a restart takes the QP out of the pool's waiters
      if (chunk_take || restarted) begin
        wanting[op_s2.qpn] <= 1'b0;
      end else if (tx_want_valid) begin
        wanting[op_s2.qpn] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    loaded_idx <= lane_wr_idx;
  end

  // a QP with two fetches out is revisited at their ends and needs no doorbell wake
  assign db_wake_fetching = fetching2[db_wake_qpn];

  // STAGE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_s1.kind <= OP_NONE;
      op_s2.kind <= OP_NONE;
    end else begin
      op_s1 <= op_s0;
      op_s2 <= op_s1;
    end
  end

  always_ff @(posedge clk) begin
    qp_s2      <= qp_rdata;
    pi_s2      <= pi_rdata;
    ack_s2     <= ack_rdata;
    msn_retire <= ret_rdata;
  end

  // DECISION
  qp_t                   qp_new;
  logic                  emit;
  pkt_job_t              pkt_new;
  logic                  want_requeue;
  logic                  need_ack_init;
  logic                  cmd_finish;
  logic                  cmd_again;
  logic                  fetch_after;
  logic     [LANE_W-1:0] lane_now;

  assign lane_now = qp_s2.msn_send[LANE_W-1:0];

  jsl_tx_sched_decide #(
      .QPS   (QPS),
      .CHUNKS(CHUNKS)
  ) u_decide (
      .kind             (op_s2.kind),
      .qpn              (op_s2.qpn),
      .op_gen           (op_s2.gen),
      .op_psn           (op_s2.psn),
      .op_job           (op_s2.job),
      .op_mlen          (op_s2.mlen),
      .qp_s2            (qp_s2),
      .ack_s2           (ack_s2),
      .msn_retire       (msn_retire),
      .pi_s2            (pi_s2),
      .cmd_q            (cmd_q),
      .lane_wqe         (lane_wqe),
      .lane_psn         (lane_psn),
      .loaded_now       (loaded[{qp_s2.chunk[CW-1:0], lane_now}]),
      .loaded_next      (loaded[{qp_s2.chunk[CW-1:0], LANE_W'(lane_now+1'b1)}]),
      .fetching_now     (fetching[op_s2.qpn]),
      .fetching2_now    (fetching2[op_s2.qpn]),
      .halted_now       (halted[op_s2.qpn]),
      .wanting_now      (wanting[op_s2.qpn]),
      .stop_now         (stop_valid && stop_qpn == op_s2.qpn),
      .pkt_space        (pkt_space),
      .free_space       (free_space),
      .fetch_space      (fetch_space),
      .pool_short       (pool_short),
      .chunk_offer_valid(tx_chunk.valid),
      .chunk_offer      (tx_chunk.data),
      .tx_owner_valid   (tx_owner_valid),
      .tx_owner_qpn     (tx_owner_qpn),
      .chunk_wait_space (chunk_wait_space),
      .qp_new           (qp_new),
      .emit             (emit),
      .pkt_new          (pkt_new),
      .fetch_valid      (fetch_valid),
      .fetch            (fetch),
      .fetch_set        (fetch_set),
      .free_valid       (free_valid),
      .free             (free),
      .lane_psn_we      (lane_psn_we),
      .lane_psn_sel     (lane_psn_sel),
      .lane_psn_wdata   (lane_psn_wdata),
      .tx_want_valid    (tx_want_valid),
      .tx_want_qpn      (tx_want_qpn),
      .chunk_wait       (chunk_wait),
      .chunk_take       (chunk_take),
      .chunk_release    (chunk_release),
      .want_requeue     (want_requeue),
      .need_ack_init    (need_ack_init),
      .cmd_finish       (cmd_finish),
      .cmd_again        (cmd_again),
      .ret_clear        (ret_clear),
      .pi_clear         (pi_clear),
      .fetch_after      (fetch_after)
  );

  assign pkt_valid = emit;
  assign pkt = pkt_new;

  assign qp_we = op_s2.kind != OP_NONE && op_s2.kind != OP_RETX;
  assign qp_wdata = qp_new;
  assign requeue = want_requeue && op_s2.kind != OP_NONE && op_s2.kind != OP_SWEEP;
  assign requeue_qpn = op_s2.qpn;

  // A QP that leaves without a fetch out is parked, so an ACK or a
  // retirement brings it back.
  assign park = op_s2.kind == OP_POP && !want_requeue && !fetch_after;
  assign park_qpn = op_s2.qpn;
  assign stage_valid = {s2_live, s1_live};
  assign stage_qpn = {op_s2.qpn, op_s1.qpn};
  assign tx_chunk.ready = chunk_take;
  assign tx_chunk_free.valid = chunk_release;
  assign tx_chunk_free.data = qp_s2.chunk;

  // Packets of a QP in ERROR or destroyed are dropped on their way out, as are
  // those behind a failed payload read, until the QP is reset or created.
  assign halt_clr = op_s2.kind == OP_CMD && (qp_new.state == QPS_RESET ||
      cmd_q.op == CMD_QP_CREATE);
  assign halt_set = op_s2.kind == OP_CMD && (qp_new.state == QPS_ERROR || qp_new.state == QPS_NONE);
  assign halt_qpn = op_s2.qpn;
  assign restarted = op_s2.kind == OP_CMD && restarts_qp(cmd_q.op, cmd_q.state);

  // ACK STATE
  logic          ack_pend;
  logic [QW-1:0] ack_pend_qpn;
  ack_t          ack_pend_data;

  always_comb begin
    ack_we = 1'b0;
    ack_waddr = ackinfo.data.qpn[QW-1:0];
    ack_wdata = '{
        valid: 1'b1,
        gen: ackinfo.data.gen,
        una: ackinfo.data.una,
        credit: ackinfo.data.credit
    };
    if (op_s2.kind == OP_SWEEP) begin
      ack_we    = 1'b1;
      ack_waddr = op_s2.qpn;
      ack_wdata = '0;
    end else if (ackinfo.valid) begin
      ack_we = 1'b1;
    end else if (ack_pend) begin
      ack_we    = 1'b1;
      ack_waddr = ack_pend_qpn;
      ack_wdata = ack_pend_data;
    end
  end

  assign ack_wake = ackinfo.valid && !sweeping;
  assign ack_wake_qpn = ackinfo.data.qpn[QW-1:0];

  // COMMAND COMPLETION
  logic done_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy     <= 1'b0;
      cmd_inflight <= 1'b0;
      cmd_repeat   <= 1'b0;
      ack_pend     <= 1'b0;
      done_wait    <= 1'b0;
      cmd.done     <= 1'b0;
    end else begin
      cmd.done <= 1'b0;
      if (cmd.valid && cmd.ready) begin
        cmd_busy <= 1'b1;
      end
      if (cmd_issue) begin
        cmd_inflight <= 1'b1;
      end else if (op_s2.kind == OP_CMD) begin
        cmd_inflight <= 1'b0;
      end
      if (op_s2.kind == OP_CMD) begin
        cmd_repeat <= cmd_again;
      end
      if (op_s2.kind == OP_CMD && cmd_finish) begin
        done_wait <= 1'b1;
        if (need_ack_init) begin
          ack_pend <= 1'b1;
        end
      end
      if (ack_pend && !ackinfo.valid) begin
        ack_pend <= 1'b0;
      end
      if (done_wait && !(ack_pend || (op_s2.kind == OP_CMD && need_ack_init)) && !reclaim_busy) begin
        done_wait <= 1'b0;
        cmd_busy  <= 1'b0;
        cmd.done  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_s2.kind == OP_CMD && need_ack_init) begin
      ack_pend_qpn  <= op_s2.qpn;
      ack_pend_data <= '{valid: 1'b1, gen: cmd_q.gen, una: cmd_q.send_psn, credit: '0};
    end
  end

endmodule
