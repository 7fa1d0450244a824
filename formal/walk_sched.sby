[tasks]
safety
sv39 bound
sv48 bound
sv39x4 bound
sv48x4 bound

[options]
safety: mode bmc
safety: depth 20
safety: timeout 900
bound: mode prove
bound: depth 3
bound: timeout 900

[engines]
safety: smtbmc bitwuzla
bound: smtbmc bitwuzla

[script]
safety: read_slang -D FORMAL -D ALP_WALK_STEP_WAIT_BOUND=10 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_sched_props.sv alp_walk_sched_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv
sv39: read_slang -D FORMAL -D ALP_WALK_HOLD_LINK -D ALP_WALK_PROOF_SINGLE=1 -D ALP_WALK_GRANT_BOUND=0 -D ALP_WALK_CONTEXT_BOUND=56 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_sched_props.sv alp_walk_sched_bind.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=1 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0 -G SingleWalk=1
sv48: read_slang -D FORMAL -D ALP_WALK_HOLD_LINK -D ALP_WALK_PROOF_SINGLE=1 -D ALP_WALK_GRANT_BOUND=0 -D ALP_WALK_CONTEXT_BOUND=64 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_sched_props.sv alp_walk_sched_bind.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=2 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0 -G SingleWalk=1
sv39x4: read_slang -D FORMAL -D ALP_WALK_HOLD_LINK -D ALP_WALK_PROOF_SINGLE=1 -D ALP_WALK_GRANT_BOUND=0 -D ALP_WALK_CONTEXT_BOUND=56 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_sched_props.sv alp_walk_sched_bind.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=3 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0 -G SingleWalk=1
sv48x4: read_slang -D FORMAL -D ALP_WALK_HOLD_LINK -D ALP_WALK_PROOF_SINGLE=1 -D ALP_WALK_GRANT_BOUND=0 -D ALP_WALK_CONTEXT_BOUND=64 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_sched_props.sv alp_walk_sched_bind.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=4 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0 -G SingleWalk=1
prep -top alp_walk_sched_fv
flatten
memory_map
opt -fast
safety: chformal -remove alp_walk_sched_fv/*walk_in_time alp_walk_sched_fv/*context_in_time
bound: chformal -remove alp_walk_sched_fv/*result_for_walk alp_walk_sched_fv/*one_access_per_context alp_walk_sched_fv/*answer_to_waiting_context alp_walk_sched_fv/*alloc_to_idle_context alp_walk_sched_fv/*walk_in_time alp_walk_sched_fv/*step_in_time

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
alp_walk_sched_props.sv
alp_walk_sched_bind.sv
alp_walk_bound_props.sv
alp_walk_bound_bind.sv
alp_walk_sched_fv.sv
