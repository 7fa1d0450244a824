[tasks]
clear
receipt
after

[options]
clear: mode prove
clear: depth 4
receipt: mode prove
receipt: depth 4
after: mode prove
after: depth 4
timeout 600

[engines]
clear: smtbmc bitwuzla
receipt: smtbmc bitwuzla
after: smtbmc bitwuzla

[script]
read_slang -D FORMAL --unroll-limit=100000 alp_pkg.sv alp_fv_pkg.sv alp_l2_pkg.sv alp_ram_sp.sv alp_l2_ways.sv alp_l2_super.sv alp_l2_inv.sv alp_l2_miss.sv alp_l2_fill.sv alp_l2_fill_queue.sv alp_l2_slice.sv alp_l2_way_props.sv alp_l2_way_bind.sv alp_l2_way_fv.sv --top alp_l2_way_fv
prep -top alp_l2_way_fv
flatten
memory_map
opt -fast
chformal -remove -assert alp_l2_way_fv/*alp_*
clear: chformal -remove -assert alp_l2_way_fv/*l2_receipt_after_*
clear: chformal -assert2assume alp_l2_way_fv/*l2_receipt_*
receipt: chformal -remove -assert alp_l2_way_fv/*l2_way_* alp_l2_way_fv/*l2_receipt_after_*
after: chformal -remove -assert alp_l2_way_fv/*l2_way_*
after: chformal -assert2assume alp_l2_way_fv/*l2_receipt_* alp_l2_way_fv/*l2_receipt_after_* %d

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
alp_fv_pkg.sv
alp_l2_way_props.sv
alp_l2_way_bind.sv
alp_l2_way_fv.sv
