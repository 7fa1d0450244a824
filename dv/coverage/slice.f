-f dv/unit/slice/slice.f
dv/coverage/alp_cover_slice.sv
