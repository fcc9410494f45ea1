// Second modify cycle, write-back registers and verdict of the context pipeline.
module jsl_qp_ctx_commit
  import jsl_pkg::*;
  import jsl_qp_ctx_pkg::*;
#(
    parameter int ST_M2  = 6,
    parameter int ST_WB  = 7,
    parameter int ST_V   = 8,
    parameter int WINDOW = WIN
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the second modify cycle and write-back are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_pipe_t                  pipe          [1:ST_V],
    input  ctx_cfg_t                   cfg_q         [2:ST_V],
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctx_dyn_t                   m2_dyn,
    input  ctx_flags_t                 m2_flags,
    input  cmd_op_e                    cmd_q_op,
    input  logic       [    GEN_W-1:0] cmd_q_gen,
    input  qp_state_e                  cmd_q_state,
    input  logic       [    PSN_W-1:0] cmd_q_recv_psn,
    input  logic                       chk_valid,
    input  chk_rsp_t                   chk_rsp,
    input  logic                       psn_new,
    input  logic                       psn_dup,
    input  logic                       psn_pool_empty,
    input  logic       [    PSN_W-1:0] psn_cum,
    input  logic       [    PSN_W-1:0] psn_high,
    input  logic                       psn_bmp_valid,
    input  logic       [BMP_IDX_W-1:0] psn_bmp,
    input  logic                       psn_nacked,
    input  logic       [   TICK_W-1:0] psn_tick,
    input  logic                       psn_gap_nack,
    input  logic                       psn_gap_due,
    input  logic                       psn_gap_start,
    input  logic       [   LEFT_W-1:0] psn_gap_left,
    input  logic       [   LEFT_W-1:0] psn_gap_span,
    input  logic                       chunk_valid,
    input  chunk_t                     chunk_data,
    input  logic                       pool_short,
    input  logic                       rdjob_valid,
    input  rdjob_t                     rdjob_data,
    input  logic                       sack_present,
    input  logic       [   WINDOW-1:0] sack,
    output logic                       psn_commit,
    output logic                       psn_release,
    output logic                       chunk_pop,
    output logic                       rdjob_pop,
    output logic                       w_write,
    output ctx_dyn_t                   w_dyn,
    output logic                       w_msg_we,
    output ctx_msg_t                   w_msg,
    output logic                       w_chunk_free,
    output chunk_t                     w_chunk_freed,
    output logic                       w_chunk_want,
    output logic                       w_fatal,
    output qp_err_t                    err,
    output verdict_t                   verdict
);

  // MODIFY, SECOND CYCLE
  decision_e m2_decision;
  drop_e m2_cause;
  nack_e m2_nack;
  logic [PSN_W-1:0] m2_nack_psn;
  logic m2_gap_wait;
  logic m2_gap_start;
  logic [LEFT_W-1:0] m2_gap_left;
  logic m2_chunk_refused;
  ctx_dyn_t m2_dyn_new;
  logic m2_msg_write;
  logic m2_msg_open;
  logic [CNT_IDX_W-1:0] m2_cnt_idx;
  logic [63:0] m2_haddr;
  logic m2_credit_moved;
  rdjob_t m2_rdjob;
  logic [GEN_W-1:0] m2_gen;
  logic m2_chunk_free;
  chunk_t m2_chunk_freed;
  logic m2_fatal;
  status_e m2_err_status;

  jsl_qp_ctx_mod u_mod (
      .op            (pipe[ST_M2]),
      .dyn           (m2_dyn),
      .flags         (m2_flags),
      .cmd_op        (cmd_q_op),
      .cmd_gen       (cmd_q_gen),
      .cmd_state     (cmd_q_state),
      .cmd_recv_psn  (cmd_q_recv_psn),
      .chk_valid     (chk_valid),
      .chk_rsp       (chk_rsp),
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
      .chunk_valid   (chunk_valid),
      .chunk_data    (chunk_data),
      .pool_short    (pool_short),
      .rdjob_valid   (rdjob_valid),
      .rdjob_data    (rdjob_data),
      .decision      (m2_decision),
      .cause         (m2_cause),
      .nack          (m2_nack),
      .nack_psn      (m2_nack_psn),
      .gap_wait      (m2_gap_wait),
      .gap_start     (m2_gap_start),
      .gap_left      (m2_gap_left),
      .psn_commit    (psn_commit),
      .psn_release   (psn_release),
      .chunk_pop     (chunk_pop),
      .chunk_refused (m2_chunk_refused),
      .rdjob_pop     (rdjob_pop),
      .dyn_new       (m2_dyn_new),
      .msg_write     (m2_msg_write),
      .msg_open      (m2_msg_open),
      .cnt_idx       (m2_cnt_idx),
      .haddr         (m2_haddr),
      .credit_moved  (m2_credit_moved),
      .rdjob         (m2_rdjob),
      .gen           (m2_gen),
      .chunk_free    (m2_chunk_free),
      .chunk_freed   (m2_chunk_freed),
      .fatal         (m2_fatal),
      .err_status    (m2_err_status)
  );

  // WRITE-BACK
  decision_e w_decision;
  drop_e w_cause;
  nack_e w_nack;
  logic [PSN_W-1:0] w_nack_psn;
  logic w_gap_wait;
  logic w_gap_start;
  logic [LEFT_W-1:0] w_gap_left;
  logic w_msg_open;
  logic [CNT_IDX_W-1:0] w_cnt_idx;
  logic [63:0] w_haddr;
  logic w_credit_moved;
  rdjob_t w_rdjob;
  logic [GEN_W-1:0] w_gen;
  status_e w_err_status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_write      <= 1'b0;
      w_msg_we     <= 1'b0;
      w_chunk_free <= 1'b0;
      w_chunk_want <= 1'b0;
      w_fatal      <= 1'b0;
    end else begin
      w_write      <= pipe[ST_M2].valid && pipe[ST_M2].in_range;
      w_msg_we     <= pipe[ST_M2].valid && m2_msg_write;
      w_chunk_free <= pipe[ST_M2].valid && m2_chunk_free;
      w_chunk_want <= pipe[ST_M2].valid && m2_chunk_refused;
      w_fatal      <= pipe[ST_M2].valid && m2_fatal;
    end
  end

  always_ff @(posedge clk) begin
    w_dyn          <= m2_dyn_new;
    w_msg.mlen     <= pipe[ST_M2].desc.th.mlen;
    w_msg.opcode   <= pipe[ST_M2].desc.th.opcode;
    w_decision     <= m2_decision;
    w_cause        <= m2_cause;
    w_nack         <= m2_nack;
    w_nack_psn     <= m2_nack_psn;
    w_gap_wait     <= m2_gap_wait;
    w_gap_start    <= m2_gap_start;
    w_gap_left     <= m2_gap_left;
    w_msg_open     <= m2_msg_open;
    w_cnt_idx      <= m2_cnt_idx;
    w_haddr        <= m2_haddr;
    w_credit_moved <= m2_credit_moved;
    w_rdjob        <= m2_rdjob;
    w_gen          <= m2_gen;
    w_chunk_freed  <= m2_chunk_freed;
    w_err_status   <= m2_err_status;
  end

  // HARDWARE ERROR
  assign err.qpn = pipe[ST_WB].qpn;
  assign err.gen = w_dyn.gen;
  assign err.status = w_err_status;

  // VERDICT
  verdict_t v_q;

  always_ff @(posedge clk) begin
    v_q <= '0;
    v_q.kind <= pipe[ST_WB].kind;
    v_q.decision <= w_decision;
    v_q.cause <= w_cause;
    v_q.desc <= (pipe[ST_WB].kind == CTX_PKT) ? pipe[ST_WB].desc : '0;
    v_q.qpn <= pipe[ST_WB].qpn;
    v_q.gen <= w_gen;
    v_q.peer <= cfg_q[ST_WB].peer;
    v_q.rqpn <= cfg_q[ST_WB].rqpn;
    v_q.rgen <= cfg_q[ST_WB].rgen;
    v_q.recv_cq <= cfg_q[ST_WB].recv_cq;
    v_q.haddr <= w_haddr;
    v_q.cnt_idx <= w_cnt_idx;
    v_q.msg_open <= w_msg_open;
    v_q.cum_psn <= w_dyn.cum;
    v_q.credit <= w_dyn.head - MSN_W'(w_dyn.lag);
    v_q.credit_moved <= w_credit_moved;
    v_q.nack <= w_nack;
    v_q.nack_psn <= w_nack_psn;
    v_q.gap_wait <= w_gap_wait;
    v_q.gap_start <= w_gap_start;
    v_q.gap_left <= w_gap_left;
    v_q.hole_probe <= (pipe[ST_WB].kind == CTX_PROBE) && pipe[ST_WB].op.hole;
    v_q.rdjob <= w_rdjob;
    if (pipe[ST_WB].kind == CTX_RETIRE) begin
      v_q.retire_msn <= pipe[ST_WB].op.msn;
      v_q.retire_opcode <= pipe[ST_WB].op.opcode;
    end
  end

  always_comb begin
    verdict = v_q;
    verdict.sack_present = sack_present;
    verdict.sack = sack_present ? WIN'(sack) : '0;
  end

endmodule
