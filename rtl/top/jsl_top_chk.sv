// Assertions on the valid and ready ports of the top during reset.
module jsl_top_chk (
    input logic clk,
    input logic rst_n,
    input logic rx_tready,
    input logic tx_tvalid,
    input logic m0_awvalid,
    input logic m0_wvalid,
    input logic m0_bready,
    input logic m0_arvalid,
    input logic m0_rready,
    input logic m1_awvalid,
    input logic m1_wvalid,
    input logic m1_bready,
    input logic m1_arvalid,
    input logic m1_rready,
    input logic pready,
    input logic rate_valid
);

  // LOW IN EVERY RESET CYCLE
  a_rx_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !rx_tready);
  a_tx_tvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !tx_tvalid);
  a_m0_awvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m0_awvalid);
  a_m0_wvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m0_wvalid);
  a_m0_bready_reset :
  assert property (@(posedge clk) !rst_n |-> !m0_bready);
  a_m0_arvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m0_arvalid);
  a_m0_rready_reset :
  assert property (@(posedge clk) !rst_n |-> !m0_rready);
  a_m1_awvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m1_awvalid);
  a_m1_wvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m1_wvalid);
  a_m1_bready_reset :
  assert property (@(posedge clk) !rst_n |-> !m1_bready);
  a_m1_arvalid_reset :
  assert property (@(posedge clk) !rst_n |-> !m1_arvalid);
  a_m1_rready_reset :
  assert property (@(posedge clk) !rst_n |-> !m1_rready);
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);
  a_rate_valid_reset :
  assert property (@(posedge clk) !rst_n |-> !rate_valid);

endmodule
