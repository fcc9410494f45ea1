-f dv/unit/qp_ctx/files.f
formal/qp_ctx_arb/jsl_qp_ctx_arb_props.sv
formal/qp_ctx_arb/jsl_qp_ctx_arb_bind.sv
