// Send scheduler with its interfaces brought out as plain ports, for layout on its own.
module jsl_tx_sched_flat
  import jsl_pkg::*;
#(
    parameter int QPS    = QP_NUM,
    parameter int SLOTS  = TXBUF_SLOTS,
    parameter int RDJOBS = RDJOB_NUM
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_t                        cfg,
    // commands
    input  logic                        cmd_valid,
    input  cmd_t                        cmd_cmd,
    output logic                        cmd_ready,
    output logic                        cmd_done,
    // doorbells
    input  logic                        sq_db_valid,
    input  sq_db_t                      sq_db_data,
    output logic                        sq_db_ready,
    // WQE and payload reads of the host ports
    output logic       [HOST_PORTS-1:0] wqe_rd_ar_valid,
    output axi_req_t   [HOST_PORTS-1:0] wqe_rd_ar,
    input  logic       [HOST_PORTS-1:0] wqe_rd_ar_ready,
    input  logic       [HOST_PORTS-1:0] wqe_rd_r_valid,
    input  axi_r_t     [HOST_PORTS-1:0] wqe_rd_r,
    output logic       [HOST_PORTS-1:0] pay_rd_ar_valid,
    output axi_req_t   [HOST_PORTS-1:0] pay_rd_ar,
    input  logic       [HOST_PORTS-1:0] pay_rd_ar_ready,
    input  logic       [HOST_PORTS-1:0] pay_rd_r_valid,
    input  axi_r_t     [HOST_PORTS-1:0] pay_rd_r,
    // path lookup
    output logic                        path_req_valid,
    output path_req_t                   path_req,
    input  logic                        path_rsp_valid,
    input  path_rsp_t                   path_rsp,
    // packets to the builder
    output logic                        tx_pkt_valid,
    output tx_pkt_t                     tx_pkt_data,
    input  logic                        tx_pkt_ready,
    // TX buffer
    input  logic                        txbuf_rd_req_valid,
    input  txbuf_req_t                  txbuf_rd_req,
    output logic                        txbuf_rd_rsp_valid,
    output txbuf_rsp_t                  txbuf_rd_rsp,
    input  logic                        txbuf_free_valid,
    input  logic       [    SLOT_W-1:0] txbuf_free_data,
    // retransmission
    output logic                        sent_valid,
    output sent_t                       sent_data,
    input  logic                        sent_ready,
    input  logic                        ackinfo_valid,
    input  ackinfo_t                    ackinfo_data,
    input  logic                        rtq_valid,
    input  rtq_t                        rtq_data,
    output logic                        rtq_ready,
    // counter chunks
    input  logic                        tx_chunk_valid,
    input  chunk_t                      tx_chunk_data,
    output logic                        tx_chunk_ready,
    output logic                        tx_chunk_free_valid,
    output chunk_t                      tx_chunk_free_data,
    // messages
    output logic                        msgopen_valid,
    output msgopen_t                    msgopen_data,
    input  logic                        msgopen_ready,
    input  logic                        tx_retire_valid,
    input  retire_t                     tx_retire_data,
    output logic                        tx_retire_ready,
    // read jobs
    output logic                        rdtab_wr_valid,
    output rdtab_t                      rdtab_wr_data,
    output logic                        rdjob_valid,
    output rdjob_t                      rdjob_data,
    input  logic                        rdjob_ready,
    // verdicts, context operations and errors
    input  logic                        verdict_valid,
    input  verdict_t                    verdict_data,
    output logic                        verdict_hold,
    output logic                        op_job_valid,
    output ctx_op_t                     op_job_data,
    input  logic                        op_job_ready,
    output logic                        qp_err_valid,
    output qp_err_t                     qp_err_data,
    // context ownership
    input  logic                        pool_short,
    input  logic                        tx_owner_valid,
    input  logic       [     QPN_W-1:0] tx_owner_data,
    output logic                        tx_want_valid,
    output logic       [     QPN_W-1:0] tx_want_data
);

  jsl_cmd_if cmd ();
  jsl_stream_if #(.T(sq_db_t)) sq_db ();
  jsl_axi_rd_if wqe_rd[HOST_PORTS] ();
  jsl_axi_rd_if pay_rd[HOST_PORTS] ();
  jsl_lookup_if #(
      .REQ_T(path_req_t),
      .RSP_T(path_rsp_t)
  ) path ();
  jsl_stream_if #(.T(tx_pkt_t)) tx_pkt ();
  jsl_lookup_if #(
      .REQ_T(txbuf_req_t),
      .RSP_T(txbuf_rsp_t)
  ) txbuf_rd ();
  jsl_event_if #(.T(logic [SLOT_W-1:0])) txbuf_free ();
  jsl_stream_if #(.T(sent_t)) sent ();
  jsl_event_if #(.T(ackinfo_t)) ackinfo ();
  jsl_stream_if #(.T(rtq_t)) rtq ();
  jsl_stream_if #(.T(chunk_t)) tx_chunk ();
  jsl_event_if #(.T(chunk_t)) tx_chunk_free ();
  jsl_stream_if #(.T(msgopen_t)) msgopen ();
  jsl_stream_if #(.T(retire_t)) tx_retire ();
  jsl_event_if #(.T(rdtab_t)) rdtab_wr ();
  jsl_stream_if #(.T(rdjob_t)) rdjob ();
  jsl_bcast_if #(.T(verdict_t)) verdict ();
  jsl_stream_if #(.T(ctx_op_t)) op_job ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_owner ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_want ();

  // HOST PORTS
  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    assign wqe_rd_ar_valid[port] = wqe_rd[port].ar_valid;
    assign wqe_rd_ar[port]       = wqe_rd[port].ar;
    assign wqe_rd[port].ar_ready = wqe_rd_ar_ready[port];
    assign wqe_rd[port].r_valid  = wqe_rd_r_valid[port];
    assign wqe_rd[port].r        = wqe_rd_r[port];
    assign pay_rd_ar_valid[port] = pay_rd[port].ar_valid;
    assign pay_rd_ar[port]       = pay_rd[port].ar;
    assign pay_rd[port].ar_ready = pay_rd_ar_ready[port];
    assign pay_rd[port].r_valid  = pay_rd_r_valid[port];
    assign pay_rd[port].r        = pay_rd_r[port];
  end

  // PLAIN PORTS
  assign cmd.valid           = cmd_valid;
  assign cmd.cmd             = cmd_cmd;
  assign cmd_ready           = cmd.ready;
  assign cmd_done            = cmd.done;
  assign sq_db.valid         = sq_db_valid;
  assign sq_db.data          = sq_db_data;
  assign sq_db_ready         = sq_db.ready;
  assign path_req_valid      = path.req_valid;
  assign path_req            = path.req;
  assign path.rsp_valid      = path_rsp_valid;
  assign path.rsp            = path_rsp;
  assign tx_pkt_valid        = tx_pkt.valid;
  assign tx_pkt_data         = tx_pkt.data;
  assign tx_pkt.ready        = tx_pkt_ready;
  assign txbuf_rd.req_valid  = txbuf_rd_req_valid;
  assign txbuf_rd.req        = txbuf_rd_req;
  assign txbuf_rd_rsp_valid  = txbuf_rd.rsp_valid;
  assign txbuf_rd_rsp        = txbuf_rd.rsp;
  assign txbuf_free.valid    = txbuf_free_valid;
  assign txbuf_free.data     = txbuf_free_data;
  assign sent_valid          = sent.valid;
  assign sent_data           = sent.data;
  assign sent.ready          = sent_ready;
  assign ackinfo.valid       = ackinfo_valid;
  assign ackinfo.data        = ackinfo_data;
  assign rtq.valid           = rtq_valid;
  assign rtq.data            = rtq_data;
  assign rtq_ready           = rtq.ready;
  assign tx_chunk.valid      = tx_chunk_valid;
  assign tx_chunk.data       = tx_chunk_data;
  assign tx_chunk_ready      = tx_chunk.ready;
  assign tx_chunk_free_valid = tx_chunk_free.valid;
  assign tx_chunk_free_data  = tx_chunk_free.data;
  assign msgopen_valid       = msgopen.valid;
  assign msgopen_data        = msgopen.data;
  assign msgopen.ready       = msgopen_ready;
  assign tx_retire.valid     = tx_retire_valid;
  assign tx_retire.data      = tx_retire_data;
  assign tx_retire_ready     = tx_retire.ready;
  assign rdtab_wr_valid      = rdtab_wr.valid;
  assign rdtab_wr_data       = rdtab_wr.data;
  assign rdjob_valid         = rdjob.valid;
  assign rdjob_data          = rdjob.data;
  assign rdjob.ready         = rdjob_ready;
  assign verdict.valid       = verdict_valid;
  assign verdict.data        = verdict_data;
  assign verdict_hold        = verdict.hold;
  assign op_job_valid        = op_job.valid;
  assign op_job_data         = op_job.data;
  assign op_job.ready        = op_job_ready;
  assign qp_err_valid        = qp_err.valid;
  assign qp_err_data         = qp_err.data;
  assign tx_owner.valid      = tx_owner_valid;
  assign tx_owner.data       = tx_owner_data;
  assign tx_want_valid       = tx_want.valid;
  assign tx_want_data        = tx_want.data;

  jsl_tx_sched #(
      .QPS   (QPS),
      .SLOTS (SLOTS),
      .RDJOBS(RDJOBS)
  ) u_tx_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd),
      .sq_db        (sq_db),
      .wqe_rd       (wqe_rd),
      .pay_rd       (pay_rd),
      .path         (path),
      .tx_pkt       (tx_pkt),
      .txbuf_rd     (txbuf_rd),
      .txbuf_free   (txbuf_free),
      .sent         (sent),
      .ackinfo      (ackinfo),
      .rtq          (rtq),
      .tx_chunk     (tx_chunk),
      .tx_chunk_free(tx_chunk_free),
      .msgopen      (msgopen),
      .tx_retire    (tx_retire),
      .rdtab_wr     (rdtab_wr),
      .rdjob        (rdjob),
      .verdict      (verdict),
      .op_job       (op_job),
      .qp_err       (qp_err),
      .pool_short   (pool_short),
      .tx_owner     (tx_owner),
      .tx_want      (tx_want)
  );

endmodule
