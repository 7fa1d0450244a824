-f dv/unit/walk/walk.f
formal/alp_walk_sched_props.sv
formal/alp_walk_sched_bind.sv
formal/alp_walk_bound_props.sv
formal/alp_walk_bound_bind.sv
