-f dv/sys/sys.f
formal/alp_l2_way_props.sv
formal/alp_l2_way_bind.sv
