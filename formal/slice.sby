[tasks]
safety
merge
bound
whole
reach
dirty
link
park
merge_inv
link_inv
bound_inv
overtake
bound_stall bound_walk2 bound_walk15: bound
link_stall: link
bound_refuse2 bound_refuse15: bound
park_walk2 park_walk15 park_refuse2 park_refuse15: park park_split
retry_walk2 retry_walk15 retry_refuse2 retry_refuse15: retry
stall_reach
bound_tag2 bound_tag15: bound
retry_tag2 retry_tag15: retry
park_tag2 park_tag15: park park_split
link_any link_any_stall link_any_walk2 link_any_walk15 link_any_refuse2 link_any_refuse15: linkany

[options]
safety: mode prove
safety: depth 4
merge: mode prove
merge_inv: mode prove
merge: depth 4
merge_inv: depth 4
bound: mode prove
bound_inv: mode prove
bound: depth 4
bound_inv: depth 4
whole: mode bmc
whole: depth 46
dirty: mode prove
dirty: depth 4
link: mode prove
link_inv: mode prove
--pycode-begin--
if "link" in tags: output("depth %d" % (35 if task == "link_stall" else 17))
--pycode-end--
link_inv: depth 17
park: mode prove
park: depth 9
retry: mode prove
retry: depth 27
overtake: mode cover
overtake: depth 22
reach: mode cover
stall_reach: mode cover
stall_reach: depth 24
reach: depth 20
~link: timeout 900
link: timeout 1500
retry: timeout 2400

# Pop bound of every request link, parked or not
linkany: mode prove
--pycode-begin--
if "linkany" in tags: output("depth %d" % (15 if task == "link_any" else 33))
--pycode-end--
linkany: timeout 2400

[engines]
safety: smtbmc bitwuzla
merge: smtbmc bitwuzla
merge_inv: smtbmc bitwuzla
bound: smtbmc bitwuzla
bound_inv: smtbmc bitwuzla
whole: abc bmc3
dirty: smtbmc bitwuzla
link: smtbmc bitwuzla
link_inv: smtbmc bitwuzla
park: smtbmc bitwuzla
retry: smtbmc bitwuzla
overtake: smtbmc bitwuzla
reach: smtbmc yices
stall_reach: smtbmc yices
linkany: smtbmc yices

[script]
--pycode-begin--
dirty_free = " -G DirtyFree=1 -G RightsFree=1" if task == "dirty" else ""
inv_on = " -G InvOn=1" if "_inv" in task else ""
chain = {"bound_stall": " -G FillStall=6", "stall_reach": " -G FillStall=6",
         "link_stall": " -G FillStall=6",
         "bound_walk2": " -G FillStall=6 -G WalkLatency=2279",
         "bound_walk15": " -G FillStall=6 -G WalkLatency=3813"}.get(task, "")
# Walk refusals, counted as the walk scheduler's refusal bound counts them
walk_side = {"stall": " -G FillStall=6",
             "walk2": " -G FillStall=6 -G WalkLatency=2279",
             "walk15": " -G FillStall=6 -G WalkLatency=3813",
             "refuse2": " -G FillStall=6 -G WalkLatency=2279 -G WalkRefusal=1139",
             "refuse15": " -G FillStall=6 -G WalkLatency=3813 -G WalkRefusal=1906"}
