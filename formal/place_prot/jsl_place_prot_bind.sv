bind jsl_place_prot jsl_place_prot_props #(
    .MRS(MRS)
) u_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .ready          (ready),
    .mr_we          (mr_we),
    .mr_index       (mr_index),
    .mr_data        (mr_data),
    .req_valid      (chk.req_valid),
    .req            (chk.req),
    .rsp_valid      (chk.rsp_valid),
    .rsp            (chk.rsp),
    .rdtab_wr_valid (rdtab_wr.valid),
    .rdtab_wr_data  (rdtab_wr.data),
    .rdtab_clr_valid(rdtab_clr.valid),
    .rdtab_clr_data (rdtab_clr.data)
);
