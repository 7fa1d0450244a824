-f dv/sys/sys.f
formal/alp_core_front_props.sv
formal/alp_core_front_bind.sv
formal/alp_core_front_inv_props.sv
formal/alp_core_front_inv_bind.sv
formal/alp_core_front_link_props.sv
formal/alp_core_front_link_bind.sv
