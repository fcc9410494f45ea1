// Host port: AXI4 manager shared by CQE, payload, WQE and read clients.
module jsl_axi_port
  import jsl_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input cfg_t              cfg,
          jsl_axi_wr_if.port cqe_wr,
          jsl_axi_wr_if.port pay_wr,
          jsl_axi_rd_if.port wqe_rd,
          jsl_axi_rd_if.port pay_rd,
          jsl_axi_if.mgr     axi
);
endmodule
