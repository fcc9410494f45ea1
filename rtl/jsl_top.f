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
rtl/common/jsl_reg_slice.sv
rtl/rx_parse/jsl_rx_parse.sv
rtl/qp_ctx/jsl_qp_ctx.sv
rtl/place/jsl_place.sv
rtl/cmpl/jsl_cmpl.sv
rtl/ack_gen/jsl_ack_gen.sv
rtl/tx_sched/jsl_tx_sched.sv
rtl/retx/jsl_retx.sv
rtl/path_sel/jsl_path_sel.sv
rtl/tx_build/jsl_tx_build.sv
rtl/csr/jsl_csr.sv
rtl/axi_port/jsl_axi_port.sv
rtl/top/jsl_top.sv
