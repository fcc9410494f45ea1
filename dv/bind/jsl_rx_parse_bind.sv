bind jsl_rx_parse jsl_rx_parse_chk #(
    .ROWS(ROWS)
) u_rx_parse_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .decide          (decide),
    .crc_valid       (crc_valid),
    .hdr_valid       (hdr_valid),
    .hdr_push_ready  (hdr_push_ready),
    .hdr_pop_valid   (hdr_pop_valid),
    .order_push      (order_push),
    .order_push_ready(order_push_ready),
    .wr_ptr          (wr_ptr),
    .tail            (tail),
    .tready          (mac_rx.tready),
    .desc_valid      (desc.valid),
    .desc_ready      (desc.ready),
    .desc_data       (desc.data),
    .cnt_valid       (cnt.valid),
    .cnt_data        (cnt.data),
    .rd_req_valid    (rxbuf_rd.req_valid),
    .rd_rsp_valid    (rxbuf_rd.rsp_valid)
);