# Walk side of the walk scheduler and the tag engine, whose refusals stall the walk results
walk_side["tag2"] = " -G FillStall=6 -G WalkLatency=89664 -G WalkRefusal=44579"
walk_side["tag15"] = " -G FillStall=6 -G WalkLatency=116288 -G WalkRefusal=57826"
if task.startswith("bound_tag"): chain = walk_side[task.split("_")[1]]
if task.startswith(("park_", "retry_", "bound_refuse")): chain = walk_side[task.split("_")[1]]
if task.startswith("link_any"): chain = " -G LinkAny=1" + walk_side.get(task[9:], "")
output("read_slang -D FORMAL --unroll-limit=100000 alp_pkg.sv alp_fv_pkg.sv alp_l2_pkg.sv alp_ram_sp.sv alp_l2_ways.sv alp_l2_super.sv alp_l2_inv.sv alp_l2_miss.sv alp_l2_fill.sv alp_l2_fill_queue.sv alp_l2_slice.sv alp_l2_slice_props.sv alp_l2_slice_fv.sv --top alp_l2_slice_fv -G FillBound=36" + dirty_free + inv_on + chain)
--pycode-end--
prep -top alp_l2_slice_fv
flatten
memory_map
opt -fast
safety: chformal -remove alp_l2_slice_fv/*store_fill_dirty
merge: chformal -remove alp_l2_slice_fv/*store_fill_dirty
merge_inv: chformal -remove alp_l2_slice_fv/*store_fill_dirty
bound: chformal -remove alp_l2_slice_fv/*store_fill_dirty
bound_inv: chformal -remove alp_l2_slice_fv/*store_fill_dirty
whole: chformal -remove alp_l2_slice_fv/*store_fill_dirty
safety: chformal -remove alp_l2_slice_fv/*in_time
safety: chformal -remove alp_l2_slice_fv/*merge_same*
merge: chformal -remove alp_l2_slice_fv/*in_time
merge_inv: chformal -remove alp_l2_slice_fv/*in_time
bound: chformal -remove alp_l2_slice_fv/*expected
bound_inv: chformal -remove alp_l2_slice_fv/*expected
bound: chformal -remove alp_l2_slice_fv/*merge_same*
bound_inv: chformal -remove alp_l2_slice_fv/*merge_same*
bound: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
bound_inv: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
whole: chformal -remove alp_l2_slice_fv/*expected
whole: chformal -remove alp_l2_slice_fv/*merge_same*
whole: chformal -remove alp_l2_slice_fv/*helper_*
whole: chformal -remove alp_l2_slice_fv/*steps_in_time
whole: chformal -remove alp_l2_slice_fv/*drain_in_time
whole: chformal -remove alp_l2_slice_fv/hold_in_time
whole: chformal -remove alp_l2_slice_fv/*entry_in_time
whole: chformal -remove alp_l2_slice_fv/unparked_fill_in_time
dirty: chformal -remove alp_l2_slice_fv/*in_time
dirty: chformal -remove alp_l2_slice_fv/*merge_same*
safety: chformal -remove alp_l2_slice_fv/*link_pop_in_time
merge: chformal -remove alp_l2_slice_fv/*link_pop_in_time
merge_inv: chformal -remove alp_l2_slice_fv/*link_pop_in_time
bound: chformal -remove alp_l2_slice_fv/*link_pop_in_time
bound_inv: chformal -remove alp_l2_slice_fv/*link_pop_in_time
whole: chformal -remove alp_l2_slice_fv/*link_pop_in_time
dirty: chformal -remove alp_l2_slice_fv/*link_pop_in_time
link: chformal -remove alp_l2_slice_fv/*store_fill_dirty
link_inv: chformal -remove alp_l2_slice_fv/*store_fill_dirty
link: chformal -remove alp_l2_slice_fv/*expected
link_inv: chformal -remove alp_l2_slice_fv/*expected
link: chformal -remove alp_l2_slice_fv/*merge_same*
link_inv: chformal -remove alp_l2_slice_fv/*merge_same*
link: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
link_inv: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
safety: chformal -remove alp_l2_slice_fv/*retry_*
merge: chformal -remove alp_l2_slice_fv/*retry_*
merge_inv: chformal -remove alp_l2_slice_fv/*retry_*
bound: chformal -remove alp_l2_slice_fv/*retry_*
bound_inv: chformal -remove alp_l2_slice_fv/*retry_*
whole: chformal -remove alp_l2_slice_fv/*retry_*
dirty: chformal -remove alp_l2_slice_fv/*retry_*
link: chformal -remove alp_l2_slice_fv/*retry_*
link_inv: chformal -remove alp_l2_slice_fv/*retry_*
safety: chformal -remove alp_l2_slice_fv/park_reserved
merge: chformal -remove alp_l2_slice_fv/park_reserved
merge_inv: chformal -remove alp_l2_slice_fv/park_reserved
bound: chformal -remove alp_l2_slice_fv/park_reserved
bound_inv: chformal -remove alp_l2_slice_fv/park_reserved
whole: chformal -remove alp_l2_slice_fv/park_reserved
dirty: chformal -remove alp_l2_slice_fv/park_reserved
link: chformal -remove alp_l2_slice_fv/park_reserved
link_inv: chformal -remove alp_l2_slice_fv/park_reserved
park: chformal -remove alp_l2_slice_fv/*store_fill_dirty
park: chformal -remove alp_l2_slice_fv/*expected
park: chformal -remove alp_l2_slice_fv/*merge_same*
park: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
park: chformal -remove alp_l2_slice_fv/*link_pop_in_time
park: chformal -remove alp_l2_slice_fv/unparked_*
safety: chformal -remove alp_l2_slice_fv/*order_*
merge: chformal -remove alp_l2_slice_fv/*order_*
merge_inv: chformal -remove alp_l2_slice_fv/*order_*
bound: chformal -remove alp_l2_slice_fv/*order_*
bound_inv: chformal -remove alp_l2_slice_fv/*order_*
whole: chformal -remove alp_l2_slice_fv/*order_*
dirty: chformal -remove alp_l2_slice_fv/*order_*
link: chformal -remove alp_l2_slice_fv/*order_*
link_inv: chformal -remove alp_l2_slice_fv/*order_*
# The link bounds need none of the watched-miss invariants, and without them the base
# cases reach their depth in time
link: chformal -remove alp_l2_slice_fv/*watch*
link_inv: chformal -remove alp_l2_slice_fv/*watch*
link: chformal -remove alp_l2_slice_fv/*together*
link_inv: chformal -remove alp_l2_slice_fv/*together*
link: chformal -remove alp_l2_slice_fv/*store_*
link_inv: chformal -remove alp_l2_slice_fv/*store_*
link: chformal -remove alp_l2_slice_fv/unparked_*
link_inv: chformal -remove alp_l2_slice_fv/unparked_*
link: chformal -remove alp_l2_slice_fv/*helper_entry_walk
link_inv: chformal -remove alp_l2_slice_fv/*helper_entry_walk
link: chformal -remove alp_l2_slice_fv/*helper_entry_result
link_inv: chformal -remove alp_l2_slice_fv/*helper_entry_result
link: chformal -remove alp_l2_slice_fv/*helper_entry_held
link_inv: chformal -remove alp_l2_slice_fv/*helper_entry_held
link: chformal -remove alp_l2_slice_fv/*helper_entry_record*
link_inv: chformal -remove alp_l2_slice_fv/*helper_entry_record*
link: chformal -remove alp_l2_slice_fv/cover_*
link_inv: chformal -remove alp_l2_slice_fv/cover_*
merge_inv: chformal -remove alp_l2_slice_fv/*fresh*
merge_inv: chformal -remove alp_l2_slice_fv/*history_*
# The retry wait is proved on its own, without the watched-miss invariants and to a depth
# past its bound, and the split parked-queue proofs take it as proved
retry: chformal -remove alp_l2_slice_fv/*store_fill_dirty
retry: chformal -remove alp_l2_slice_fv/*expected
retry: chformal -remove alp_l2_slice_fv/*merge_same*
retry: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
retry: chformal -remove alp_l2_slice_fv/*link_pop_in_time
retry: chformal -remove alp_l2_slice_fv/*order_*
retry: chformal -remove alp_l2_slice_fv/*watch*
retry: chformal -remove alp_l2_slice_fv/*together*
retry: chformal -remove alp_l2_slice_fv/*store_*
retry: chformal -remove alp_l2_slice_fv/unparked_*
retry: chformal -remove alp_l2_slice_fv/*helper_entry_walk
retry: chformal -remove alp_l2_slice_fv/*helper_entry_result
retry: chformal -remove alp_l2_slice_fv/*helper_entry_held
retry: chformal -remove alp_l2_slice_fv/*helper_entry_record*
retry: chformal -remove alp_l2_slice_fv/cover_*
park_split: chformal -assert2assume alp_l2_slice_fv/retry_pop_in_time
reach: chformal -remove -assert
overtake: chformal -remove -assert
overtake: chformal -remove -cover alp_l2_slice_fv/cover_walked_fill
overtake: chformal -remove -cover alp_l2_slice_fv/cover_merged_fill
overtake: chformal -remove -cover alp_l2_slice_fv/cover_parked_join
reach: chformal -remove -cover alp_l2_slice_fv/cover_overtaken
stall_reach: chformal -remove -assert
stall_reach: chformal -remove -cover alp_l2_slice_fv/cover_walked_fill
stall_reach: chformal -remove -cover alp_l2_slice_fv/cover_merged_fill
stall_reach: chformal -remove -cover alp_l2_slice_fv/cover_parked_join
stall_reach: chformal -remove -cover alp_l2_slice_fv/cover_overtaken

# The pop bound in every cycle takes the properties that the slice-bound, slice-retry and
# slice-park tasks prove at the same parameters as assumptions. The watched-miss invariants
# and the pop bound without parked misses are left out, as in the link tasks.
linkany: chformal -remove -cover
linkany: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
linkany: chformal -remove alp_l2_slice_fv/*store_*
linkany: chformal -remove alp_l2_slice_fv/*expected
linkany: chformal -remove alp_l2_slice_fv/*merge_same*
linkany: chformal -remove alp_l2_slice_fv/*link_pop_in_time
linkany: chformal -remove alp_l2_slice_fv/*watch*
linkany: chformal -remove alp_l2_slice_fv/*together*
linkany: chformal -remove alp_l2_slice_fv/unparked_*
linkany: chformal -remove alp_l2_slice_fv/*helper_entry_walk
linkany: chformal -remove alp_l2_slice_fv/*helper_entry_result
linkany: chformal -remove alp_l2_slice_fv/*helper_entry_held
linkany: chformal -remove alp_l2_slice_fv/*helper_entry_record*
linkany: chformal -remove alp_l2_slice_fv/*order_helper_self
linkany: chformal -remove alp_l2_slice_fv/*order_helper_ahead
linkany: chformal -remove alp_l2_slice_fv/*order_helper_first
linkany: chformal -remove alp_l2_slice_fv/*order_helper_retries
linkany: chformal -remove alp_l2_slice_fv/*order_helper_stages
linkany: chformal -remove alp_l2_slice_fv/*order_helper_steps
linkany: chformal -remove alp_l2_slice_fv/*order_helper_wait
linkany: chformal -remove alp_l2_slice_fv/*order_not_passed
linkany: chformal -remove alp_l2_slice_fv/*order_fill_in_time
linkany: chformal -assert2assume alp_l2_slice_fv/* alp_l2_slice_fv/gen_link_any.* %d

[files]
../rtl/alp_pkg.sv
alp_fv_pkg.sv
../rtl/alp_l2_pkg.sv
../rtl/alp_ram_sp.sv
../rtl/alp_l2_ways.sv
../rtl/alp_l2_super.sv
../rtl/alp_l2_inv.sv
../rtl/alp_l2_miss.sv
../rtl/alp_l2_fill.sv
../rtl/alp_l2_fill_queue.sv
../rtl/alp_l2_slice.sv
alp_l2_slice_props.sv
alp_l2_slice_fv.sv
