// Read job records of the responder and their free list.
module jsl_tx_sched_jobs
  import jsl_pkg::*;
  import jsl_tx_sched_pkg::*;
#(
    parameter int RDJOBS = RDJOB_NUM,
    localparam int JW = $clog2(RDJOBS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
           jsl_stream_if.src          rdjob,       // rdjob_t
           jsl_bcast_if.dst           verdict,     // verdict_t
           jsl_stream_if.src          op_job,      // ctx_op_t
    output logic                      init_done,
    output logic                      run_valid,
    output job_run_t                  run,
    input  logic                      run_ready,
    input  logic                      free_valid,
    input  job_free_t                 free,
    output logic             [   3:0] free_level,
    input  logic                      rec_re,
    input  logic             [JW-1:0] rec_raddr,
    output job_rec_t                  rec_rdata
);

  localparam int OPQ = 8;

  // FREE LIST
  logic          sweeping;
  logic [JW-1:0] sweep_job;
  logic          list_valid;
  logic [JW-1:0] list_head;
  logic          list_space;
  // fill levels that only the checker reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RDJOBS+1)-1:0] list_count;
  logic [$clog2(RDJOBS+5)-1:0] run_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping  <= 1'b1;
      sweep_job <= '0;
      init_done <= 1'b0;
    end else begin
      if (sweeping) begin
        sweep_job <= sweep_job + 1'b1;
        if (sweep_job == JW'(RDJOBS - 1)) begin
          sweeping <= 1'b0;
        end
      end
      init_done <= !sweeping;
    end
  end

  jsl_fifo #(
      .T    (logic [JW-1:0]),
      .DEPTH(RDJOBS)
  ) u_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid((sweeping || free_valid && !free.sent) && list_space),
      .push_ready(list_space),
      .push_data (sweeping ? sweep_job : free.job[JW-1:0]),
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

  // the engine needs only the length when the job becomes runnable
  logic [       31:0] run_mlen;
  logic               retire_q;
  logic [  QPN_W-1:0] retire_qpn;
  logic [  GEN_W-1:0] retire_gen;
  logic [RDJOB_W-1:0] retire_job;

  jsl_ram_1r1w #(
      .DEPTH(RDJOBS),
      .WIDTH(32)
  ) u_mlen (
      .clk  (clk),
      .re   (retire),
      .raddr(verdict.data.rdjob[JW-1:0]),
      .rdata(run_mlen),
      .we   (accept),
      .waddr(verdict.data.rdjob[JW-1:0]),
      .wdata(verdict.data.desc.th.mlen)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
    end else begin
      retire_q <= retire;
    end
  end

  always_ff @(posedge clk) begin
    retire_qpn <= verdict.data.qpn;
    retire_gen <= verdict.data.gen;
    retire_job <= verdict.data.rdjob;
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
      .push_valid(retire_q),
      .push_data ('{qpn: retire_qpn, gen: retire_gen, job: retire_job, mlen: run_mlen}),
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
