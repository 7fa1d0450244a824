-f dv/unit/slice/slice.f
formal/alp_l2_slice_epoch_props.sv
formal/alp_l2_slice_epoch_bind.sv
