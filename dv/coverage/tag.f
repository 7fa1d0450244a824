-f dv/unit/tag/tag.f
dv/coverage/alp_cover_tag.sv
