[tasks]
progress proof
latency proof
progress_inv proof
latency_inv proof
progress_stall stall
latency_stall stall
progress_stall_tag stall
latency_stall_tag stall
progress_slices slices
stall_inv
grant_inv
progress_hold hold
latency_hold hold
progress_hold_stall hold_stall
latency_hold_stall hold_stall
progress_stall_inv stall
latency_stall_inv stall
progress_stall_inv_tag stall
latency_stall_inv_tag stall
reach
cover
cover_stall

[options]
proof: mode prove
proof: depth 3
slices: mode prove
slices: depth 3
slices: timeout 1500
stall: mode prove
stall: depth 3
stall: timeout 1500
reach: mode bmc
reach: depth 16
cover: mode cover
stall_inv: mode prove
stall_inv: depth 12
stall_inv: timeout 1500
grant_inv: mode prove
grant_inv: depth 12
grant_inv: timeout 1500
hold: mode prove
hold: depth 3
hold: timeout 1500
hold_stall: mode prove
hold_stall: depth 3
hold_stall: timeout 3000
cover: depth 26
cover_stall: mode cover
cover_stall: depth 20
cover_stall: timeout 1800
proof: timeout 900
reach: timeout 900
cover: timeout 1800

[engines]
smtbmc bitwuzla

[script]
progress: read_slang -D FORMAL -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0
progress_inv: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0
stall_inv: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=1 -G ReadyStall=2 -G Narrow=0
grant_inv: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_EVERY_CYCLE=1 -D ALP_WALK_GRANT_BOUND=9 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0
progress_hold: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_HOLD=1 -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0 -G ChannelLink=1
latency_hold: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_HOLD=1 -D ALP_WALK_GRANT_BOUND=1 -D ALP_WALK_MEM_LATENCY=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=14 -G ReadyStall=0 -G Narrow=0 -G ChannelLink=1
progress_hold_stall: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_HOLD=1 -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=6 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=1 -G ReadyStall=6 -G MemReadyStall=6 -G Narrow=0 -G ChannelLink=1
latency_hold_stall: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_HOLD=1 -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=6 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=15 -D ALP_WALK_MEM_LATENCY=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=14 -G ReadyStall=6 -G MemReadyStall=6 -G Narrow=0 -G ChannelLink=1
progress_stall_inv: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=6 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=1 -G ReadyStall=6 -G MemReadyStall=6 -G Narrow=0
latency_stall_inv: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=6 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=15 -D ALP_WALK_MEM_LATENCY=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=14 -G ReadyStall=6 -G MemReadyStall=6 -G Narrow=0
progress_stall_inv_tag: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=88 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=179 -D ALP_WALK_SEGMENT_BOUND=2047 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=1 -G ReadyStall=88 -G MemReadyStall=6 -G Narrow=0
latency_stall_inv_tag: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=114 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=231 -D ALP_WALK_SEGMENT_BOUND=2047 -D ALP_WALK_MEM_LATENCY=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=14 -G ReadyStall=114 -G MemReadyStall=6 -G Narrow=0
progress_stall: read_slang -D FORMAL -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=6 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=6 -G MemReadyStall=6 -G Narrow=0
latency_stall: read_slang -D FORMAL -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=6 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=15 -D ALP_WALK_MEM_LATENCY=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=14 -G ReadyStall=6 -G MemReadyStall=6 -G Narrow=0
progress_stall_tag: read_slang -D FORMAL -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=88 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=179 -D ALP_WALK_SEGMENT_BOUND=2047 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=88 -G MemReadyStall=6 -G Narrow=0
latency_stall_tag: read_slang -D FORMAL -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=114 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=231 -D ALP_WALK_SEGMENT_BOUND=2047 -D ALP_WALK_MEM_LATENCY=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=14 -G ReadyStall=114 -G MemReadyStall=6 -G Narrow=0
progress_slices: read_slang -D FORMAL -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0 -G Slices=2
reach: read_slang -D FORMAL -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=0
latency: read_slang -D FORMAL -D ALP_WALK_GRANT_BOUND=1 -D ALP_WALK_MEM_LATENCY=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=14 -G ReadyStall=0 -G Narrow=0
latency_inv: read_slang -D FORMAL -D ALP_WALK_PROOF_INVALIDATIONS=1 -D ALP_WALK_GRANT_BOUND=1 -D ALP_WALK_MEM_LATENCY=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=1 -G MemLatency=14 -G ReadyStall=0 -G Narrow=0
cover: read_slang -D FORMAL -D ALP_WALK_COVER -D ALP_WALK_GRANT_BOUND=1 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=0 -G Narrow=1
cover_stall: read_slang -D FORMAL -D ALP_WALK_COVER -D ALP_WALK_PROOF_STALLS=1 -D ALP_WALK_PROOF_STALL_BUDGETS=1 -D ALP_WALK_RESULT_STALL=6 -D ALP_WALK_MEM_STALL=6 -D ALP_WALK_GRANT_BOUND=15 alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_walk_bound_props.sv alp_walk_bound_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv -G Regime=0 -G Invalidations=0 -G MemLatency=1 -G ReadyStall=6 -G MemReadyStall=6 -G Narrow=1
prep -top alp_walk_sched_fv
flatten
memory_map
opt -fast
progress_inv: chformal -remove alp_walk_sched_fv/*result_in_bound
latency_inv: chformal -remove alp_walk_sched_fv/*result_in_bound
hold: chformal -remove alp_walk_sched_fv/*calm_in_bound
hold_stall: chformal -remove alp_walk_sched_fv/*calm_in_bound
progress_stall_inv: chformal -remove alp_walk_sched_fv/*result_in_bound
latency_stall_inv: chformal -remove alp_walk_sched_fv/*result_in_bound
progress_stall_inv_tag: chformal -remove alp_walk_sched_fv/*result_in_bound
latency_stall_inv_tag: chformal -remove alp_walk_sched_fv/*result_in_bound
stall_inv: chformal -remove alp_walk_sched_fv/*result_in_bound alp_walk_sched_fv/*segment_in_bound alp_walk_sched_fv/*last_answer_in_bound alp_walk_sched_fv/*walk_in_bound alp_walk_sched_fv/*calm_in_bound alp_walk_sched_fv/*refusal_in_bound
cover_stall: chformal -remove alp_walk_sched_fv/*cover_two_stage_result alp_walk_sched_fv/*cover_refused_result alp_walk_sched_fv/*cover_both_walking alp_walk_sched_fv/*cover_grant_wait alp_walk_sched_fv/*cover_slow_segment
grant_inv: chformal -remove alp_walk_sched_fv/*result_in_bound alp_walk_sched_fv/*segment_in_bound alp_walk_sched_fv/*last_answer_in_bound alp_walk_sched_fv/*walk_in_bound alp_walk_sched_fv/*calm_in_bound alp_walk_sched_fv/*refusal_in_bound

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
alp_walk_sched_fv.sv
