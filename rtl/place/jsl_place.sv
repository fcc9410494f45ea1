// Protection check and out-of-order placement into host memory.
module jsl_place
  import jsl_pkg::*;
#(
    parameter int MRS = MR_NUM
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_cmd_if.unit      cmd,
          jsl_lookup_if.server chk,                        // chk_req_t, chk_rsp_t
          jsl_bcast_if.dst     verdict,                    // verdict_t
          jsl_lookup_if.client rxbuf_rd,                   // rxbuf_req_t, rxbuf_rsp_t
          jsl_event_if.src     rxbuf_release,              // logic [ROW_W-1:0]
          jsl_axi_wr_if.client wr           [HOST_PORTS],
          jsl_stream_if.src    bytes,                      // bytes_t
          jsl_event_if.dst     rdtab_wr,                   // rdtab_t
          jsl_event_if.dst     rdtab_clr                   // logic [CNT_IDX_W-1:0]
);
endmodule
