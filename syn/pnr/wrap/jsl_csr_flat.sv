// Register file with its interfaces brought out as plain ports, for layout on its own.
module jsl_csr_flat
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // APB
    input  logic                       psel,
    input  logic                       penable,
    input  logic                       pwrite,
    input  logic     [     APB_AW-1:0] paddr,
    input  logic     [     APB_DW-1:0] pwdata,
    input  logic     [            3:0] pstrb,
    output logic     [     APB_DW-1:0] prdata,
    output logic                       pready,
    output logic                       pslverr,
    output logic                       irq,
    output logic                       init_done,
    output cfg_t                       cfg,
    // commands to the units
    output logic     [  CMD_UNITS-1:0] cmd_valid,
    output cmd_t     [  CMD_UNITS-1:0] cmd_cmd,
    input  logic     [  CMD_UNITS-1:0] cmd_ready,
    input  logic     [  CMD_UNITS-1:0] cmd_done,
    // doorbells and receive queue operations
    output logic                       sq_db_valid,
    output sq_db_t                     sq_db_data,
    input  logic                       sq_db_ready,
    output logic                       op_rq_valid,
    output ctx_op_t                    op_rq_data,
    input  logic                       op_rq_ready,
    output logic                       cq_db_valid,
    output cq_db_t                     cq_db_data,
    input  logic                       cq_db_ready,
    // events
    input  logic     [ERR_SOURCES-1:0] qp_err_valid,
    input  qp_err_t  [ERR_SOURCES-1:0] qp_err_data,
    input  logic     [CNT_SOURCES-1:0] cnt_valid,
    input  cnt_id_t  [CNT_SOURCES-1:0] cnt_data,
    input  logic                       verdict_valid,
    input  verdict_t                   verdict_data,
    output logic                       verdict_hold,
    input  logic                       cq_irq_valid,
    input  logic     [       CQ_W-1:0] cq_irq_data,
    input  logic     [ HOST_PORTS-1:0] cqe_err_valid,
    input  cqe_err_t [ HOST_PORTS-1:0] cqe_err_data
);

  jsl_cmd_if cmd[CMD_UNITS] ();
  jsl_stream_if #(.T(sq_db_t)) sq_db ();
  jsl_stream_if #(.T(ctx_op_t)) op_rq ();
  jsl_stream_if #(.T(cq_db_t)) cq_db ();
  jsl_event_if #(.T(qp_err_t)) qp_err[ERR_SOURCES] ();
  jsl_event_if #(.T(cnt_id_t)) cnt[CNT_SOURCES] ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_event_if #(.T(logic [CQ_W-1:0])) cq_irq ();
  jsl_event_if #(.T(cqe_err_t)) cqe_err[HOST_PORTS] ();

  for (genvar unit = 0; unit < CMD_UNITS; unit++) begin : g_cmd
    assign cmd_valid[unit] = cmd[unit].valid;
    assign cmd_cmd[unit]   = cmd[unit].cmd;
    assign cmd[unit].ready = cmd_ready[unit];
    assign cmd[unit].done  = cmd_done[unit];
  end

  for (genvar source = 0; source < ERR_SOURCES; source++) begin : g_qp_err
    assign qp_err[source].valid = qp_err_valid[source];
    assign qp_err[source].data  = qp_err_data[source];
  end

  for (genvar source = 0; source < CNT_SOURCES; source++) begin : g_cnt
    assign cnt[source].valid = cnt_valid[source];
    assign cnt[source].data  = cnt_data[source];
  end

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_cqe_err
    assign cqe_err[port].valid = cqe_err_valid[port];
    assign cqe_err[port].data  = cqe_err_data[port];
  end

  assign sq_db_valid   = sq_db.valid;
  assign sq_db_data    = sq_db.data;
  assign sq_db.ready   = sq_db_ready;
  assign op_rq_valid   = op_rq.valid;
  assign op_rq_data    = op_rq.data;
  assign op_rq.ready   = op_rq_ready;
  assign cq_db_valid   = cq_db.valid;
  assign cq_db_data    = cq_db.data;
  assign cq_db.ready   = cq_db_ready;
  assign verdict.valid = verdict_valid;
  assign verdict.data  = verdict_data;
  assign verdict_hold  = verdict.hold;
  assign cq_irq.valid  = cq_irq_valid;
  assign cq_irq.data   = cq_irq_data;

  jsl_csr #(
      .QPS(QPS)
  ) u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .init_done(init_done),
      .cfg      (cfg),
      .cmd      (cmd),
      .sq_db    (sq_db),
      .op_rq    (op_rq),
      .cq_db    (cq_db),
      .qp_err   (qp_err),
      .cnt      (cnt),
      .verdict  (verdict),
      .cq_irq   (cq_irq),
      .cqe_err  (cqe_err)
  );

endmodule
