// Receive parser with its interfaces brought out as plain ports, for layout on its own.
module jsl_rx_parse_flat
  import jsl_pkg::*;
#(
    parameter int ROWS = RXBUF_ROWS
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  cfg_t                    cfg,
    // MAC receive stream
    input  logic       [MAC_DW-1:0] mac_rx_tdata,
    input  logic       [MAC_KW-1:0] mac_rx_tkeep,
    input  logic                    mac_rx_tlast,
    input  logic                    mac_rx_tuser,
    input  logic                    mac_rx_tvalid,
    output logic                    mac_rx_tready,
    // descriptors
    output logic                    desc_valid,
    output rx_desc_t                desc_data,
    input  logic                    desc_ready,
    // RX buffer reads and releases
    input  logic                    rxbuf_rd_req_valid,
    input  rxbuf_req_t              rxbuf_rd_req,
    output logic                    rxbuf_rd_rsp_valid,
    output rxbuf_rsp_t              rxbuf_rd_rsp,
    input  logic                    rxbuf_release_valid,
    input  logic       [ ROW_W-1:0] rxbuf_release_data,
    // counters
    output logic                    cnt_valid,
    output cnt_id_t                 cnt_data
);

  jsl_axis_if mac_rx ();
  jsl_stream_if #(.T(rx_desc_t)) desc ();
  jsl_lookup_if #(
      .REQ_T(rxbuf_req_t),
      .RSP_T(rxbuf_rsp_t)
  ) rxbuf_rd ();
  jsl_event_if #(.T(logic [ROW_W-1:0])) rxbuf_release ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();

  assign mac_rx.tdata        = mac_rx_tdata;
  assign mac_rx.tkeep        = mac_rx_tkeep;
  assign mac_rx.tlast        = mac_rx_tlast;
  assign mac_rx.tuser        = mac_rx_tuser;
  assign mac_rx.tvalid       = mac_rx_tvalid;
  assign mac_rx_tready       = mac_rx.tready;
  assign desc_valid          = desc.valid;
  assign desc_data           = desc.data;
  assign desc.ready          = desc_ready;
  assign rxbuf_rd.req_valid  = rxbuf_rd_req_valid;
  assign rxbuf_rd.req        = rxbuf_rd_req;
  assign rxbuf_rd_rsp_valid  = rxbuf_rd.rsp_valid;
  assign rxbuf_rd_rsp        = rxbuf_rd.rsp;
  assign rxbuf_release.valid = rxbuf_release_valid;
  assign rxbuf_release.data  = rxbuf_release_data;
  assign cnt_valid           = cnt.valid;
  assign cnt_data            = cnt.data;

  jsl_rx_parse #(
      .ROWS(ROWS)
  ) u_rx_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .mac_rx       (mac_rx),
      .desc         (desc),
      .rxbuf_rd     (rxbuf_rd),
      .rxbuf_release(rxbuf_release),
      .cnt          (cnt)
  );

endmodule
