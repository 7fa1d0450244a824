+incdir+dv/model
rtl/alp_pkg.sv
rtl/alp_tag_pkg.sv
rtl/alp_tag_arb.sv
rtl/alp_tag_epoch.sv
rtl/alp_tag_cache.sv
rtl/alp_tag_out.sv
rtl/alp_tag_engine.sv
dv/tb/alp_reset_check.sv
dv/model/alp_ref_pkg.sv
dv/unit/tag/tag_tb_pkg.sv
dv/unit/tag/tb_tag.sv
