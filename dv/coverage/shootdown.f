-f dv/unit/shootdown/shootdown.f
dv/coverage/alp_cover_shootdown.sv
