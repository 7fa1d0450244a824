-f dv/tb/tb.f
formal/alp_l2_slice_props.sv
formal/alp_l2_slice_bind.sv
formal/alp_l2_slice_link_props.sv
formal/alp_l2_slice_link_bind.sv
