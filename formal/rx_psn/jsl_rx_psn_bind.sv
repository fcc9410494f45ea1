bind jsl_rx_psn jsl_rx_psn_props #(
    .WINDOW(WINDOW)
) u_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .m2_valid   (m2_valid),
    .m2_at_cum  (m2_at_cum),
    .m2_psn     (m2_psn),
    .m2_cum     (m2_cum),
    .m2_bitmap  (m2_bitmap),
    .res_new    (res_new),
    .res_cum    (res_cum),
    .commit     (commit),
    .res_release(res_release),
    .wb_write   (wb_write),
    .wb_bitmap  (wb_bitmap)
);
