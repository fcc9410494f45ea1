// Egress builder: arbitration, headers, CRC-32C and the transmit stream.
module jsl_tx_build
  import jsl_pkg::*;
#(
    parameter int PEERS = PEER_NUM
) (
    input logic                clk,
    input logic                rst_n,
    input cfg_t                cfg,
          jsl_cmd_if.unit      cmd,
          jsl_stream_if.dst    data_pkt,    // tx_pkt_t
          jsl_stream_if.dst    ack_pkt,     // tx_pkt_t
          jsl_stream_if.dst    probe_pkt,   // tx_pkt_t
          jsl_stream_if.dst    ctl_pkt,     // tx_pkt_t
          jsl_lookup_if.client txbuf_rd,    // txbuf_req_t, txbuf_rsp_t
          jsl_event_if.src     txbuf_free,  // logic [SLOT_W-1:0]
          jsl_axis_if.src      mac_tx,
          jsl_event_if.src     cnt          // cnt_id_t
);
endmodule
