[tasks]
receipt

[options]
receipt: mode prove
receipt: depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_epoch.sv alp_l1_epoch_props.sv alp_l1_epoch_fv.sv --top alp_l1_epoch_fv
prep -top alp_l1_epoch_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_pkg.sv
../rtl/alp_l1_pkg.sv
../rtl/alp_l1_epoch.sv
alp_fv_pkg.sv
alp_l1_epoch_props.sv
alp_l1_epoch_fv.sv
