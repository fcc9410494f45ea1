rtl/csr/jsl_csr_chk.sv
dv/bind/jsl_csr_bind.sv
rtl/place/jsl_place_chk.sv
dv/bind/jsl_place_bind.sv
rtl/axi_port/jsl_axi_port_chk.sv
dv/bind/jsl_axi_port_bind.sv
rtl/cmpl/jsl_cmpl_chk.sv
dv/bind/jsl_cmpl_bind.sv
rtl/ack_gen/jsl_ack_gen_chk.sv
dv/bind/jsl_ack_gen_bind.sv
rtl/rx_psn/jsl_rx_psn_chk.sv
dv/bind/jsl_rx_psn_bind.sv
rtl/qp_ctx/jsl_qp_ctx_chk.sv
dv/bind/jsl_qp_ctx_bind.sv
rtl/retx/jsl_retx_chk.sv
dv/bind/jsl_retx_bind.sv
rtl/tx_sched/jsl_tx_sched_chk.sv
dv/bind/jsl_tx_sched_bind.sv
rtl/path_sel/jsl_path_sel_chk.sv
dv/bind/jsl_path_sel_bind.sv
rtl/rx_parse/jsl_rx_parse_chk.sv
dv/bind/jsl_rx_parse_bind.sv
rtl/tx_build/jsl_tx_build_chk.sv
dv/bind/jsl_tx_build_bind.sv
rtl/common/jsl_ram_fifo_chk.sv
dv/bind/jsl_ram_fifo_bind.sv
rtl/top/jsl_top_chk.sv
dv/bind/jsl_top_bind.sv
