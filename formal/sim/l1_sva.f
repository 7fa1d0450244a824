-f dv/unit/l1/l1.f
formal/alp_core_front_props.sv
formal/alp_core_front_bind.sv
