-f dv/unit/tag/tag.f
formal/alp_tag_time_props.sv
formal/alp_tag_time_bind.sv
formal/alp_tag_pass_props.sv
formal/alp_tag_pass_bind.sv
