-f dv/sys/sys.f
formal/alp_core_front_inv_props.sv
formal/alp_core_front_inv_bind.sv
