// Checker that the control outputs of one instance are known once it leaves reset.
module jsl_tb_xcheck #(
    parameter string SIDE = "A"
) (
    input logic   clk,
    jsl_tb_mac_if mac,
    jsl_tb_apb_if apb,
    jsl_tb_axi_if axi0,
    jsl_tb_axi_if axi1
);

  localparam int REPORT_LIMIT = 10;

  bit              enabled;
  bit              reset_seen;
  longint unsigned checked;  // cycles out of reset that were checked
  longint unsigned failed;  // of those, cycles with an unknown control output
  longint unsigned cycle;

  initial enabled = $test$plusargs("XCHECK");

  // NAMES OF THE UNKNOWN OUTPUTS
  function automatic void add(ref string list, input string name, input bit unknown);
    if (unknown) list = {list, " ", name};
  endfunction

  function automatic string unknowns();
    string list = "";
    add(list, "rx_tready", $isunknown(mac.rx_tready));
    add(list, "tx_tvalid", $isunknown(mac.tx_tvalid));
    add(list, "tx_tlast", mac.tx_tvalid === 1'b1 && $isunknown(mac.tx_tlast));
    add(list, "tx_tkeep", mac.tx_tvalid === 1'b1 && $isunknown(mac.tx_tkeep));
    add(list, "pready", $isunknown(apb.pready));
    add(list, "pslverr", $isunknown(apb.pslverr));
    add(list, "prdata", apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pwrite === 1'b0 && apb.pready === 1'b1 &&
        $isunknown(apb.prdata));
    add(list, "irq", $isunknown(apb.irq));
    add(list, "rate_valid", $isunknown(apb.rate_valid));
    add(list, "rate_qpn/path/kind", apb.rate_valid === 1'b1 && $isunknown({apb.rate_qpn, apb.rate_path, apb.rate_kind}));
    add(list, "m0_awvalid", $isunknown(axi0.awvalid));
    add(list, "m0_aw fields", axi0.awvalid === 1'b1 &&
        $isunknown({axi0.awid, axi0.awaddr, axi0.awlen, axi0.awsize, axi0.awburst}));
    add(list, "m0_wvalid", $isunknown(axi0.wvalid));
    add(list, "m0_wlast/wstrb", axi0.wvalid === 1'b1 && $isunknown({axi0.wlast, axi0.wstrb}));
    add(list, "m0_bready", $isunknown(axi0.bready));
    add(list, "m0_arvalid", $isunknown(axi0.arvalid));
    add(list, "m0_ar fields", axi0.arvalid === 1'b1 &&
        $isunknown({axi0.arid, axi0.araddr, axi0.arlen, axi0.arsize, axi0.arburst}));
    add(list, "m0_rready", $isunknown(axi0.rready));
    add(list, "m1_awvalid", $isunknown(axi1.awvalid));
    add(list, "m1_aw fields", axi1.awvalid === 1'b1 &&
        $isunknown({axi1.awid, axi1.awaddr, axi1.awlen, axi1.awsize, axi1.awburst}));
    add(list, "m1_wvalid", $isunknown(axi1.wvalid));
    add(list, "m1_wlast/wstrb", axi1.wvalid === 1'b1 && $isunknown({axi1.wlast, axi1.wstrb}));
    add(list, "m1_bready", $isunknown(axi1.bready));
    add(list, "m1_arvalid", $isunknown(axi1.arvalid));
    add(list, "m1_ar fields", axi1.arvalid === 1'b1 &&
        $isunknown({axi1.arid, axi1.araddr, axi1.arlen, axi1.arsize, axi1.arburst}));
    add(list, "m1_rready", $isunknown(axi1.rready));
    return list;
  endfunction

  // CHECK
  // Sampled on the falling edge, half a cycle away from every change of the design and the testbench.
  always @(negedge clk) begin
    string list;
    cycle++;
    if (apb.rst_n === 1'b0) reset_seen = 1;
    if (enabled && reset_seen && apb.rst_n === 1'b1) begin
      checked++;
      list = unknowns();
      if (list != "") begin
        failed++;
        if (failed <= REPORT_LIMIT) $error("XCHECK %s: unknown at cycle %0d:%s", SIDE, cycle, list);
      end
    end
  end

  final begin
    if (enabled)
      $display("XCHECK %s: %0d cycles out of reset checked, %0d with an unknown control output", SIDE, checked,
               failed);
  end

endmodule
