-f dv/sys/sys.f
formal/alp_shootdown_props.sv
formal/alp_shootdown_hold_props.sv
formal/alp_shootdown_order_props.sv
formal/alp_shootdown_bind.sv
formal/alp_tag_stale_props.sv
formal/alp_tag_stale_bind.sv
formal/alp_shootdown_target_props.sv
formal/alp_shootdown_slice_bind.sv
formal/alp_shootdown_walk_bind.sv
formal/alp_shootdown_l1_bind.sv
