// Read job records of the responder and their free list.
module jsl_tx_sched_jobs
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter  int QPS    = QP_NUM,
    parameter  int RDJOBS = RDJOB_NUM,
    localparam int QW     = $clog2(QPS),
    localparam int JW     = $clog2(RDJOBS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
           jsl_stream_if.src          rdjob,        // rdjob_t
           jsl_bcast_if.dst           verdict,      // verdict_t
           jsl_stream_if.src          op_job,       // ctx_op_t
    output logic                      init_done,
    output logic                      run_valid,
    output job_run_t                  run,
    input  logic                      run_ready,
    input  logic                      free_valid,
    input  job_free_t                 free,
    output logic             [   3:0] free_level,
    input  logic                      rec_re,
    input  logic             [JW-1:0] rec_raddr,
    output job_rec_t                  rec_rdata,
    input  logic                      reclaim,      // restart of a QP
    input  logic             [QW-1:0] reclaim_qpn,
    output logic                      reclaim_busy
);

  localparam int OPQ = 8;

  // FREE LIST
  logic                        sweeping;
  logic [              JW-1:0] sweep_job;
  logic                        list_valid;
  logic [              JW-1:0] list_head;
  logic                        list_space;
  // fill levels that only the checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RDJOBS+1)-1:0] list_count;
  logic [$clog2(RDJOBS+5)-1:0] run_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The lanes of every QP are cleared beside the records, so a restart never
  // reads a lane that was not written.
  logic                        lane_sweeping;
  logic [              QW-1:0] sweep_qpn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping      <= 1'b1;
      sweep_job     <= '0;
      lane_sweeping <= 1'b1;
      sweep_qpn     <= '0;
      init_done     <= 1'b0;
    end else begin
      if (sweeping) begin
        sweep_job <= sweep_job + 1'b1;
        if (sweep_job == JW'(RDJOBS - 1)) begin
          sweeping <= 1'b0;
        end
      end
      if (lane_sweeping) begin
        sweep_qpn <= sweep_qpn + 1'b1;
        if (sweep_qpn == QW'(QPS - 1)) begin
          lane_sweeping <= 1'b0;
        end
      end
      init_done <= !sweeping && !lane_sweeping;
    end
  end

  logic          engine_return;
  logic          reclaim_return;
  logic [JW-1:0] reclaim_job;

  assign engine_return = free_valid && !free.sent;

  jsl_fifo #(
      .T    (logic [JW-1:0]),
      .DEPTH(RDJOBS)
  ) u_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid((sweeping || engine_return || reclaim_return) && list_space),
      .push_ready(list_space),
      .push_data (sweeping ? sweep_job : engine_return ? free.job[JW-1:0] : reclaim_job),
      .pop_valid (list_valid),
      .pop_ready (rdjob.ready && init_done),
      .pop_data  (list_head),
      .count     (list_count)
  );

  assign rdjob.valid = list_valid && init_done;
  assign rdjob.data  = RDJOB_W'(list_head);

  // RETURNS TO THE CONTEXT PIPELINE
  logic    [$clog2(OPQ+1)-1:0] op_count;
  logic                        op_space;
  ctx_op_t                     op_in;

  always_comb begin
    op_in       = '0;
    op_in.kind  = free.sent ? CTX_JOB_SENT : CTX_JOB_FREE;
    op_in.qpn   = free.qpn;
    op_in.gen   = free.gen;
    op_in.rdjob = free.job;
  end

  jsl_fifo #(
      .T    (ctx_op_t),
      .DEPTH(OPQ)
  ) u_op (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_valid && op_space),
      .push_ready(op_space),
      .push_data (op_in),
      .pop_valid (op_job.valid),
      .pop_ready (op_job.ready),
      .pop_data  (op_job.data),
      .count     (op_count)
  );

  assign free_level = 4'(op_count);

  // RECORDS
  logic     accept;
  logic     retire;
  job_rec_t rec_in;

  assign accept = verdict.valid && verdict.data.kind == CTX_PKT &&
      verdict.data.decision == VD_ACCEPT && verdict.data.desc.th.opcode == OP_READ_REQ;
  assign retire = verdict.valid && verdict.data.kind == CTX_RETIRE &&
      verdict.data.retire_opcode == OP_READ_REQ;
  assign rec_in = '{
          qpn: verdict.data.qpn,
          gen: verdict.data.gen,
          peer: verdict.data.peer,
          rqpn: verdict.data.rqpn,
          rgen: verdict.data.rgen,
          haddr: verdict.data.haddr,
          mlen: verdict.data.desc.th.mlen,
          rd_tag: verdict.data.desc.th.rd_tag,
          msn: verdict.data.desc.th.msn
      };

  jsl_ram_1r1w #(
      .DEPTH(RDJOBS),
      .WIDTH($bits(job_rec_t))
  ) u_rec (
      .clk  (clk),
      .re   (rec_re),
      .raddr(rec_raddr),
      .rdata(rec_rdata),
      .we   (accept),
      .waddr(verdict.data.rdjob[JW-1:0]),
      .wdata(rec_in)
  );

  // OWNERS
  // A record is waiting from its acceptance to its retirement. A retirement
  // counts only for a waiting record of the same QP and MSN lane, because the
  // record may have been reclaimed by a restart of the QP.
  localparam int RLW = $clog2(MSG_WIN);

  typedef struct packed {
    logic [QW-1:0]  qpn;
    logic [RLW-1:0] lane;
  } owner_t;

  typedef struct packed {
    owner_t      owner;
    logic [31:0] mlen;
  } retire_info_t;

  logic         [ RDJOBS-1:0] waiting;
  owner_t                     accept_owner;
  retire_info_t               accept_info;
  retire_info_t               retire_info;
  logic                       retire_q;
  logic                       retire_live;
  logic         [  QPN_W-1:0] retire_qpn;
  logic         [  GEN_W-1:0] retire_gen;
  logic         [RDJOB_W-1:0] retire_job;
  logic         [    RLW-1:0] retire_lane;
  owner_t                     retire_owner;
  logic                       accept_q;
  logic         [     JW-1:0] accept_job;

  assign accept_owner = '{qpn: verdict.data.qpn[QW-1:0], lane: verdict.data.desc.th.msn[RLW-1:0]};
  assign accept_info  = '{owner: accept_owner, mlen: verdict.data.desc.th.mlen};

  jsl_ram_1r1w #(
      .DEPTH(RDJOBS),
      .WIDTH($bits(retire_info_t))
  ) u_mlen (
      .clk  (clk),
      .re   (retire),
      .raddr(verdict.data.rdjob[JW-1:0]),
      .rdata(retire_info),
      .we   (accept),
      .waddr(verdict.data.rdjob[JW-1:0]),
      .wdata(accept_info)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
      accept_q <= 1'b0;
    end else begin
      retire_q <= retire;
      accept_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    retire_qpn  <= verdict.data.qpn;
    retire_gen  <= verdict.data.gen;
    retire_job  <= verdict.data.rdjob;
    retire_lane <= verdict.data.retire_msn[RLW-1:0];
    accept_job  <= verdict.data.rdjob[JW-1:0];
  end

  assign retire_owner = '{qpn: retire_qpn[QW-1:0], lane: retire_lane};
  assign retire_live = retire_q && waiting[retire_job[JW-1:0]] && retire_info.owner == retire_owner;

  // RECLAIM AT A RESTART
  // The completion tracker drops the receive messages of a QP that leaves RTS,
  // so a READ_REQ accepted just before the command never retires. A restart
  // reads the record of each MSN lane of the QP and returns every one that
  // still waits for its retirement. The command is done only after the last
  // lane, and the QP accepts nothing meanwhile.
  typedef enum logic [1:0] {
    RC_IDLE,
    RC_LANE,
    RC_OWNER,
    RC_CHECK
  } reclaim_e;

  reclaim_e                       rc_state;
  logic     [     QW-1:0]         rc_qpn;
  logic     [    RLW-1:0]         rc_lane;
  logic     [     JW-1:0]         lane_rdata;
  logic     [     JW-1:0]         rc_job;
  owner_t                         owner_rdata;
  owner_t                         rc_owner;
  logic                           rc_hit;
  logic                           rc_step;

  logic     [MSG_WIN-1:0][JW-1:0] lane_words;

  for (genvar lane = 0; lane < MSG_WIN; lane++) begin : g_lane
    jsl_ram_1r1w #(
        .DEPTH(QPS),
        .WIDTH(JW)
    ) u_lane (
        .clk  (clk),
        .re   (rc_state == RC_LANE),
        .raddr(rc_qpn),
        .rdata(lane_words[lane]),
        .we   (lane_sweeping || accept && accept_owner.lane == RLW'(lane)),
        .waddr(lane_sweeping ? sweep_qpn : accept_owner.qpn),
        .wdata(lane_sweeping ? '0 : verdict.data.rdjob[JW-1:0])
    );
  end

  assign lane_rdata = lane_words[rc_lane];

  jsl_ram_1r1w #(
      .DEPTH(RDJOBS),
      .WIDTH($bits(owner_t))
  ) u_owner (
      .clk  (clk),
      .re   (rc_state == RC_OWNER),
      .raddr(lane_rdata),
      .rdata(owner_rdata),
      .we   (accept),
      .waddr(verdict.data.rdjob[JW-1:0]),
      .wdata(accept_owner)
  );

  // A record accepted in the cycle of the owner read was read with its old
  // owner, and one retired now goes to the runnable queue, so neither is taken.
  assign reclaim_job = rc_job;
  assign rc_owner = '{qpn: rc_qpn, lane: rc_lane};
  assign rc_hit = rc_state == RC_CHECK && waiting[rc_job] && owner_rdata == rc_owner &&
      !(accept_q && accept_job == rc_job) &&
      !(retire_q && retire_job[JW-1:0] == rc_job);
  assign reclaim_return = rc_hit && !engine_return && !sweeping;
  assign rc_step = rc_state == RC_CHECK && !(rc_hit && !reclaim_return);
  assign reclaim_busy = rc_state != RC_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rc_state <= RC_IDLE;
      rc_lane  <= '0;
    end else begin
      case (rc_state)
        RC_IDLE: begin
          if (reclaim) begin
            rc_state <= RC_LANE;
            rc_lane  <= '0;
          end
        end
        RC_LANE:  rc_state <= RC_OWNER;
        RC_OWNER: rc_state <= RC_CHECK;
        RC_CHECK: begin
          // the list port was taken by the engine, so the lane is read again
          if (!rc_step) begin
            rc_state <= RC_LANE;
          end else if (rc_lane == RLW'(MSG_WIN - 1)) begin
            rc_state <= RC_IDLE;
          end else begin
            rc_state <= RC_LANE;
            rc_lane  <= rc_lane + 1'b1;
          end
        end
        default:  rc_state <= RC_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rc_state == RC_IDLE && reclaim) begin
      rc_qpn <= reclaim_qpn;
    end
    if (rc_state == RC_OWNER) begin
      rc_job <= lane_rdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
    end else begin
      if (retire_live) begin
        waiting[retire_job[JW-1:0]] <= 1'b0;
      end
      if (reclaim_return) begin
        waiting[rc_job] <= 1'b0;
      end
      if (accept) begin
        waiting[verdict.data.rdjob[JW-1:0]] <= 1'b1;
      end
    end
  end

  // RUNNABLE JOBS
  // Every queued job holds a record of its own, so a queue as deep as the pool
  // never fills and the verdicts are never held here. A hold would stop the
  // context pipeline, which takes the job returns that the engine waits on
  // before it takes the next run.
  jsl_ram_fifo #(
      .T    (job_run_t),
      .DEPTH(RDJOBS)
  ) u_run (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(retire_live),
      .push_data ('{qpn: retire_qpn, gen: retire_gen, job: retire_job, mlen: retire_info.mlen}),
      .pop_valid (run_valid),
      .pop_ready (run_ready),
      .pop_data  (run),
      .count     (run_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict.hold <= 1'b1;
    end else begin
      verdict.hold <= !init_done;
    end
  end

endmodule
