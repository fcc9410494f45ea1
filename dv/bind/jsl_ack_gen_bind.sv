// Checker attachment for the ACK generator.
bind jsl_ack_gen jsl_ack_gen_chk #(
    .QPS(QPS),
    .TCW($clog2(QPS + 5))
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sweeping           (sweeping),
    .verdict_hold       (verdict.hold),
    .verdict_push       (verdict.valid && relevant),
    .verdict_queue_ready(vq_push_ready),
    .ack_valid          (ack_pkt.valid),
    .ack_ready          (ack_pkt.ready),
    .ack_data           (ack_pkt.data),
    .ack_push           (send),
    .ack_push_ready     (out_push_ready),
    .enable             (cfg.enable),
    .discard            (discard),
    .cnt_valid          (cnt.valid),
    .cnt_data           (cnt.data),
    .probe_valid        (probe.valid),
    .probe_ready        (probe.ready),
    .probe_data         (probe.data),
    .timer_count        (tm_count),
    .cmd_valid          (cmd.valid),
    .cmd_ready          (cmd.ready),
    .cmd_done           (cmd.done)
);
