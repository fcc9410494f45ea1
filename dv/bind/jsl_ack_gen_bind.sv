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
    .hole_timer_count   (ht_count),
    .hole_start         (s1_valid && (s1_ev.is_cmd ? cur.hole_armed : s1_ev.gap_start)),
    .hole_start_qp      (QAW'(s1_ev.qpn)),
    .attr_take          (cmd.valid && cmd.ready && (cmd.cmd.op == jsl_pkg::CMD_QP_ATTR)),
    .attr_qp            (QAW'(cmd.cmd.qpn)),
    .cmd_valid          (cmd.valid),
    .cmd_ready          (cmd.ready),
    .cmd_done           (cmd.done)
);
