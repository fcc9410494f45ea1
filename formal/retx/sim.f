-f dv/unit/retx/files.f
formal/retx/jsl_retx_props.sv
formal/retx/jsl_retx_bind.sv
