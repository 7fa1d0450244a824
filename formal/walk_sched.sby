[tasks]
safety

[options]
safety: mode bmc
safety: depth 20
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D ALP_WALK_STEP_WAIT_BOUND=14 alp_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_sched_props.sv alp_walk_sched_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv
prep -top alp_walk_sched_fv
flatten
memory_map
opt -fast
chformal -remove alp_walk_sched_fv/*walk_in_time

[files]
../rtl/alp_pkg.sv
../rtl/alp_walk_pkg.sv
../rtl/alp_walk_age.sv
../rtl/alp_walk_cache.sv
../rtl/alp_walk_queue.sv
../rtl/alp_walk_step.sv
../rtl/alp_walk_sched.sv
alp_walk_sched_props.sv
alp_walk_sched_bind.sv
alp_walk_sched_fv.sv
