-f dv/unit/mem_port/mem_port.f
dv/coverage/alp_cover_mem.sv
