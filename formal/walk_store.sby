[tasks]
dirty ready
dirty_inv
dirty_stall
reach ready

[options]
dirty: mode prove
dirty: depth 3
dirty_inv: mode prove
dirty_inv: depth 3
dirty_inv: timeout 1800
dirty_stall: mode prove
dirty_stall: depth 3
dirty_stall: timeout 1800
reach: mode bmc
reach: depth 16
dirty: timeout 900
reach: timeout 1200

[engines]
smtbmc bitwuzla

[script]
ready: read_slang -D FORMAL -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_store_props.sv alp_walk_store_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0
dirty_inv: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_store_props.sv alp_walk_store_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0
dirty_stall: read_slang -D FORMAL -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=6 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_store_props.sv alp_walk_store_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=6 -G MemReadyStall=6 -G Narrow=0
prep -top alp_walk_sched_fv
flatten
memory_map
opt -fast
dirty_inv: chformal -remove alp_walk_sched_fv/*result_in_bound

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
alp_walk_bound_props.sv
alp_walk_bound_bind.sv
alp_walk_store_props.sv
alp_walk_store_bind.sv
alp_walk_sched_fv.sv
