// unit qp_ctx
rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_lookup_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_ram_1rw.sv
rtl/qp_ctx/jsl_qp_ctx_pkg.sv
rtl/rx_psn/jsl_rx_psn_free.sv
rtl/rx_psn/jsl_rx_psn.sv
rtl/qp_ctx/jsl_qp_ctx_arb.sv
rtl/qp_ctx/jsl_qp_ctx_cfg.sv
rtl/qp_ctx/jsl_qp_ctx_mod.sv
rtl/qp_ctx/jsl_qp_ctx_flags.sv
rtl/qp_ctx/jsl_qp_ctx_commit.sv
rtl/qp_ctx/jsl_qp_ctx.sv
dv/unit/qp_ctx/tb_qp_ctx.sv
formal/qp_ctx_serial/jsl_qp_ctx_serial_props.sv
formal/qp_ctx_serial/jsl_qp_ctx_serial_bind.sv
