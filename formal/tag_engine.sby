[tasks]
clear

[options]
clear: mode prove
clear: depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL alp_pkg.sv alp_tag_pkg.sv alp_tag_arb.sv alp_tag_cache.sv alp_tag_epoch.sv alp_tag_out.sv alp_tag_engine.sv alp_tag_inv_props.sv alp_tag_inv_bind.sv alp_tag_engine_fv.sv --top alp_tag_engine_fv
prep -top alp_tag_engine_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_pkg.sv
../rtl/alp_tag_pkg.sv
../rtl/alp_tag_arb.sv
../rtl/alp_tag_cache.sv
../rtl/alp_tag_epoch.sv
../rtl/alp_tag_out.sv
../rtl/alp_tag_engine.sv
alp_tag_inv_props.sv
alp_tag_inv_bind.sv
alp_tag_engine_fv.sv
