rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_lookup_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_axi_rd_if.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_ram_1rw.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_ram_fifo.sv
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
rtl/tx_sched/jsl_tx_sched_chk.sv
dv/bind/jsl_tx_sched_bind.sv
dv/unit/tx_sched/tb_tx_sched_pkg.sv
dv/unit/tx_sched/tb_tx_sched_mem.sv
dv/unit/tx_sched/tb_tx_sched.sv
