-f dv/unit/walk/walk.f
formal/alp_walk_store_props.sv
formal/alp_walk_store_bind.sv
