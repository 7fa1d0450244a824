-f dv/sys/sys.f
formal/alp_l1_epoch_props.sv
formal/alp_l1_epoch_bind.sv
formal/alp_l1_cam_props.sv
formal/alp_l1_cam_bind.sv
formal/alp_l1_front_props.sv
formal/alp_l1_front_bind.sv
formal/alp_walk_cache_props.sv
formal/alp_walk_cache_bind.sv
formal/alp_walk_inv_props.sv
formal/alp_walk_inv_bind.sv
formal/alp_tag_cache_props.sv
formal/alp_tag_cache_bind.sv
formal/alp_tag_inv_props.sv
formal/alp_tag_inv_bind.sv
formal/alp_l2_super_props.sv
formal/alp_l2_super_bind.sv
