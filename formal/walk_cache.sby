[tasks]
vs_nonleaf
g_nonleaf
g_leaf

[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
vs_nonleaf: read_slang -D FORMAL alp_pkg.sv alp_walk_pkg.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_cache_props.sv alp_walk_cache_bind.sv alp_walk_cache_fv.sv --top alp_walk_cache_fv -G KindIndex=0
g_nonleaf: read_slang -D FORMAL alp_pkg.sv alp_walk_pkg.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_cache_props.sv alp_walk_cache_bind.sv alp_walk_cache_fv.sv --top alp_walk_cache_fv -G KindIndex=1
g_leaf: read_slang -D FORMAL alp_pkg.sv alp_walk_pkg.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_cache_props.sv alp_walk_cache_bind.sv alp_walk_cache_fv.sv --top alp_walk_cache_fv -G KindIndex=2
prep -top alp_walk_cache_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_pkg.sv
../rtl/alp_walk_pkg.sv
../rtl/alp_ram_sp.sv
../rtl/alp_walk_cache.sv
alp_walk_cache_props.sv
alp_walk_cache_bind.sv
alp_walk_cache_fv.sv
