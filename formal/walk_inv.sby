[tasks]
closed

[options]
closed: mode prove
closed: depth 3
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_inv_props.sv alp_walk_inv_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv
prep -top alp_walk_sched_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_pkg.sv
../rtl/alp_walk_pkg.sv
../rtl/alp_walk_age.sv
../rtl/alp_ram_sp.sv
../rtl/alp_walk_cache.sv
../rtl/alp_walk_queue.sv
../rtl/alp_walk_step.sv
../rtl/alp_walk_sched.sv
alp_fv_pkg.sv
alp_walk_inv_props.sv
alp_walk_inv_bind.sv
alp_walk_sched_fv.sv
