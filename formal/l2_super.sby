[tasks]
clear

[options]
clear: mode prove
clear: depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l2_pkg.sv alp_l2_super.sv alp_l2_super_props.sv alp_l2_super_bind.sv alp_l2_super_fv.sv --top alp_l2_super_fv
prep -top alp_l2_super_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_pkg.sv
../rtl/alp_l2_pkg.sv
../rtl/alp_l2_super.sv
alp_fv_pkg.sv
alp_l2_super_props.sv
alp_l2_super_bind.sv
alp_l2_super_fv.sv
