// Ingress parser and validator with the RX packet buffer.
module jsl_rx_parse
  import jsl_pkg::*;
#(
    parameter int ROWS = RXBUF_ROWS
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_axis_if.dst      mac_rx,
          jsl_stream_if.src    desc,           // rx_desc_t
          jsl_lookup_if.server rxbuf_rd,       // rxbuf_req_t, rxbuf_rsp_t
          jsl_event_if.dst     rxbuf_release,  // logic [ROW_W-1:0]
          jsl_event_if.src     cnt             // cnt_id_t
);
endmodule
