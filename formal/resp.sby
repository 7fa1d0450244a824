[tasks]
safety

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_rr_arb.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front_props.sv alp_resp_inv.sv alp_resp_fv.sv --top alp_resp_fv
prep -top alp_resp_fv
flatten
memory_map
opt -fast
chformal -remove alp_resp_fv/*in_time

[files]
../rtl/alp_pkg.sv
../rtl/alp_l1_pkg.sv
../rtl/alp_l1_rr_arb.sv
../rtl/alp_perm_check.sv
../rtl/alp_resp_check.sv
../rtl/alp_resp.sv
alp_fv_pkg.sv
alp_core_front_props.sv
alp_resp_inv.sv
alp_resp_fv.sv
