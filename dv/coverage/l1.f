-f dv/unit/l1/l1.f
dv/coverage/alp_cover_front.sv
