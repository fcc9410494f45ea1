// Path selector with per-QP masks, exclusion and probes.
module jsl_path_sel
  import jsl_pkg::*;
#(
    parameter int QPS = QP_NUM
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_cmd_if.unit      cmd,
          jsl_lookup_if.server path,       // path_req_t, path_rsp_t
          jsl_stream_if.dst    loss,       // loss_t
          jsl_bcast_if.dst     verdict,    // verdict_t
          jsl_stream_if.src    probe_pkt,  // tx_pkt_t
          jsl_stream_if.src    rate        // rate_t
);
endmodule
