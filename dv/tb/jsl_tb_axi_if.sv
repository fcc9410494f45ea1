interface jsl_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  import jsl_pkg::*;

  // WRITE ADDRESS
  logic [AXI_IDW-1:0] awid;
  logic [ AXI_AW-1:0] awaddr;
  logic [        7:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic               awvalid;
  logic               awready;

  // WRITE DATA
  logic [ AXI_DW-1:0] wdata;
  logic [ AXI_SW-1:0] wstrb;
  logic               wlast;
  logic               wvalid;
  logic               wready;

  // WRITE RESPONSE
  logic [AXI_IDW-1:0] bid;
  logic [        1:0] bresp;
  logic               bvalid;
  logic               bready;

  // READ ADDRESS
  logic [AXI_IDW-1:0] arid;
  logic [ AXI_AW-1:0] araddr;
  logic [        7:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic               arvalid;
  logic               arready;

  // READ DATA
  logic [AXI_IDW-1:0] rid;
  logic [ AXI_DW-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               rready;

  // REQUESTS HOLD UNTIL TAKEN
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst}))
  else $fatal(1, "AW request changed or dropped before awready");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else $fatal(1, "W beat changed or dropped before wready");

  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst}))
  else $fatal(1, "AR request changed or dropped before arready");

endinterface
