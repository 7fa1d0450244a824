-f dv/tb/tb.f
formal/alp_walk_store_props.sv
formal/alp_walk_store_bind.sv
