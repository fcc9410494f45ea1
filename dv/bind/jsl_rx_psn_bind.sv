// Checker attachment for the receive PSN tracker.
bind jsl_rx_psn jsl_rx_psn_chk #(
    .WINDOW (WINDOW),
    .BITMAPS(BITMAPS)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sweeping   (sweeping),
    .m2_valid   (m2_valid),
    .commit     (commit),
    .release_bmp(m2_valid && res_release),
    .res_new    (res_new),
    .res_dup    (res_dup),
    .m2_cum     (m2_cum),
    .res_cum    (res_cum),
    .m2_at_cum  (m2_at_cum),
    .alloc      (commit && alloc),
    .alloc_index(free_index),
    .free_valid (free_valid),
    .push_valid (push_valid),
    .push_index (push_index),
    .free_count (free_count)
);
