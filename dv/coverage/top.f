-f dv/tb/tb.f
dv/coverage/alp_cover_front.sv
dv/coverage/alp_cover_slice.sv
dv/coverage/alp_cover_walk.sv
dv/coverage/alp_cover_mem.sv
dv/coverage/alp_cover_shootdown.sv
dv/coverage/alp_cover_tag.sv
dv/coverage/alp_cover_top.sv
