// Queue-pair context pipeline of the receive path.
module jsl_qp_ctx
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM,
    parameter int BITMAPS = BMP_NUM
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_stream_if.dst    desc,           // rx_desc_t
          jsl_cmd_if.unit      cmd,
          jsl_stream_if.dst    op_probe,       // ctx_op_t
          jsl_stream_if.dst    op_retire,      // ctx_op_t
          jsl_stream_if.dst    op_job,         // ctx_op_t
          jsl_stream_if.dst    op_rq,          // ctx_op_t
          jsl_lookup_if.client chk,            // chk_req_t, chk_rsp_t
          jsl_stream_if.dst    rx_chunk,       // chunk_t
          jsl_event_if.src     rx_chunk_free,  // chunk_t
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
endmodule
