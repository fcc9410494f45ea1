bind jsl_top jsl_top_chk u_top_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rx_tready (rx_tready),
    .tx_tvalid (tx_tvalid),
    .m0_awvalid(m0_awvalid),
    .m0_wvalid (m0_wvalid),
    .m0_bready (m0_bready),
    .m0_arvalid(m0_arvalid),
    .m0_rready (m0_rready),
    .m1_awvalid(m1_awvalid),
    .m1_wvalid (m1_wvalid),
    .m1_bready (m1_bready),
    .m1_arvalid(m1_arvalid),
    .m1_rready (m1_rready),
    .pready    (pready),
    .rate_valid(rate_valid)
);
