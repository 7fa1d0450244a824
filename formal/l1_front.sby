[tasks]
glue
merge

[options]
glue: mode prove
glue: depth 3
merge: mode prove
merge: depth 3
timeout 300
merge: timeout 600

[engines]
glue: smtbmc bitwuzla
merge: smtbmc bitwuzla

[script]
read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_rr_arb.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_l1_front_props.sv alp_l1_front_bind.sv alp_l1_front_fv.sv --top alp_l1_front_fv
prep -top alp_l1_front_fv
flatten
memory_map
opt -fast
glue: chformal -remove alp_l1_front_fv/*copy_marked alp_l1_front_fv/*no_covered_install alp_l1_front_fv/*item_wide_enough alp_l1_front_fv/*helper_* alp_l1_front_fv/*waiters_follow_fill alp_l1_front_fv/*stale_fill_answers_none alp_l1_front_fv/*waiters_share_copy

[files]
../rtl/alp_pkg.sv
../rtl/alp_l1_pkg.sv
../rtl/alp_l1_rr_arb.sv
../rtl/alp_l1_plru.sv
../rtl/alp_l1_cam.sv
../rtl/alp_l1_miss.sv
../rtl/alp_l1_tlb.sv
../rtl/alp_l1_epoch.sv
../rtl/alp_perm_check.sv
../rtl/alp_resp_check.sv
../rtl/alp_resp.sv
../rtl/alp_core_front.sv
alp_fv_pkg.sv
alp_l1_front_props.sv
alp_l1_front_bind.sv
alp_l1_front_fv.sv
