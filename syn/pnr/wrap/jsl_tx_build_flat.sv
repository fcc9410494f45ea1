// Packet builder with its interfaces brought out as plain ports, for layout on its own.
module jsl_tx_build_flat
  import jsl_pkg::*;
#(
    parameter int PEERS = PEER_NUM
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  cfg_t                    cfg,
    // commands
    input  logic                    cmd_valid,
    input  cmd_t                    cmd_cmd,
    output logic                    cmd_ready,
    output logic                    cmd_done,
    // packet streams
    input  logic                    data_pkt_valid,
    input  tx_pkt_t                 data_pkt_data,
    output logic                    data_pkt_ready,
    input  logic                    ack_pkt_valid,
    input  tx_pkt_t                 ack_pkt_data,
    output logic                    ack_pkt_ready,
    input  logic                    probe_pkt_valid,
    input  tx_pkt_t                 probe_pkt_data,
    output logic                    probe_pkt_ready,
    input  logic                    ctl_pkt_valid,
    input  tx_pkt_t                 ctl_pkt_data,
    output logic                    ctl_pkt_ready,
    // TX buffer reads and frees
    output logic                    txbuf_rd_req_valid,
    output txbuf_req_t              txbuf_rd_req,
    input  logic                    txbuf_rd_rsp_valid,
    input  txbuf_rsp_t              txbuf_rd_rsp,
    output logic                    txbuf_free_valid,
    output logic       [SLOT_W-1:0] txbuf_free_data,
    // MAC transmit stream
    output logic       [MAC_DW-1:0] mac_tx_tdata,
    output logic       [MAC_KW-1:0] mac_tx_tkeep,
    output logic                    mac_tx_tlast,
    output logic                    mac_tx_tuser,
    output logic                    mac_tx_tvalid,
    input  logic                    mac_tx_tready,
    // counters
    output logic                    cnt_valid,
    output cnt_id_t                 cnt_data
);

  jsl_cmd_if cmd ();
  jsl_stream_if #(.T(tx_pkt_t)) data_pkt ();
  jsl_stream_if #(.T(tx_pkt_t)) ack_pkt ();
  jsl_stream_if #(.T(tx_pkt_t)) probe_pkt ();
  jsl_stream_if #(.T(tx_pkt_t)) ctl_pkt ();
  jsl_lookup_if #(
      .REQ_T(txbuf_req_t),
      .RSP_T(txbuf_rsp_t)
  ) txbuf_rd ();
  jsl_event_if #(.T(logic [SLOT_W-1:0])) txbuf_free ();
  jsl_axis_if mac_tx ();
  jsl_event_if #(.T(cnt_id_t)) cnt ();

  assign cmd.valid          = cmd_valid;
  assign cmd.cmd            = cmd_cmd;
  assign cmd_ready          = cmd.ready;
  assign cmd_done           = cmd.done;
  assign data_pkt.valid     = data_pkt_valid;
  assign data_pkt.data      = data_pkt_data;
  assign data_pkt_ready     = data_pkt.ready;
  assign ack_pkt.valid      = ack_pkt_valid;
  assign ack_pkt.data       = ack_pkt_data;
  assign ack_pkt_ready      = ack_pkt.ready;
  assign probe_pkt.valid    = probe_pkt_valid;
  assign probe_pkt.data     = probe_pkt_data;
  assign probe_pkt_ready    = probe_pkt.ready;
  assign ctl_pkt.valid      = ctl_pkt_valid;
  assign ctl_pkt.data       = ctl_pkt_data;
  assign ctl_pkt_ready      = ctl_pkt.ready;
  assign txbuf_rd_req_valid = txbuf_rd.req_valid;
  assign txbuf_rd_req       = txbuf_rd.req;
  assign txbuf_rd.rsp_valid = txbuf_rd_rsp_valid;
  assign txbuf_rd.rsp       = txbuf_rd_rsp;
  assign txbuf_free_valid   = txbuf_free.valid;
  assign txbuf_free_data    = txbuf_free.data;
  assign mac_tx_tdata       = mac_tx.tdata;
  assign mac_tx_tkeep       = mac_tx.tkeep;
  assign mac_tx_tlast       = mac_tx.tlast;
  assign mac_tx_tuser       = mac_tx.tuser;
  assign mac_tx_tvalid      = mac_tx.tvalid;
  assign mac_tx.tready      = mac_tx_tready;
  assign cnt_valid          = cnt.valid;
  assign cnt_data           = cnt.data;

  jsl_tx_build #(
      .PEERS(PEERS)
  ) u_tx_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .cmd       (cmd),
      .data_pkt  (data_pkt),
      .ack_pkt   (ack_pkt),
      .probe_pkt (probe_pkt),
      .ctl_pkt   (ctl_pkt),
      .txbuf_rd  (txbuf_rd),
      .txbuf_free(txbuf_free),
      .mac_tx    (mac_tx),
      .cnt       (cnt)
  );

endmodule
