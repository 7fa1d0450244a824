[tasks]
clear
stale

[options]
clear: mode prove
clear: depth 3
stale: mode prove
stale: depth 6
timeout 600

[engines]
clear: smtbmc bitwuzla
stale: smtbmc bitwuzla

[script]
clear: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_tag_pkg.sv alp_tag_arb.sv alp_tag_cache.sv alp_tag_epoch.sv alp_tag_out.sv alp_tag_engine.sv alp_tag_inv_props.sv alp_tag_inv_bind.sv alp_tag_engine_fv.sv --top alp_tag_engine_fv
stale: read_slang -D FORMAL -D ALP_TAG_STALE alp_pkg.sv alp_fv_pkg.sv alp_tag_pkg.sv alp_tag_arb.sv alp_tag_cache.sv alp_tag_epoch.sv alp_tag_out.sv alp_tag_engine.sv alp_tag_stale_props.sv alp_tag_stale_fv_bind.sv alp_tag_engine_fv.sv --top alp_tag_engine_fv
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
alp_fv_pkg.sv
alp_tag_inv_props.sv
alp_tag_inv_bind.sv
alp_tag_stale_props.sv
alp_tag_stale_fv_bind.sv
alp_tag_engine_fv.sv
