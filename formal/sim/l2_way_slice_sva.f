-f dv/unit/slice/slice.f
formal/alp_l2_way_props.sv
formal/alp_l2_way_bind.sv
