bind jsl_retx jsl_retx_props u_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .exp_valid  (exp_valid),
    .exp_ready  (exp_ready),
    .exp_data   (exp_data),
    .rec        (u_win.s2_win),
    .board_data (board_rd_data),
    .resend_push(resend_push),
    .resend_data(resend_data),
    .rtq_valid  (rtq.valid),
    .rtq_ready  (rtq.ready),
    .rtq_data   (rtq.data),
    .loss_ready (loss.ready)
);
