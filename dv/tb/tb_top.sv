module tb_top;
  import jsl_pkg::*;
  import jsl_tb_pkg::*;
  import jsl_tb_sizes_pkg::*;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // INTERFACES
  jsl_tb_mac_if mac_a (.clk(clk));
  jsl_tb_mac_if mac_b (.clk(clk));
  jsl_tb_apb_if apb_a (.clk(clk));
  jsl_tb_apb_if apb_b (.clk(clk));
  jsl_tb_axi_if axi_a0 (
      .clk  (clk),
      .rst_n(apb_a.rst_n)
  );
  jsl_tb_axi_if axi_a1 (
      .clk  (clk),
      .rst_n(apb_a.rst_n)
  );
  jsl_tb_axi_if axi_b0 (
      .clk  (clk),
      .rst_n(apb_b.rst_n)
  );
  jsl_tb_axi_if axi_b1 (
      .clk  (clk),
      .rst_n(apb_b.rst_n)
  );

  // INSTANCES
`ifdef JSL_TB_NETLIST
  // The netlist was synthesized at the sizes of jsl_tb_sizes_pkg and takes no parameters.
  jsl_top dut_a (
`else
  jsl_top #(
      .QP_NUM_P(QP_NUM_P),
      .BMP_NUM_P(BMP_NUM_P),
      .MR_NUM_P(MR_NUM_P),
      .CNT_NUM_P(CNT_NUM_P),
      .CQ_NUM_P(CQ_NUM_P),
      .PEER_NUM_P(PEER_NUM_P),
      .RDJOB_NUM_P(RDJOB_NUM_P),
      .TXBUF_SLOTS_P(TXBUF_SLOTS_P),
      .RXBUF_ROWS_P(RXBUF_ROWS_P)
  ) dut_a (
`endif
      .clk(clk),
      .rst_n(apb_a.rst_n),
      .rx_tdata(mac_a.rx_tdata),
      .rx_tkeep(mac_a.rx_tkeep),
      .rx_tlast(mac_a.rx_tlast),
      .rx_tuser(mac_a.rx_tuser),
      .rx_tvalid(mac_a.rx_tvalid),
      .rx_tready(mac_a.rx_tready),
      .tx_tdata(mac_a.tx_tdata),
      .tx_tkeep(mac_a.tx_tkeep),
      .tx_tlast(mac_a.tx_tlast),
      .tx_tvalid(mac_a.tx_tvalid),
      .tx_tready(mac_a.tx_tready),
      .m0_awid(axi_a0.awid),
      .m0_awaddr(axi_a0.awaddr),
      .m0_awlen(axi_a0.awlen),
      .m0_awsize(axi_a0.awsize),
      .m0_awburst(axi_a0.awburst),
      .m0_awvalid(axi_a0.awvalid),
      .m0_awready(axi_a0.awready),
      .m0_wdata(axi_a0.wdata),
      .m0_wstrb(axi_a0.wstrb),
      .m0_wlast(axi_a0.wlast),
      .m0_wvalid(axi_a0.wvalid),
      .m0_wready(axi_a0.wready),
      .m0_bid(axi_a0.bid),
      .m0_bresp(axi_a0.bresp),
      .m0_bvalid(axi_a0.bvalid),
      .m0_bready(axi_a0.bready),
      .m0_arid(axi_a0.arid),
      .m0_araddr(axi_a0.araddr),
      .m0_arlen(axi_a0.arlen),
      .m0_arsize(axi_a0.arsize),
      .m0_arburst(axi_a0.arburst),
      .m0_arvalid(axi_a0.arvalid),
      .m0_arready(axi_a0.arready),
      .m0_rid(axi_a0.rid),
      .m0_rdata(axi_a0.rdata),
      .m0_rresp(axi_a0.rresp),
      .m0_rlast(axi_a0.rlast),
      .m0_rvalid(axi_a0.rvalid),
      .m0_rready(axi_a0.rready),
      .m1_awid(axi_a1.awid),
      .m1_awaddr(axi_a1.awaddr),
      .m1_awlen(axi_a1.awlen),
      .m1_awsize(axi_a1.awsize),
      .m1_awburst(axi_a1.awburst),
      .m1_awvalid(axi_a1.awvalid),
      .m1_awready(axi_a1.awready),
      .m1_wdata(axi_a1.wdata),
      .m1_wstrb(axi_a1.wstrb),
      .m1_wlast(axi_a1.wlast),
      .m1_wvalid(axi_a1.wvalid),
      .m1_wready(axi_a1.wready),
      .m1_bid(axi_a1.bid),
      .m1_bresp(axi_a1.bresp),
      .m1_bvalid(axi_a1.bvalid),
      .m1_bready(axi_a1.bready),
      .m1_arid(axi_a1.arid),
      .m1_araddr(axi_a1.araddr),
      .m1_arlen(axi_a1.arlen),
      .m1_arsize(axi_a1.arsize),
      .m1_arburst(axi_a1.arburst),
      .m1_arvalid(axi_a1.arvalid),
      .m1_arready(axi_a1.arready),
      .m1_rid(axi_a1.rid),
      .m1_rdata(axi_a1.rdata),
      .m1_rresp(axi_a1.rresp),
      .m1_rlast(axi_a1.rlast),
      .m1_rvalid(axi_a1.rvalid),
      .m1_rready(axi_a1.rready),
      .psel(apb_a.psel),
      .penable(apb_a.penable),
      .pwrite(apb_a.pwrite),
      .paddr(apb_a.paddr),
      .pwdata(apb_a.pwdata),
      .pstrb(apb_a.pstrb),
      .prdata(apb_a.prdata),
      .pready(apb_a.pready),
      .pslverr(apb_a.pslverr),
      .irq(apb_a.irq),
      .rate_valid(apb_a.rate_valid),
      .rate_ready(apb_a.rate_ready),
      .rate_qpn(apb_a.rate_qpn),
      .rate_path(apb_a.rate_path),
      .rate_kind(apb_a.rate_kind)
  );

`ifdef JSL_TB_NETLIST
  // The netlist was synthesized at the sizes of jsl_tb_sizes_pkg and takes no parameters.
  jsl_top dut_b (
`else
  jsl_top #(
      .QP_NUM_P(QP_NUM_P),
      .BMP_NUM_P(BMP_NUM_P),
      .MR_NUM_P(MR_NUM_P),
      .CNT_NUM_P(CNT_NUM_P),
      .CQ_NUM_P(CQ_NUM_P),
      .PEER_NUM_P(PEER_NUM_P),
      .RDJOB_NUM_P(RDJOB_NUM_P),
      .TXBUF_SLOTS_P(TXBUF_SLOTS_P),
      .RXBUF_ROWS_P(RXBUF_ROWS_P)
  ) dut_b (
`endif
      .clk(clk),
      .rst_n(apb_b.rst_n),
      .rx_tdata(mac_b.rx_tdata),
      .rx_tkeep(mac_b.rx_tkeep),
      .rx_tlast(mac_b.rx_tlast),
      .rx_tuser(mac_b.rx_tuser),
      .rx_tvalid(mac_b.rx_tvalid),
      .rx_tready(mac_b.rx_tready),
      .tx_tdata(mac_b.tx_tdata),
      .tx_tkeep(mac_b.tx_tkeep),
      .tx_tlast(mac_b.tx_tlast),
      .tx_tvalid(mac_b.tx_tvalid),
      .tx_tready(mac_b.tx_tready),
      .m0_awid(axi_b0.awid),
      .m0_awaddr(axi_b0.awaddr),
      .m0_awlen(axi_b0.awlen),
      .m0_awsize(axi_b0.awsize),
      .m0_awburst(axi_b0.awburst),
      .m0_awvalid(axi_b0.awvalid),
      .m0_awready(axi_b0.awready),
      .m0_wdata(axi_b0.wdata),
      .m0_wstrb(axi_b0.wstrb),
      .m0_wlast(axi_b0.wlast),
      .m0_wvalid(axi_b0.wvalid),
      .m0_wready(axi_b0.wready),
      .m0_bid(axi_b0.bid),
      .m0_bresp(axi_b0.bresp),
      .m0_bvalid(axi_b0.bvalid),
      .m0_bready(axi_b0.bready),
      .m0_arid(axi_b0.arid),
      .m0_araddr(axi_b0.araddr),
      .m0_arlen(axi_b0.arlen),
      .m0_arsize(axi_b0.arsize),
      .m0_arburst(axi_b0.arburst),
      .m0_arvalid(axi_b0.arvalid),
      .m0_arready(axi_b0.arready),
      .m0_rid(axi_b0.rid),
      .m0_rdata(axi_b0.rdata),
      .m0_rresp(axi_b0.rresp),
      .m0_rlast(axi_b0.rlast),
      .m0_rvalid(axi_b0.rvalid),
      .m0_rready(axi_b0.rready),
      .m1_awid(axi_b1.awid),
      .m1_awaddr(axi_b1.awaddr),
      .m1_awlen(axi_b1.awlen),
      .m1_awsize(axi_b1.awsize),
      .m1_awburst(axi_b1.awburst),
      .m1_awvalid(axi_b1.awvalid),
      .m1_awready(axi_b1.awready),
      .m1_wdata(axi_b1.wdata),
      .m1_wstrb(axi_b1.wstrb),
      .m1_wlast(axi_b1.wlast),
      .m1_wvalid(axi_b1.wvalid),
      .m1_wready(axi_b1.wready),
      .m1_bid(axi_b1.bid),
      .m1_bresp(axi_b1.bresp),
      .m1_bvalid(axi_b1.bvalid),
      .m1_bready(axi_b1.bready),
      .m1_arid(axi_b1.arid),
      .m1_araddr(axi_b1.araddr),
      .m1_arlen(axi_b1.arlen),
      .m1_arsize(axi_b1.arsize),
      .m1_arburst(axi_b1.arburst),
      .m1_arvalid(axi_b1.arvalid),
      .m1_arready(axi_b1.arready),
      .m1_rid(axi_b1.rid),
      .m1_rdata(axi_b1.rdata),
      .m1_rresp(axi_b1.rresp),
      .m1_rlast(axi_b1.rlast),
      .m1_rvalid(axi_b1.rvalid),
      .m1_rready(axi_b1.rready),
      .psel(apb_b.psel),
      .penable(apb_b.penable),
      .pwrite(apb_b.pwrite),
      .paddr(apb_b.paddr),
      .pwdata(apb_b.pwdata),
      .pstrb(apb_b.pstrb),
      .prdata(apb_b.prdata),
      .pready(apb_b.pready),
      .pslverr(apb_b.pslverr),
      .irq(apb_b.irq),
      .rate_valid(apb_b.rate_valid),
      .rate_ready(apb_b.rate_ready),
      .rate_qpn(apb_b.rate_qpn),
      .rate_path(apb_b.rate_path),
      .rate_kind(apb_b.rate_kind)
  );

  // CYCLE COUNT
  always @(posedge clk) tb_cycle <= tb_cycle + 1;

`ifndef JSL_TB_NETLIST
  // VERDICT SINK HOLDS
  // cycles in which each sink of each instance held the verdict broadcast, in the order of sink_hold_name
  always @(posedge clk) begin
    logic [6:0] hold[2];
    hold[0] = {dut_a.v_csr.hold, dut_a.v_sched.hold, dut_a.v_path.hold, dut_a.v_retx.hold, dut_a.v_ack.hold,
               dut_a.v_cmpl.hold, dut_a.v_place.hold};
    hold[1] = {dut_b.v_csr.hold, dut_b.v_sched.hold, dut_b.v_path.hold, dut_b.v_retx.hold, dut_b.v_ack.hold,
               dut_b.v_cmpl.hold, dut_b.v_place.hold};
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < 7; k++) begin
        if (hold[s][k] && sink_hold_live) sink_hold[s][k] <= sink_hold[s][k] + 1;
      end
    end
  end
`endif

  // KNOWN CONTROL OUTPUTS
  // With +XCHECK every control output of both instances must be 0 or 1 from the first
  // cycle after reset, and the fields of a channel whenever its valid is high.
  jsl_tb_xcheck #(
      .SIDE("A")
  ) xcheck_a (
      .clk (clk),
      .mac (mac_a),
      .apb (apb_a),
      .axi0(axi_a0),
      .axi1(axi_a1)
  );

  jsl_tb_xcheck #(
      .SIDE("B")
  ) xcheck_b (
      .clk (clk),
      .mac (mac_b),
      .apb (apb_b),
      .axi0(axi_b0),
      .axi1(axi_b1)
  );

  // TEST
  initial begin
    jsl_tb_env env;
    string test_name;
    int unsigned seed;
    bit found;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "write_single";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_top: test %s seed %0d", test_name, seed);

    env = new(seed);
    env.mac_vif[0] = mac_a;
    env.mac_vif[1] = mac_b;
    env.apb_vif[0] = apb_a;
    env.apb_vif[1] = apb_b;
    env.axi_vif[0] = axi_a0;
    env.axi_vif[1] = axi_a1;
    env.axi_vif[2] = axi_b0;
    env.axi_vif[3] = axi_b1;
    jsl_tests_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_fail_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_loss_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_path_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_review_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_load_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_cause_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_cmd_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_port_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_mix_pkg::run_test(env, test_name, found);
    if (!found) jsl_tests_forge_pkg::run_test(env, test_name, found);
    if (!found) tb_fail("tb_top", $sformatf("unknown test %s", test_name));
  end

endmodule
