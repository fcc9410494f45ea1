-f dv/unit/rx_psn/files.f
formal/rx_psn/jsl_rx_psn_props.sv
formal/rx_psn/jsl_rx_psn_bind.sv
