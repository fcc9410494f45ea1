bind jsl_place jsl_place_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .cmd      (cmd),
    .chk      (chk),
    .verdict  (verdict),
    .wr       (wr),
    .bytes    (bytes),
    .job_push (job_push),
    .job_ready(job_ready),
    .cmd_wait (cmd_wait),
    .mr_read  (u_prot.mr_re),
    .mr_write (u_prot.table_we),
    .mr_take  (u_prot.mr_we && u_prot.cmd_in_range),
    .mr_store (u_prot.ready && u_prot.table_we),
    .mr_hold  (u_prot.mr_hold)
);
