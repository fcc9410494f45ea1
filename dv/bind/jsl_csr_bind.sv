bind jsl_csr jsl_csr_chk #(
    .QPS  (QPS),
    .MRS  (MRS),
    .PEERS(PEERS),
    .CQS  (CQS)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .pslverr     (pslverr),
    .port_valid  (port_valid),
    .port_ready  (port_ready),
    .port_done   (port_done),
    .port_waiting(port_waiting),
    .port_cmd    (port_cmd),
    .cmd_write   (wr && (addr == A_CMD)),
    .cmd_op      (cmd_op_e'(wvalue[3:0])),
    .cmd_index   (wvalue[29:16]),
    .args        (args),
    .busy        (busy),
    .err_count   (err_count)
);
