bind jsl_path_sel jsl_path_sel_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .path_req_valid(path.req_valid),
    .path_rsp_valid(path.rsp_valid),
    .probe_valid   (probe_pkt.valid),
    .probe_ready   (probe_pkt.ready),
    .probe_data    (probe_pkt.data),
    .rate_valid    (rate.valid),
    .rate_ready    (rate.ready),
    .rate_data     (rate.data),
    .cmd_valid     (cmd.valid),
    .cmd_ready     (cmd.ready),
    .cmd_done      (cmd.done)
);
