// Checker attachment for the queue-pair context pipeline.
bind jsl_qp_ctx jsl_qp_ctx_chk #(
    .AW(QA_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .desc_valid(desc.valid),
    .desc_ready(desc.ready),
    .desc_data(desc.data),
    .op_valid(op_valid),
    .op_ready(op_grant),
    .arb_enable(init_done && !hold_q),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd_done(cmd.done),
    .chk_req_valid(chk.req_valid),
    .chk_rsp_valid(chk.rsp_valid),
    .chunk_valid(rx_chunk.valid),
    .chunk_ready(rx_chunk.ready),
    .rdjob_valid(rdjob.valid),
    .rdjob_ready(rdjob.ready),
    .v_valid({
      v_place.valid,
      v_cmpl.valid,
      v_ack.valid,
      v_retx.valid,
      v_path.valid,
      v_sched.valid,
      v_csr.valid
    }),
    .v_hold({
      v_place.hold, v_cmpl.hold, v_ack.hold, v_retx.hold, v_path.hold, v_sched.hold, v_csr.hold
    }),
    .verdict(v_place.data),
    .qp_err_valid(qp_err.valid),
    .stage1_valid(pipe[1].valid),
    .stage1_addr(pipe[1].qpn[QA_W-1:0]),
    .stage2_valid(pipe[2].valid),
    .stage2_addr(pipe[2].qpn[QA_W-1:0]),
    .table_read(a_pipe.valid),
    .table_write(u_cfg.cfg_we || u_cfg.reorder_we),
    .table_raddr(a_addr),
    .table_waddr(u_cfg.cfg_waddr),
    .peer_write(u_cfg.peer_we)
);
