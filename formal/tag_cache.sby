[tasks]
clear

[options]
clear: mode prove
clear: depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_tag_pkg.sv alp_tag_cache.sv alp_tag_cache_props.sv alp_tag_cache_bind.sv alp_tag_cache_fv.sv --top alp_tag_cache_fv
prep -top alp_tag_cache_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_pkg.sv
../rtl/alp_tag_pkg.sv
../rtl/alp_tag_cache.sv
alp_fv_pkg.sv
alp_tag_cache_props.sv
alp_tag_cache_bind.sv
alp_tag_cache_fv.sv
