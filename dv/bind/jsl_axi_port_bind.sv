bind jsl_axi_port jsl_axi_port_chk u_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .cqe_wr(cqe_wr),
    .pay_wr(pay_wr),
    .wqe_rd(wqe_rd),
    .pay_rd(pay_rd),
    .axi   (axi)
);
