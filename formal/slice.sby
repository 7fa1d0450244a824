[tasks]
safety
merge
bound
whole
reach
dirty
link

[options]
safety: mode prove
safety: depth 4
merge: mode prove
merge: depth 4
bound: mode prove
bound: depth 4
whole: mode bmc
whole: depth 46
dirty: mode prove
dirty: depth 4
link: mode prove
link: depth 17
reach: mode cover
reach: depth 20
timeout 900

[engines]
safety: smtbmc bitwuzla
merge: smtbmc bitwuzla
bound: smtbmc bitwuzla
whole: abc bmc3
dirty: smtbmc bitwuzla
link: smtbmc bitwuzla
reach: smtbmc yices

[script]
--pycode-begin--
dirty_free = " -G DirtyFree=1" if task == "dirty" else ""
output("read_slang -D FORMAL --unroll-limit=100000 alp_pkg.sv alp_fv_pkg.sv alp_l2_pkg.sv alp_ram_sp.sv alp_l2_ways.sv alp_l2_super.sv alp_l2_inv.sv alp_l2_miss.sv alp_l2_fill.sv alp_l2_fill_queue.sv alp_l2_slice.sv alp_l2_slice_props.sv alp_l2_slice_fv.sv --top alp_l2_slice_fv -G FillBound=36" + dirty_free)
--pycode-end--
prep -top alp_l2_slice_fv
flatten
memory_map
opt -fast
safety: chformal -remove alp_l2_slice_fv/*store_fill_dirty
merge: chformal -remove alp_l2_slice_fv/*store_fill_dirty
bound: chformal -remove alp_l2_slice_fv/*store_fill_dirty
whole: chformal -remove alp_l2_slice_fv/*store_fill_dirty
safety: chformal -remove alp_l2_slice_fv/*in_time
safety: chformal -remove alp_l2_slice_fv/*merge_same*
merge: chformal -remove alp_l2_slice_fv/*in_time
bound: chformal -remove alp_l2_slice_fv/*expected
bound: chformal -remove alp_l2_slice_fv/*merge_same*
bound: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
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
bound: chformal -remove alp_l2_slice_fv/*link_pop_in_time
whole: chformal -remove alp_l2_slice_fv/*link_pop_in_time
dirty: chformal -remove alp_l2_slice_fv/*link_pop_in_time
link: chformal -remove alp_l2_slice_fv/*store_fill_dirty
link: chformal -remove alp_l2_slice_fv/*expected
link: chformal -remove alp_l2_slice_fv/*merge_same*
link: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
reach: chformal -remove -assert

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
