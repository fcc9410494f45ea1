// Top of the transport with flat ports.
module jsl_top
  import jsl_pkg::*;
#(
    parameter int QP_NUM_P      = QP_NUM,
    parameter int BMP_NUM_P     = BMP_NUM,
    parameter int MR_NUM_P      = MR_NUM,
    parameter int CNT_NUM_P     = CNT_NUM,
    parameter int CQ_NUM_P      = CQ_NUM,
    parameter int PEER_NUM_P    = PEER_NUM,
    parameter int RDJOB_NUM_P   = RDJOB_NUM,
    parameter int TXBUF_SLOTS_P = TXBUF_SLOTS,
    parameter int RXBUF_ROWS_P  = RXBUF_ROWS
) (
    input logic clk,
    input logic rst_n,
    input logic [MAC_DW-1:0] rx_tdata,
    input logic [MAC_KW-1:0] rx_tkeep,
    input logic rx_tlast,
    input logic rx_tuser,
    input logic rx_tvalid,
    output logic rx_tready,
    output logic [MAC_DW-1:0] tx_tdata,
    output logic [MAC_KW-1:0] tx_tkeep,
    output logic tx_tlast,
    output logic tx_tvalid,
    input logic tx_tready,
    output logic [AXI_IDW-1:0] m0_awid,
    output logic [AXI_AW-1:0] m0_awaddr,
    output logic [7:0] m0_awlen,
    output logic [2:0] m0_awsize,
    output logic [1:0] m0_awburst,
    output logic m0_awvalid,
    input logic m0_awready,
    output logic [AXI_DW-1:0] m0_wdata,
    output logic [AXI_SW-1:0] m0_wstrb,
    output logic m0_wlast,
    output logic m0_wvalid,
    input logic m0_wready,
    input logic [AXI_IDW-1:0] m0_bid,
    input logic [1:0] m0_bresp,
    input logic m0_bvalid,
    output logic m0_bready,
    output logic [AXI_IDW-1:0] m0_arid,
    output logic [AXI_AW-1:0] m0_araddr,
    output logic [7:0] m0_arlen,
    output logic [2:0] m0_arsize,
    output logic [1:0] m0_arburst,
    output logic m0_arvalid,
    input logic m0_arready,
    input logic [AXI_IDW-1:0] m0_rid,
    input logic [AXI_DW-1:0] m0_rdata,
    input logic [1:0] m0_rresp,
    input logic m0_rlast,
    input logic m0_rvalid,
    output logic m0_rready,
    output logic [AXI_IDW-1:0] m1_awid,
    output logic [AXI_AW-1:0] m1_awaddr,
    output logic [7:0] m1_awlen,
    output logic [2:0] m1_awsize,
    output logic [1:0] m1_awburst,
    output logic m1_awvalid,
    input logic m1_awready,
    output logic [AXI_DW-1:0] m1_wdata,
    output logic [AXI_SW-1:0] m1_wstrb,
    output logic m1_wlast,
    output logic m1_wvalid,
    input logic m1_wready,
    input logic [AXI_IDW-1:0] m1_bid,
    input logic [1:0] m1_bresp,
    input logic m1_bvalid,
    output logic m1_bready,
    output logic [AXI_IDW-1:0] m1_arid,
    output logic [AXI_AW-1:0] m1_araddr,
    output logic [7:0] m1_arlen,
    output logic [2:0] m1_arsize,
    output logic [1:0] m1_arburst,
    output logic m1_arvalid,
    input logic m1_arready,
    input logic [AXI_IDW-1:0] m1_rid,
    input logic [AXI_DW-1:0] m1_rdata,
    input logic [1:0] m1_rresp,
    input logic m1_rlast,
    input logic m1_rvalid,
    output logic m1_rready,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_AW-1:0] paddr,
    input logic [APB_DW-1:0] pwdata,
    input logic [3:0] pstrb,
    output logic [APB_DW-1:0] prdata,
    output logic pready,
    output logic pslverr,
    output logic irq,
    output logic rate_valid,
    input logic rate_ready,
    output logic [QPN_W-1:0] rate_qpn,
    output logic [PATH_W-1:0] rate_path,
    output logic [1:0] rate_kind
);

  // INTERFACES
  cfg_t cfg;
  logic swept;  // command engine out of its init sweep

  jsl_axis_if mac_rx ();
  jsl_axis_if mac_tx ();
  jsl_axi_if axi[HOST_PORTS] ();
  jsl_axi_wr_if pay_wr[HOST_PORTS] ();
  jsl_axi_wr_if cqe_wr[HOST_PORTS] ();
  jsl_axi_rd_if wqe_rd[HOST_PORTS] ();
  jsl_axi_rd_if pay_rd[HOST_PORTS] ();

  jsl_cmd_if cmd_bus[CMD_UNITS] ();
  jsl_event_if #(.T(qp_err_t)) qp_err[ERR_SOURCES] ();
  jsl_event_if #(.T(cnt_id_t)) cnt[CNT_SOURCES] ();

  jsl_stream_if #(.T(rx_desc_t)) desc ();
  jsl_lookup_if #(
      .REQ_T(rxbuf_req_t),
      .RSP_T(rxbuf_rsp_t)
  ) rxbuf_rd ();
  jsl_event_if #(.T(logic [ROW_W-1:0])) rxbuf_release ();
  jsl_lookup_if #(
      .REQ_T(chk_req_t),
      .RSP_T(chk_rsp_t)
  ) chk ();
  jsl_bcast_if #(.T(verdict_t)) v_place ();
  jsl_bcast_if #(.T(verdict_t)) v_cmpl ();
  jsl_bcast_if #(.T(verdict_t)) v_ack ();
  jsl_bcast_if #(.T(verdict_t)) v_retx ();
  jsl_bcast_if #(.T(verdict_t)) v_path ();
  jsl_bcast_if #(.T(verdict_t)) v_sched ();
  jsl_bcast_if #(.T(verdict_t)) v_csr ();
  jsl_stream_if #(.T(ctx_op_t)) op_probe ();
  jsl_stream_if #(.T(ctx_op_t)) op_retire ();
  jsl_stream_if #(.T(ctx_op_t)) op_job ();
  jsl_stream_if #(.T(ctx_op_t)) op_rq ();
  jsl_stream_if #(.T(chunk_t)) rx_chunk ();
  jsl_event_if #(.T(chunk_t)) rx_chunk_free ();
  jsl_stream_if #(.T(chunk_t)) tx_chunk ();
  jsl_event_if #(.T(chunk_t)) tx_chunk_free ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_want ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) rx_owner ();
  jsl_event_if #(.T(logic [QPN_W-1:0])) tx_owner ();
  logic pool_short;
  jsl_stream_if #(.T(rdjob_t)) rdjob ();
  jsl_stream_if #(.T(bytes_t)) bytes ();
  jsl_event_if #(.T(rdtab_t)) rdtab_wr ();
  jsl_event_if #(.T(logic [CNT_IDX_W-1:0])) rdtab_clr ();
  jsl_stream_if #(.T(msgack_t)) msgack ();
  jsl_stream_if #(.T(msgopen_t)) msgopen ();
  jsl_stream_if #(.T(retire_t)) tx_retire ();
  jsl_stream_if #(.T(retire_t)) sched_retire ();
  jsl_stream_if #(.T(cq_db_t)) cq_db ();
  jsl_event_if #(.T(logic [CQ_W-1:0])) cq_irq ();
  jsl_event_if #(.T(cqe_err_t)) cqe_err[HOST_PORTS] ();

  jsl_stream_if #(.T(sq_db_t)) sq_db ();
  jsl_lookup_if #(
      .REQ_T(path_req_t),
      .RSP_T(path_rsp_t)
  ) path ();
  jsl_stream_if #(.T(tx_pkt_t)) data_pkt ();
  jsl_stream_if #(.T(tx_pkt_t)) ack_pkt ();
  jsl_stream_if #(.T(tx_pkt_t)) probe_pkt ();
  jsl_stream_if #(.T(tx_pkt_t)) ctl_pkt ();
  jsl_lookup_if #(
      .REQ_T(txbuf_req_t),
      .RSP_T(txbuf_rsp_t)
  ) txbuf_rd ();
  jsl_event_if #(.T(logic [SLOT_W-1:0])) txbuf_free ();
  jsl_stream_if #(.T(sent_t)) sent ();
  jsl_event_if #(.T(ackinfo_t)) ackinfo ();
  jsl_stream_if #(.T(rtq_t)) rtq ();
  jsl_stream_if #(.T(loss_t)) loss ();
  jsl_stream_if #(.T(rate_t)) rate ();

  // MAC STREAMS
  assign mac_rx.tdata = rx_tdata;
  assign mac_rx.tkeep = rx_tkeep;
  assign mac_rx.tlast = rx_tlast;
  assign mac_rx.tuser = rx_tuser;
  // The MAC port stays closed until the engine's sweep is done (STATUS[0]).
  assign mac_rx.tvalid = rx_tvalid && swept;

  assign tx_tdata = mac_tx.tdata;
  assign tx_tkeep = mac_tx.tkeep;
  assign tx_tlast = mac_tx.tlast;
  assign mac_tx.tready = tx_tready;

  // RATE HOOK
  assign rate.ready = rate_ready;
  assign rate_qpn = rate.data.qpn;
  assign rate_path = rate.data.path;
  assign rate_kind = rate.data.kind;

  // HOST MANAGER 0
  assign m0_awid = axi[0].awid;
  assign m0_awaddr = axi[0].awaddr;
  assign m0_awlen = axi[0].awlen;
  assign m0_awsize = axi[0].awsize;
  assign m0_awburst = axi[0].awburst;
  assign axi[0].awready = m0_awready;
  assign m0_wdata = axi[0].wdata;
  assign m0_wstrb = axi[0].wstrb;
  assign m0_wlast = axi[0].wlast;
  assign axi[0].wready = m0_wready;
  assign axi[0].bid = m0_bid;
  assign axi[0].bresp = m0_bresp;
  assign axi[0].bvalid = m0_bvalid;
  assign m0_arid = axi[0].arid;
  assign m0_araddr = axi[0].araddr;
  assign m0_arlen = axi[0].arlen;
  assign m0_arsize = axi[0].arsize;
  assign m0_arburst = axi[0].arburst;
  assign axi[0].arready = m0_arready;
  assign axi[0].rid = m0_rid;
  assign axi[0].rdata = m0_rdata;
  assign axi[0].rresp = m0_rresp;
  assign axi[0].rlast = m0_rlast;
  assign axi[0].rvalid = m0_rvalid;

  // HOST MANAGER 1
  assign m1_awid = axi[1].awid;
  assign m1_awaddr = axi[1].awaddr;
  assign m1_awlen = axi[1].awlen;
  assign m1_awsize = axi[1].awsize;
  assign m1_awburst = axi[1].awburst;
  assign axi[1].awready = m1_awready;
  assign m1_wdata = axi[1].wdata;
  assign m1_wstrb = axi[1].wstrb;
  assign m1_wlast = axi[1].wlast;
  assign axi[1].wready = m1_wready;
  assign axi[1].bid = m1_bid;
  assign axi[1].bresp = m1_bresp;
  assign axi[1].bvalid = m1_bvalid;
  assign m1_arid = axi[1].arid;
  assign m1_araddr = axi[1].araddr;
  assign m1_arlen = axi[1].arlen;
  assign m1_arsize = axi[1].arsize;
  assign m1_arburst = axi[1].arburst;
  assign axi[1].arready = m1_arready;
  assign axi[1].rid = m1_rid;
  assign axi[1].rdata = m1_rdata;
  assign axi[1].rresp = m1_rresp;
  assign axi[1].rlast = m1_rlast;
  assign axi[1].rvalid = m1_rvalid;

  // HANDSHAKE OUTPUTS
  // The units clear their valid and ready flops only at the reset edge, so
  // every valid and ready port is also held low by rst_n itself. A transfer
  // in the first reset cycle would otherwise complete at the edge that
  // resets the logic behind it.
  assign rx_tready = rst_n && swept && mac_rx.tready;
  assign tx_tvalid = rst_n && mac_tx.tvalid;
  assign rate_valid = rst_n && rate.valid;
  assign m0_awvalid = rst_n && axi[0].awvalid;
  assign m0_wvalid = rst_n && axi[0].wvalid;
  assign m0_bready = rst_n && axi[0].bready;
  assign m0_arvalid = rst_n && axi[0].arvalid;
  assign m0_rready = rst_n && axi[0].rready;
  assign m1_awvalid = rst_n && axi[1].awvalid;
  assign m1_wvalid = rst_n && axi[1].wvalid;
  assign m1_bready = rst_n && axi[1].bready;
  assign m1_arvalid = rst_n && axi[1].arvalid;
  assign m1_rready = rst_n && axi[1].rready;

  // UNITS
  jsl_rx_parse #(
      .ROWS(RXBUF_ROWS_P)
  ) u_rx_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .mac_rx       (mac_rx),
      .desc         (desc),
      .rxbuf_rd     (rxbuf_rd),
      .rxbuf_release(rxbuf_release),
      .cnt          (cnt[CNTS_PARSE])
  );

  jsl_qp_ctx #(
      .QPS    (QP_NUM_P),
      .BITMAPS(BMP_NUM_P),
      .PEERS  (PEER_NUM_P)
  ) u_qp_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .desc         (desc),
      .cmd          (cmd_bus[CMDU_CTX]),
      .op_probe     (op_probe),
      .op_retire    (op_retire),
      .op_job       (op_job),
      .op_rq        (op_rq),
      .chk          (chk),
      .rx_chunk     (rx_chunk),
      .rx_owner     (rx_owner),
      .rx_chunk_free(rx_chunk_free),
      .rx_want      (rx_want),
      .pool_short   (pool_short),
      .rdjob        (rdjob),
      .v_place      (v_place),
      .v_cmpl       (v_cmpl),
      .v_ack        (v_ack),
      .v_retx       (v_retx),
      .v_path       (v_path),
      .v_sched      (v_sched),
      .v_csr        (v_csr),
      .qp_err       (qp_err[ERRS_CTX])
  );

  jsl_place #(
      .MRS(MR_NUM_P)
  ) u_place (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd_bus[CMDU_PLACE]),
      .chk          (chk),
      .verdict      (v_place),
      .rxbuf_rd     (rxbuf_rd),
      .rxbuf_release(rxbuf_release),
      .wr           (pay_wr),
      .bytes        (bytes),
      .rdtab_wr     (rdtab_wr),
      .rdtab_clr    (rdtab_clr)
  );

  jsl_cmpl #(
      .CNTS(CNT_NUM_P),
      .CQS (CQ_NUM_P),
      .QPS (QP_NUM_P)
  ) u_cmpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd_bus[CMDU_CMPL]),
      .place_done   (cmd_bus[CMDU_PLACE].done),
      .verdict      (v_cmpl),
      .bytes        (bytes),
      .msgack       (msgack),
      .msgopen      (msgopen),
      .op_retire    (op_retire),
      .tx_retire    (tx_retire),
      .rx_chunk     (rx_chunk),
      .rx_chunk_free(rx_chunk_free),
      .tx_chunk     (tx_chunk),
      .tx_chunk_free(tx_chunk_free),
      .rx_want      (rx_want),
      .tx_want      (tx_want),
      .rx_owner     (rx_owner),
      .tx_owner     (tx_owner),
      .pool_short   (pool_short),
      .rdtab_clr    (rdtab_clr),
      .cq_db        (cq_db),
      .cq_irq       (cq_irq),
      .cqe_wr       (cqe_wr),
      .cqe_err      (cqe_err),
      .cnt          (cnt[CNTS_CMPL]),
      .cq_full      (cnt[CNTS_CQ_FULL]),
      .qp_err       (qp_err[ERRS_CMPL])
  );

  jsl_ack_gen #(
      .QPS(QP_NUM_P)
  ) u_ack_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .cmd    (cmd_bus[CMDU_ACK]),
      .verdict(v_ack),
      .probe  (op_probe),
      .ack_pkt(ack_pkt),
      .cnt    (cnt[CNTS_ACK])
  );

  jsl_tx_sched #(
      .QPS   (QP_NUM_P),
      .SLOTS (TXBUF_SLOTS_P),
      .RDJOBS(RDJOB_NUM_P)
  ) u_tx_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd          (cmd_bus[CMDU_SCHED]),
      .sq_db        (sq_db),
      .wqe_rd       (wqe_rd),
      .pay_rd       (pay_rd),
      .path         (path),
      .tx_pkt       (data_pkt),
      .txbuf_rd     (txbuf_rd),
      .txbuf_free   (txbuf_free),
      .sent         (sent),
      .ackinfo      (ackinfo),
      .rtq          (rtq),
      .tx_chunk     (tx_chunk),
      .tx_chunk_free(tx_chunk_free),
      .msgopen      (msgopen),
      .tx_retire    (sched_retire),
      .rdtab_wr     (rdtab_wr),
      .rdjob        (rdjob),
      .verdict      (v_sched),
      .op_job       (op_job),
      .qp_err       (qp_err[ERRS_SCHED]),
      .pool_short   (pool_short),
      .tx_owner     (tx_owner),
      .tx_want      (tx_want)
  );

  jsl_retx #(
      .QPS   (QP_NUM_P),
      .BOARDS(BMP_NUM_P)
  ) u_retx (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .cmd         (cmd_bus[CMDU_RETX]),
      .verdict     (v_retx),
      .sent        (sent),
      .tx_retire   (tx_retire),
      .sched_retire(sched_retire),
      .ackinfo     (ackinfo),
      .rtq         (rtq),
      .msgack      (msgack),
      .loss        (loss),
      .ctl_pkt     (ctl_pkt),
      .cnt         (cnt[CNTS_RETX]),
      .qp_err      (qp_err[ERRS_RETX])
  );

  jsl_path_sel #(
      .QPS(QP_NUM_P)
  ) u_path_sel (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .cmd      (cmd_bus[CMDU_PATH]),
      .path     (path),
      .loss     (loss),
      .verdict  (v_path),
      .probe_pkt(probe_pkt),
      .rate     (rate),
      .cnt      (cnt[CNTS_PATH])
  );

  jsl_tx_build #(
      .PEERS(PEER_NUM_P)
  ) u_tx_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .cmd       (cmd_bus[CMDU_BUILD]),
      .data_pkt  (data_pkt),
      .ack_pkt   (ack_pkt),
      .probe_pkt (probe_pkt),
      .ctl_pkt   (ctl_pkt),
      .txbuf_rd  (txbuf_rd),
      .txbuf_free(txbuf_free),
      .mac_tx    (mac_tx),
      .cnt       (cnt[CNTS_BUILD])
  );

  jsl_csr #(
      .QPS  (QP_NUM_P),
      .MRS  (MR_NUM_P),
      .PEERS(PEER_NUM_P),
      .CQS  (CQ_NUM_P)
  ) u_csr (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .init_done(swept),
      .cfg      (cfg),
      .cmd      (cmd_bus),
      .sq_db    (sq_db),
      .op_rq    (op_rq),
      .cq_db    (cq_db),
      .qp_err   (qp_err),
      .cnt      (cnt),
      .verdict  (v_csr),
      .cq_irq   (cq_irq),
      .cqe_err  (cqe_err)
  );

  for (genvar port = 0; port < HOST_PORTS; port++) begin : g_port
    jsl_axi_port u_axi_port (
        .clk   (clk),
        .rst_n (rst_n),
        .cfg   (cfg),
        .cqe_wr(cqe_wr[port]),
        .pay_wr(pay_wr[port]),
        .wqe_rd(wqe_rd[port]),
        .pay_rd(pay_rd[port]),
        .axi   (axi[port])
    );
  end

endmodule
