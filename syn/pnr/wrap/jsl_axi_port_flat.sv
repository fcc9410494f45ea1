// Host port with its interfaces brought out as plain ports, for layout on its own.
module jsl_axi_port_flat
  import jsl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    // CQE writes
    input logic cqe_wr_aw_valid,
    input axi_req_t cqe_wr_aw,
    output logic cqe_wr_aw_ready,
    input logic cqe_wr_w_valid,
    input axi_w_t cqe_wr_w,
    output logic cqe_wr_w_ready,
    output logic cqe_wr_b_valid,
    output axi_b_t cqe_wr_b,
    // payload writes
    input logic pay_wr_aw_valid,
    input axi_req_t pay_wr_aw,
    output logic pay_wr_aw_ready,
    input logic pay_wr_w_valid,
    input axi_w_t pay_wr_w,
    output logic pay_wr_w_ready,
    output logic pay_wr_b_valid,
    output axi_b_t pay_wr_b,
    // WQE reads
    input logic wqe_rd_ar_valid,
    input axi_req_t wqe_rd_ar,
    output logic wqe_rd_ar_ready,
    output logic wqe_rd_r_valid,
    output axi_r_t wqe_rd_r,
    // payload reads
    input logic pay_rd_ar_valid,
    input axi_req_t pay_rd_ar,
    output logic pay_rd_ar_ready,
    output logic pay_rd_r_valid,
    output axi_r_t pay_rd_r,
    // AXI manager
    output logic [AXI_IDW-1:0] axi_awid,
    output logic [AXI_AW-1:0] axi_awaddr,
    output logic [7:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [AXI_DW-1:0] axi_wdata,
    output logic [AXI_SW-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [AXI_IDW-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready,
    output logic [AXI_IDW-1:0] axi_arid,
    output logic [AXI_AW-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arvalid,
    input logic axi_arready,
    input logic [AXI_IDW-1:0] axi_rid,
    input logic [AXI_DW-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready
);

  jsl_axi_wr_if cqe_wr ();
  jsl_axi_wr_if pay_wr ();
  jsl_axi_rd_if wqe_rd ();
  jsl_axi_rd_if pay_rd ();
  jsl_axi_if axi ();

  assign cqe_wr.aw_valid = cqe_wr_aw_valid;
  assign cqe_wr.aw = cqe_wr_aw;
  assign cqe_wr_aw_ready = cqe_wr.aw_ready;
  assign cqe_wr.w_valid = cqe_wr_w_valid;
  assign cqe_wr.w = cqe_wr_w;
  assign cqe_wr_w_ready = cqe_wr.w_ready;
  assign cqe_wr_b_valid = cqe_wr.b_valid;
  assign cqe_wr_b = cqe_wr.b;
  assign pay_wr.aw_valid = pay_wr_aw_valid;
  assign pay_wr.aw = pay_wr_aw;
  assign pay_wr_aw_ready = pay_wr.aw_ready;
  assign pay_wr.w_valid = pay_wr_w_valid;
  assign pay_wr.w = pay_wr_w;
  assign pay_wr_w_ready = pay_wr.w_ready;
  assign pay_wr_b_valid = pay_wr.b_valid;
  assign pay_wr_b = pay_wr.b;
  assign wqe_rd.ar_valid = wqe_rd_ar_valid;
  assign wqe_rd.ar = wqe_rd_ar;
  assign wqe_rd_ar_ready = wqe_rd.ar_ready;
  assign wqe_rd_r_valid = wqe_rd.r_valid;
  assign wqe_rd_r = wqe_rd.r;
  assign pay_rd.ar_valid = pay_rd_ar_valid;
  assign pay_rd.ar = pay_rd_ar;
  assign pay_rd_ar_ready = pay_rd.ar_ready;
  assign pay_rd_r_valid = pay_rd.r_valid;
  assign pay_rd_r = pay_rd.r;
  assign axi_awid = axi.awid;
  assign axi_awaddr = axi.awaddr;
  assign axi_awlen = axi.awlen;
  assign axi_awsize = axi.awsize;
  assign axi_awburst = axi.awburst;
  assign axi_awvalid = axi.awvalid;
  assign axi.awready = axi_awready;
  assign axi_wdata = axi.wdata;
  assign axi_wstrb = axi.wstrb;
  assign axi_wlast = axi.wlast;
  assign axi_wvalid = axi.wvalid;
  assign axi.wready = axi_wready;
  assign axi.bid = axi_bid;
  assign axi.bresp = axi_bresp;
  assign axi.bvalid = axi_bvalid;
  assign axi_bready = axi.bready;
  assign axi_arid = axi.arid;
  assign axi_araddr = axi.araddr;
  assign axi_arlen = axi.arlen;
  assign axi_arsize = axi.arsize;
  assign axi_arburst = axi.arburst;
  assign axi_arvalid = axi.arvalid;
  assign axi.arready = axi_arready;
  assign axi.rid = axi_rid;
  assign axi.rdata = axi_rdata;
  assign axi.rresp = axi_rresp;
  assign axi.rlast = axi_rlast;
  assign axi.rvalid = axi_rvalid;
  assign axi_rready = axi.rready;

  jsl_axi_port u_axi_port (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .cqe_wr(cqe_wr),
      .pay_wr(pay_wr),
      .wqe_rd(wqe_rd),
      .pay_rd(pay_rd),
      .axi   (axi)
  );

endmodule
