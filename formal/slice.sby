[tasks]
safety
merge
bound
reach

[options]
safety: mode prove
safety: depth 4
merge: mode prove
merge: depth 4
bound: mode bmc
bound: depth 46
reach: mode cover
reach: depth 24
timeout 900

[engines]
safety: smtbmc bitwuzla
merge: smtbmc bitwuzla
bound: abc bmc3
reach: smtbmc yices

[script]
read_slang -D FORMAL --unroll-limit=100000 alp_pkg.sv alp_l2_pkg.sv alp_ram_sp.sv alp_l2_ways.sv alp_l2_super.sv alp_l2_inv.sv alp_l2_miss.sv alp_l2_fill.sv alp_l2_fill_queue.sv alp_l2_slice.sv alp_l2_slice_props.sv alp_l2_slice_fv.sv --top alp_l2_slice_fv -G FillBound=36
prep -top alp_l2_slice_fv
flatten
memory_map
opt -fast
safety: chformal -remove alp_l2_slice_fv/*in_time
safety: chformal -remove alp_l2_slice_fv/*merge_same*
merge: chformal -remove alp_l2_slice_fv/*in_time
bound: chformal -remove alp_l2_slice_fv/*expected
reach: chformal -remove -assert

[files]
../rtl/alp_pkg.sv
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
