interface jsl_tb_mac_if (
    input logic clk
);
  import jsl_pkg::*;

  // MAC RECEIVE, driven by the testbench
  logic [MAC_DW-1:0] rx_tdata;
  logic [MAC_KW-1:0] rx_tkeep;
  logic              rx_tlast;
  logic              rx_tuser;
  logic              rx_tvalid;
  logic              rx_tready;

  // MAC TRANSMIT, driven by the design
  logic [MAC_DW-1:0] tx_tdata;
  logic [MAC_KW-1:0] tx_tkeep;
  logic              tx_tlast;
  logic              tx_tvalid;
  logic              tx_tready;

endinterface
