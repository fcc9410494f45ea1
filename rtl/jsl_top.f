rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_lookup_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_axi_wr_if.sv
rtl/common/jsl_axi_rd_if.sv
rtl/common/jsl_axi_if.sv
rtl/common/jsl_axis_if.sv
rtl/common/jsl_ram_1rw.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_ram_fifo.sv
rtl/common/jsl_reg_slice.sv
rtl/common/jsl_crc32c.sv
rtl/rx_parse/jsl_rx_parse_pkg.sv
rtl/rx_parse/jsl_rx_parse_hdr.sv
rtl/rx_parse/jsl_rx_parse.sv
rtl/qp_ctx/jsl_qp_ctx_pkg.sv
rtl/rx_psn/jsl_rx_psn_free.sv
rtl/rx_psn/jsl_rx_psn.sv
rtl/qp_ctx/jsl_qp_ctx_arb.sv
rtl/qp_ctx/jsl_qp_ctx_cfg.sv
rtl/qp_ctx/jsl_qp_ctx_mod.sv
rtl/qp_ctx/jsl_qp_ctx_flags.sv
rtl/qp_ctx/jsl_qp_ctx_commit.sv
rtl/qp_ctx/jsl_qp_ctx.sv
rtl/place/jsl_place_pkg.sv
rtl/place/jsl_place_prot.sv
rtl/place/jsl_place_lane.sv
rtl/place/jsl_place.sv
rtl/cmpl/jsl_cmpl_pkg.sv
rtl/cmpl/jsl_cmpl_pool.sv
rtl/cmpl/jsl_cmpl_cnt.sv
rtl/cmpl/jsl_cmpl_open.sv
rtl/cmpl/jsl_cmpl_win.sv
rtl/cmpl/jsl_cmpl_ret.sv
rtl/cmpl/jsl_cmpl.sv
rtl/ack_gen/jsl_ack_gen.sv
rtl/tx_sched/jsl_tx_sched_pkg.sv
rtl/tx_sched/jsl_tx_sched_rdyq.sv
rtl/tx_sched/jsl_tx_sched_qpq.sv
rtl/tx_sched/jsl_tx_sched_chunkq.sv
rtl/tx_sched/jsl_tx_sched_side.sv
rtl/tx_sched/jsl_tx_sched_decide.sv
rtl/tx_sched/jsl_tx_sched_engine.sv
rtl/tx_sched/jsl_tx_sched_fetch.sv
rtl/tx_sched/jsl_tx_sched_jobs.sv
rtl/tx_sched/jsl_tx_sched_txbuf.sv
rtl/tx_sched/jsl_tx_sched_release.sv
rtl/tx_sched/jsl_tx_sched_pkt.sv
rtl/tx_sched/jsl_tx_sched.sv
rtl/retx/jsl_retx_pkg.sv
rtl/retx/jsl_retx_timer.sv
rtl/retx/jsl_retx_pool.sv
rtl/retx/jsl_retx_rtq.sv
rtl/retx/jsl_retx_reach.sv
rtl/retx/jsl_retx_ackq.sv
rtl/retx/jsl_retx_win_stage1.sv
rtl/retx/jsl_retx_win_stage2.sv
rtl/retx/jsl_retx_win.sv
rtl/retx/jsl_retx_sentq.sv
rtl/retx/jsl_retx.sv
rtl/path_sel/jsl_path_sel_probe.sv
rtl/path_sel/jsl_path_sel_rate.sv
rtl/path_sel/jsl_path_sel.sv
rtl/tx_build/jsl_tx_build_pkg.sv
rtl/tx_build/jsl_tx_build_hdr.sv
rtl/tx_build/jsl_tx_build_beatq.sv
rtl/tx_build/jsl_tx_build_asm.sv
rtl/tx_build/jsl_tx_build.sv
rtl/csr/jsl_csr_err.sv
rtl/csr/jsl_csr_cmd.sv
rtl/csr/jsl_csr_db.sv
rtl/csr/jsl_csr_cnt.sv
rtl/csr/jsl_csr.sv
rtl/axi_port/jsl_axi_idpool.sv
rtl/axi_port/jsl_axi_port.sv
rtl/top/jsl_top.sv
