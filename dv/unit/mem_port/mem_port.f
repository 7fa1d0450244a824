rtl/alp_pkg.sv
rtl/alp_mem_pool.sv
rtl/alp_mem_port.sv
dv/unit/mem_port/alp_mem_tb_pkg.sv
dv/unit/mem_port/alp_axi_sub_model.sv
dv/unit/mem_port/alp_chk_port_model.sv
dv/tb/alp_reset_check.sv
dv/unit/mem_port/alp_mem_harness.sv
dv/unit/mem_port/tb_mem_port.sv
