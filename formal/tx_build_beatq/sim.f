-f dv/unit/tx_build/files.f
formal/tx_build_beatq/jsl_tx_build_beatq_props.sv
formal/tx_build_beatq/jsl_tx_build_beatq_bind.sv
