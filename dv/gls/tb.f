+incdir+dv/model
+incdir+dv/tb
+incdir+dv/sys
dv/model/alp_ref_pkg.sv
dv/tb/alp_tb_pkg.sv
dv/tb/alp_toptb_pkg.sv
dv/tb/alp_axi_mem_model.sv
dv/tb/alp_chk_model.sv
dv/sys/alp_sys_pkg.sv
dv/gls/alp_gls_dut.sv
dv/tb/alp_top_harness.sv
dv/sys/tb_sys.sv
