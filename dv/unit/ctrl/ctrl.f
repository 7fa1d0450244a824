rtl/alp_pkg.sv
rtl/alp_ctrl.sv
dv/tb/alp_reset_check.sv
dv/unit/ctrl/tb_ctrl.sv
dv/unit/ctrl/ctrl_header.c
