// Message completion tracker and CQE writer.
module jsl_cmpl
  import jsl_pkg::*;
#(
    parameter int CNTS = CNT_NUM,
    parameter int CQS  = CQ_NUM
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_cmd_if.unit      cmd,
          jsl_bcast_if.dst     verdict,                    // verdict_t
          jsl_stream_if.dst    bytes,                      // bytes_t
          jsl_stream_if.dst    msgack,                     // msgack_t
          jsl_stream_if.dst    msgopen,                    // msgopen_t
          jsl_stream_if.src    op_retire,                  // ctx_op_t
          jsl_stream_if.src    tx_retire,                  // retire_t
          jsl_stream_if.src    rx_chunk,                   // chunk_t
          jsl_event_if.dst     rx_chunk_free,              // chunk_t
          jsl_stream_if.src    tx_chunk,                   // chunk_t
          jsl_event_if.dst     tx_chunk_free,              // chunk_t
          jsl_event_if.src     rdtab_clr,                  // logic [CNT_IDX_W-1:0]
          jsl_stream_if.dst    cq_db,                      // cq_db_t
          jsl_event_if.src     cq_irq,                     // logic [CQ_W-1:0]
          jsl_axi_wr_if.client cqe_wr       [HOST_PORTS],
          jsl_event_if.src     qp_err                      // qp_err_t
);
endmodule
