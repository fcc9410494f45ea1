-f dv/unit/place/files.f
formal/place_prot/jsl_place_prot_props.sv
formal/place_prot/jsl_place_prot_bind.sv
