-f dv/unit/cmpl/files.f
formal/cmpl/jsl_cmpl_props.sv
formal/cmpl/jsl_cmpl_bind.sv
