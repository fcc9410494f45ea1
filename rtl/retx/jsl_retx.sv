// Retransmission tracker with send windows, scoreboards and timer wheel.
module jsl_retx
  import jsl_pkg::*;
#(
    parameter int QPS    = QP_NUM,
    parameter int BOARDS = BMP_NUM
) (
    input logic             clk,
    input logic             rst_n,
    input cfg_t             cfg,
          jsl_cmd_if.unit   cmd,
          jsl_bcast_if.dst  verdict,  // verdict_t
          jsl_stream_if.dst sent,     // sent_t
          jsl_event_if.src  ackinfo,  // ackinfo_t
          jsl_stream_if.src rtq,      // rtq_t
          jsl_stream_if.src msgack,   // msgack_t
          jsl_stream_if.src loss,     // loss_t
          jsl_stream_if.src ctl_pkt,  // tx_pkt_t
          jsl_event_if.src  cnt,      // cnt_id_t
          jsl_event_if.src  qp_err    // qp_err_t
);
endmodule
