interface jsl_tb_apb_if (
    input logic clk
);
  import jsl_pkg::*;

  logic              rst_n;  // reset of the instance behind this port

  // APB
  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [APB_AW-1:0] paddr;
  logic [APB_DW-1:0] pwdata;
  logic [       3:0] pstrb;
  logic [APB_DW-1:0] prdata;
  logic              pready;
  logic              pslverr;

  // INTERRUPT AND RATE HOOK
  logic              irq;
  logic              rate_valid;
  logic              rate_ready;
  logic [ QPN_W-1:0] rate_qpn;
  logic [PATH_W-1:0] rate_path;
  logic [       1:0] rate_kind;

endinterface
