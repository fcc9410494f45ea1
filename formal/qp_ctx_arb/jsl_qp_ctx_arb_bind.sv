bind jsl_qp_ctx_arb jsl_qp_ctx_arb_props #(
    .SOURCES(SOURCES),
    .AW     (AW)
) u_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (enable),
    .desc_valid(desc_valid),
    .desc_addr (desc_addr),
    .op_valid  (op_valid),
    .op_addr   (op_addr),
    .op_free   (op_free),
    .last_valid(last_valid),
    .last_addr (last_addr),
    .desc_grant(desc_grant),
    .op_grant  (op_grant)
);
