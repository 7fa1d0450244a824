rtl/alp_pkg.sv
dv/tb/alp_tb_pkg.sv
dv/tb/alp_axi_mem_model.sv
dv/tb/alp_chk_model.sv
