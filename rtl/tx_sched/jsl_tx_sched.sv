// Send scheduler and segmenter with the TX payload buffer.
module jsl_tx_sched
  import jsl_pkg::*;
#(
    parameter int QPS    = QP_NUM,
    parameter int SLOTS  = TXBUF_SLOTS,
    parameter int RDJOBS = RDJOB_NUM
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_cmd_if.unit      cmd,
          jsl_stream_if.dst    sq_db,                      // sq_db_t
          jsl_axi_rd_if.client wqe_rd       [HOST_PORTS],
          jsl_axi_rd_if.client pay_rd       [HOST_PORTS],
          jsl_lookup_if.client path,                       // path_req_t, path_rsp_t
          jsl_stream_if.src    tx_pkt,                     // tx_pkt_t
          jsl_lookup_if.server txbuf_rd,                   // txbuf_req_t, txbuf_rsp_t
          jsl_event_if.dst     txbuf_free,                 // logic [SLOT_W-1:0]
          jsl_stream_if.src    sent,                       // sent_t
          jsl_event_if.dst     ackinfo,                    // ackinfo_t
          jsl_stream_if.dst    rtq,                        // rtq_t
          jsl_stream_if.dst    tx_chunk,                   // chunk_t
          jsl_event_if.src     tx_chunk_free,              // chunk_t
          jsl_stream_if.src    msgopen,                    // msgopen_t
          jsl_stream_if.dst    tx_retire,                  // retire_t
          jsl_event_if.src     rdtab_wr,                   // rdtab_t
          jsl_stream_if.src    rdjob,                      // rdjob_t
          jsl_bcast_if.dst     verdict,                    // verdict_t
          jsl_stream_if.src    op_job,                     // ctx_op_t
          jsl_event_if.src     qp_err                      // qp_err_t
);
endmodule
