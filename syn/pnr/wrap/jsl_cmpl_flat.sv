// Completion tracker with its interfaces brought out as plain ports, for layout on its own.
module jsl_cmpl_flat
  import jsl_pkg::*;
#(
    parameter int CNTS = CNT_NUM,
    parameter int CQS  = CQ_NUM,
    parameter int QPS  = QP_NUM
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  cfg_t                      cfg,
    // commands
    input  logic                      cmd_valid,
    input  cmd_t                      cmd_cmd,
    output logic                      cmd_ready,
    output logic                      cmd_done,
    input  logic                      place_done,
    // verdicts
    input  logic                      verdict_valid,
    input  verdict_t                  verdict_data,
    output logic                      verdict_hold,
    // placed bytes and message events
    input  logic                      bytes_valid,
    input  bytes_t                    bytes_data,
    output logic                      bytes_ready,
    input  logic                      msgack_valid,
    input  msgack_t                   msgack_data,
    output logic                      msgack_ready,
    input  logic                      msgopen_valid,
    input  msgopen_t                  msgopen_data,
    output logic                      msgopen_ready,
    // retirements
    output logic                      op_retire_valid,
    output ctx_op_t                   op_retire_data,
    input  logic                      op_retire_ready,
    output logic                      tx_retire_valid,
    output retire_t                   tx_retire_data,
    input  logic                      tx_retire_ready,
    // chunk pools
    output logic                      rx_chunk_valid,
    output chunk_t                    rx_chunk_data,
    input  logic                      rx_chunk_ready,
    input  logic                      rx_chunk_free_valid,
    input  chunk_t                    rx_chunk_free_data,
    output logic                      tx_chunk_valid,
    output chunk_t                    tx_chunk_data,
    input  logic                      tx_chunk_ready,
    input  logic                      tx_chunk_free_valid,
    input  chunk_t                    tx_chunk_free_data,
    input  logic                      rx_want_valid,
    input  logic     [     QPN_W-1:0] rx_want_data,
    input  logic                      tx_want_valid,
    input  logic     [     QPN_W-1:0] tx_want_data,
    output logic                      rx_owner_valid,
    output logic     [     QPN_W-1:0] rx_owner_data,
    output logic                      tx_owner_valid,
    output logic     [     QPN_W-1:0] tx_owner_data,
    output logic                      pool_short,
    output logic                      rdtab_clr_valid,
    output logic     [ CNT_IDX_W-1:0] rdtab_clr_data,
    // completion queues
    input  logic                      cq_db_valid,
    input  cq_db_t                    cq_db_data,
    output logic                      cq_db_ready,
    output logic                      cq_irq_valid,
    output logic     [      CQ_W-1:0] cq_irq_data,
    // CQE writes, one per host port
    output logic     [HOST_PORTS-1:0] cqe_wr_aw_valid,
    output axi_req_t [HOST_PORTS-1:0] cqe_wr_aw,
    input  logic     [HOST_PORTS-1:0] cqe_wr_aw_ready,
    output logic     [HOST_PORTS-1:0] cqe_wr_w_valid,
    output axi_w_t   [HOST_PORTS-1:0] cqe_wr_w,
    input  logic     [HOST_PORTS-1:0] cqe_wr_w_ready,
    input  logic     [HOST_PORTS-1:0] cqe_wr_b_valid,
    input  axi_b_t   [HOST_PORTS-1:0] cqe_wr_b,
    output logic     [HOST_PORTS-1:0] cqe_err_valid,
    output cqe_err_t [HOST_PORTS-1:0] cqe_err_data,
    // counters and errors
    output logic                      cnt_valid,
    output cnt_id_t                   cnt_data,
    output logic                      cq_full_valid,
    output cnt_id_t                   cq_full_data,
    output logic                      qp_err_valid,
    output qp_err_t                   qp_err_data
);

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
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_owner ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_owner ();
  jsl_event_if #(.T(logic [CNT_IDX_W-1:0])) rdtab_clr ();
  jsl_stream_if #(.T(cq_db_t)) cq_db ();
  jsl_event_if #(.T(logic [CQ_W-1:0])) cq_irq ();
  jsl_axi_wr_if cqe_wr[HOST_PORTS] ();
  jsl_event_if #(.T(cqe_err_t)) cqe_err[HOST_PORTS] ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();
  jsl_event_if #(.T(cnt_id_t)) cq_full ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    assign cqe_wr_aw_valid[port] = cqe_wr[port].aw_valid;
    assign cqe_wr_aw[port]       = cqe_wr[port].aw;
    assign cqe_wr[port].aw_ready = cqe_wr_aw_ready[port];
    assign cqe_wr_w_valid[port]  = cqe_wr[port].w_valid;
    assign cqe_wr_w[port]        = cqe_wr[port].w;
    assign cqe_wr[port].w_ready  = cqe_wr_w_ready[port];
    assign cqe_wr[port].b_valid  = cqe_wr_b_valid[port];
    assign cqe_wr[port].b        = cqe_wr_b[port];
    assign cqe_err_valid[port]   = cqe_err[port].valid;
    assign cqe_err_data[port]    = cqe_err[port].data;
  end

  assign cmd.valid           = cmd_valid;
  assign cmd.cmd             = cmd_cmd;
  assign cmd_ready           = cmd.ready;
  assign cmd_done            = cmd.done;
  assign verdict.valid       = verdict_valid;
  assign verdict.data        = verdict_data;
  assign verdict_hold        = verdict.hold;
  assign bytes.valid         = bytes_valid;
  assign bytes.data          = bytes_data;
  assign bytes_ready         = bytes.ready;
  assign msgack.valid        = msgack_valid;
  assign msgack.data         = msgack_data;
  assign msgack_ready        = msgack.ready;
  assign msgopen.valid       = msgopen_valid;
  assign msgopen.data        = msgopen_data;
  assign msgopen_ready       = msgopen.ready;
  assign op_retire_valid     = op_retire.valid;
  assign op_retire_data      = op_retire.data;
  assign op_retire.ready     = op_retire_ready;
  assign tx_retire_valid     = tx_retire.valid;
  assign tx_retire_data      = tx_retire.data;
  assign tx_retire.ready     = tx_retire_ready;
  assign rx_chunk_valid      = rx_chunk.valid;
  assign rx_chunk_data       = rx_chunk.data;
  assign rx_chunk.ready      = rx_chunk_ready;
  assign rx_chunk_free.valid = rx_chunk_free_valid;
  assign rx_chunk_free.data  = rx_chunk_free_data;
  assign tx_chunk_valid      = tx_chunk.valid;
  assign tx_chunk_data       = tx_chunk.data;
  assign tx_chunk.ready      = tx_chunk_ready;
  assign tx_chunk_free.valid = tx_chunk_free_valid;
  assign tx_chunk_free.data  = tx_chunk_free_data;
  assign rx_want.valid       = rx_want_valid;
  assign rx_want.data        = rx_want_data;
  assign tx_want.valid       = tx_want_valid;
  assign tx_want.data        = tx_want_data;
  assign rx_owner_valid      = rx_owner.valid;
  assign rx_owner_data       = rx_owner.data;
  assign tx_owner_valid      = tx_owner.valid;
  assign tx_owner_data       = tx_owner.data;
  assign rdtab_clr_valid     = rdtab_clr.valid;
  assign rdtab_clr_data      = rdtab_clr.data;
  assign cq_db.valid         = cq_db_valid;
  assign cq_db.data          = cq_db_data;
  assign cq_db_ready         = cq_db.ready;
  assign cq_irq_valid        = cq_irq.valid;
  assign cq_irq_data         = cq_irq.data;
  assign cnt_valid           = cnt.valid;
  assign cnt_data            = cnt.data;
  assign cq_full_valid       = cq_full.valid;
  assign cq_full_data        = cq_full.data;
  assign qp_err_valid        = qp_err.valid;
  assign qp_err_data         = qp_err.data;

  jsl_cmpl #(
      .CNTS(CNTS),
      .CQS (CQS),
      .QPS (QPS)
  ) u_cmpl (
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

endmodule
