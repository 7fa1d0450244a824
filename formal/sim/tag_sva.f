-f dv/unit/tag/tag.f
formal/alp_tag_stale_props.sv
formal/alp_tag_stale_bind.sv
