[tasks]
fill fill_stall: epoch rule
fill_reach: epoch
rights_reach

[options]
rule: mode prove
rule: depth 4
rights_reach: mode cover
fill_reach: mode cover
fill_reach: depth 24
rights_reach: depth 20
timeout 1500

[engines]
rule: smtbmc bitwuzla
rights_reach: smtbmc yices
fill_reach: smtbmc yices

[script]
--pycode-begin--
if "epoch" in tags:
  stall = " -G FillStall=6" if task == "fill_stall" else ""
  output("read_slang -D FORMAL --unroll-limit=100000 alp_pkg.sv alp_fv_pkg.sv alp_l2_pkg.sv alp_ram_sp.sv alp_l2_ways.sv alp_l2_super.sv alp_l2_inv.sv alp_l2_miss.sv alp_l2_fill.sv alp_l2_fill_queue.sv alp_l2_slice.sv alp_l2_slice_props.sv alp_l2_slice_fv.sv alp_l2_slice_epoch_props.sv alp_l2_slice_epoch_fv_bind.sv --top alp_l2_slice_fv -G FillBound=36 -G InvOn=1" + stall)
--pycode-end--
rights_reach: read_slang -D FORMAL --unroll-limit=100000 alp_pkg.sv alp_fv_pkg.sv alp_l2_pkg.sv alp_ram_sp.sv alp_l2_ways.sv alp_l2_super.sv alp_l2_inv.sv alp_l2_miss.sv alp_l2_fill.sv alp_l2_fill_queue.sv alp_l2_slice.sv alp_l2_slice_props.sv alp_l2_slice_fv.sv --top alp_l2_slice_fv -G FillBound=36 -G DirtyFree=1 -G RightsFree=1
prep -top alp_l2_slice_fv
flatten
memory_map
opt -fast
# The fill rule needs the invariants of the bound proof with invalidations on, not the
# checks of the other slice proofs
rule: chformal -remove alp_l2_slice_fv/*store_fill_dirty
rule: chformal -remove alp_l2_slice_fv/*expected
rule: chformal -remove alp_l2_slice_fv/*merge_same*
rule: chformal -remove alp_l2_slice_fv/u_props.fill_in_time
rule: chformal -remove alp_l2_slice_fv/*link_pop_in_time
rule: chformal -remove alp_l2_slice_fv/*retry_*
rule: chformal -remove alp_l2_slice_fv/park_reserved
rule: chformal -remove alp_l2_slice_fv/*order_*
rule: chformal -remove -cover
# Stores of other rights meeting on one walk, under the rules of slice-dirty
fill_reach: chformal -remove -assert
rights_reach: chformal -remove -assert
fill_reach: chformal -remove -cover alp_l2_slice_fv/cover_*
rights_reach: chformal -remove -cover alp_l2_slice_fv/cover_walked_fill
rights_reach: chformal -remove -cover alp_l2_slice_fv/cover_merged_fill
rights_reach: chformal -remove -cover alp_l2_slice_fv/cover_parked_join
rights_reach: chformal -remove -cover alp_l2_slice_fv/cover_overtaken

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
alp_l2_slice_epoch_props.sv
alp_l2_slice_epoch_fv_bind.sv
