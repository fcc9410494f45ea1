// ACK and NACK generator with per-QP coalescing.
module jsl_ack_gen
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM
) (
    input logic             clk,
    input logic             rst_n,
    input cfg_t             cfg,
          jsl_cmd_if.unit   cmd,
          jsl_bcast_if.dst  verdict,  // verdict_t
          jsl_stream_if.src probe,    // ctx_op_t
          jsl_stream_if.src ack_pkt   // tx_pkt_t
);
endmodule
