// QP context with its interfaces brought out as plain ports, for layout on its own.
module jsl_qp_ctx_flat
  import jsl_pkg::*;
#(
    parameter int QPS     = QP_NUM,
    parameter int BITMAPS = BMP_NUM,
    parameter int PEERS   = PEER_NUM,
    parameter int WINDOW  = WIN
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  cfg_t                 cfg,
    // descriptors and commands
    input  logic                 desc_valid,
    input  rx_desc_t             desc_data,
    output logic                 desc_ready,
    input  logic                 cmd_valid,
    input  cmd_t                 cmd_cmd,
    output logic                 cmd_ready,
    output logic                 cmd_done,
    // context operations
    input  logic                 op_probe_valid,
    input  ctx_op_t              op_probe_data,
    output logic                 op_probe_ready,
    input  logic                 op_retire_valid,
    input  ctx_op_t              op_retire_data,
    output logic                 op_retire_ready,
    input  logic                 op_job_valid,
    input  ctx_op_t              op_job_data,
    output logic                 op_job_ready,
    input  logic                 op_rq_valid,
    input  ctx_op_t              op_rq_data,
    output logic                 op_rq_ready,
    // protection checks
    output logic                 chk_req_valid,
    output chk_req_t             chk_req,
    input  logic                 chk_rsp_valid,
    input  chk_rsp_t             chk_rsp,
    // receive chunks
    input  logic                 rx_chunk_valid,
    input  chunk_t               rx_chunk_data,
    output logic                 rx_chunk_ready,
    input  logic                 rx_owner_valid,
    input  logic     [QPN_W-1:0] rx_owner_data,
    output logic                 rx_chunk_free_valid,
    output chunk_t               rx_chunk_free_data,
    output logic                 rx_want_valid,
    output logic     [QPN_W-1:0] rx_want_data,
    input  logic                 pool_short,
    // read jobs
    input  logic                 rdjob_valid,
    input  rdjob_t               rdjob_data,
    output logic                 rdjob_ready,
    // verdicts, one broadcast per unit
    output logic                 v_place_valid,
    output verdict_t             v_place_data,
    input  logic                 v_place_hold,
    output logic                 v_cmpl_valid,
    output verdict_t             v_cmpl_data,
    input  logic                 v_cmpl_hold,
    output logic                 v_ack_valid,
    output verdict_t             v_ack_data,
    input  logic                 v_ack_hold,
    output logic                 v_retx_valid,
    output verdict_t             v_retx_data,
    input  logic                 v_retx_hold,
    output logic                 v_path_valid,
    output verdict_t             v_path_data,
    input  logic                 v_path_hold,
    output logic                 v_sched_valid,
    output verdict_t             v_sched_data,
    input  logic                 v_sched_hold,
    output logic                 v_csr_valid,
    output verdict_t             v_csr_data,
    input  logic                 v_csr_hold,
    // errors
    output logic                 qp_err_valid,
    output qp_err_t              qp_err_data
);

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
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_owner ();
  jsl_event_if #(.T(chunk_t)) rx_chunk_free ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_want ();
  jsl_stream_if #(.T(rdjob_t)) rdjob ();
  jsl_bcast_if #(.T(verdict_t)) v_place ();
  jsl_bcast_if #(.T(verdict_t)) v_cmpl ();
  jsl_bcast_if #(.T(verdict_t)) v_ack ();
  jsl_bcast_if #(.T(verdict_t)) v_retx ();
  jsl_bcast_if #(.T(verdict_t)) v_path ();
  jsl_bcast_if #(.T(verdict_t)) v_sched ();
  jsl_bcast_if #(.T(verdict_t)) v_csr ();
  jsl_event_if #(.T(qp_err_t)) qp_err ();

  assign desc.valid          = desc_valid;
  assign desc.data           = desc_data;
  assign desc_ready          = desc.ready;
  assign cmd.valid           = cmd_valid;
  assign cmd.cmd             = cmd_cmd;
  assign cmd_ready           = cmd.ready;
  assign cmd_done            = cmd.done;
  assign op_probe.valid      = op_probe_valid;
  assign op_probe.data       = op_probe_data;
  assign op_probe_ready      = op_probe.ready;
  assign op_retire.valid     = op_retire_valid;
  assign op_retire.data      = op_retire_data;
  assign op_retire_ready     = op_retire.ready;
  assign op_job.valid        = op_job_valid;
  assign op_job.data         = op_job_data;
  assign op_job_ready        = op_job.ready;
  assign op_rq.valid         = op_rq_valid;
  assign op_rq.data          = op_rq_data;
  assign op_rq_ready         = op_rq.ready;
  assign chk_req_valid       = chk.req_valid;
  assign chk_req             = chk.req;
  assign chk.rsp_valid       = chk_rsp_valid;
  assign chk.rsp             = chk_rsp;
  assign rx_chunk.valid      = rx_chunk_valid;
  assign rx_chunk.data       = rx_chunk_data;
  assign rx_chunk_ready      = rx_chunk.ready;
  assign rx_owner.valid      = rx_owner_valid;
  assign rx_owner.data       = rx_owner_data;
  assign rx_chunk_free_valid = rx_chunk_free.valid;
  assign rx_chunk_free_data  = rx_chunk_free.data;
  assign rx_want_valid       = rx_want.valid;
  assign rx_want_data        = rx_want.data;
  assign rdjob.valid         = rdjob_valid;
  assign rdjob.data          = rdjob_data;
  assign rdjob_ready         = rdjob.ready;
  assign v_place_valid       = v_place.valid;
  assign v_place_data        = v_place.data;
  assign v_place.hold        = v_place_hold;
  assign v_cmpl_valid        = v_cmpl.valid;
  assign v_cmpl_data         = v_cmpl.data;
  assign v_cmpl.hold         = v_cmpl_hold;
  assign v_ack_valid         = v_ack.valid;
  assign v_ack_data          = v_ack.data;
  assign v_ack.hold          = v_ack_hold;
  assign v_retx_valid        = v_retx.valid;
  assign v_retx_data         = v_retx.data;
  assign v_retx.hold         = v_retx_hold;
  assign v_path_valid        = v_path.valid;
  assign v_path_data         = v_path.data;
  assign v_path.hold         = v_path_hold;
  assign v_sched_valid       = v_sched.valid;
  assign v_sched_data        = v_sched.data;
  assign v_sched.hold        = v_sched_hold;
  assign v_csr_valid         = v_csr.valid;
  assign v_csr_data          = v_csr.data;
  assign v_csr.hold          = v_csr_hold;
  assign qp_err_valid        = qp_err.valid;
  assign qp_err_data         = qp_err.data;

  jsl_qp_ctx #(
      .QPS    (QPS),
      .BITMAPS(BITMAPS),
      .PEERS  (PEERS),
      .WINDOW (WINDOW)
  ) u_qp_ctx (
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

endmodule
