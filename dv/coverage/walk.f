-f dv/unit/walk/walk.f
dv/coverage/alp_cover_walk.sv
dv/coverage/alp_cover_mem.sv
