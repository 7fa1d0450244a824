rtl/alp_pkg.sv
rtl/alp_l1_pkg.sv
rtl/alp_l1_rr_arb.sv
rtl/alp_l1_plru.sv
rtl/alp_l1_cam.sv
rtl/alp_l1_miss.sv
rtl/alp_l1_tlb.sv
rtl/alp_l1_epoch.sv
rtl/alp_perm_check.sv
rtl/alp_resp_check.sv
rtl/alp_resp.sv
rtl/alp_core_front.sv
+incdir+dv/unit/l1
dv/tb/alp_reset_check.sv
dv/unit/l1/l1_tb_pkg.sv
dv/unit/l1/tb_l1.sv
