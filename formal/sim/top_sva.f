-f dv/tb/tb.f
formal/alp_core_front_props.sv
formal/alp_core_front_bind.sv
formal/alp_core_front_link_props.sv
formal/alp_core_front_link_bind.sv
formal/alp_walk_sched_props.sv
formal/alp_walk_sched_bind.sv
formal/alp_walk_bound_props.sv
formal/alp_walk_bound_bind.sv
formal/alp_l2_slice_props.sv
formal/alp_l2_slice_bind.sv
