+incdir+dv/model
+incdir+dv/unit/walk
rtl/alp_pkg.sv
rtl/alp_walk_pkg.sv
rtl/alp_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
rtl/alp_walk_age.sv
rtl/alp_walk_cache.sv
rtl/alp_walk_queue.sv
rtl/alp_walk_step.sv
rtl/alp_walk_sched.sv
rtl/alp_mem_pool.sv
rtl/alp_mem_port.sv
dv/model/alp_ref_pkg.sv
dv/unit/mem_port/alp_mem_tb_pkg.sv
dv/unit/mem_port/alp_axi_sub_model.sv
dv/unit/mem_port/alp_chk_port_model.sv
dv/tb/alp_reset_check.sv
dv/unit/mem_port/alp_mem_harness.sv
dv/unit/walk/alp_walk_tb_pkg.sv
dv/unit/walk/tb_walk.sv
formal/alp_walk_store_props.sv
formal/alp_walk_store_bind.sv
