-f formal/sim/slice_link_sva.f
formal/alp_l2_miss_props.sv
formal/alp_l2_miss_bind.sv
