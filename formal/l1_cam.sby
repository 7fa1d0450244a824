[tasks]
clear

[options]
clear: mode prove
clear: depth 6
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL alp_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_cam_props.sv alp_l1_cam_bind.sv alp_l1_cam_fv.sv --top alp_l1_cam_fv
prep -top alp_l1_cam_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_pkg.sv
../rtl/alp_l1_pkg.sv
../rtl/alp_l1_plru.sv
../rtl/alp_l1_cam.sv
alp_l1_cam_props.sv
alp_l1_cam_bind.sv
alp_l1_cam_fv.sv
