rtl/alp_pkg.sv
rtl/alp_l2_pkg.sv
rtl/alp_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
rtl/alp_l2_ways.sv
rtl/alp_l2_super.sv
rtl/alp_l2_miss.sv
rtl/alp_l2_inv.sv
rtl/alp_l2_fill.sv
rtl/alp_l2_fill_queue.sv
rtl/alp_l2_slice.sv
+incdir+dv/unit/slice
dv/tb/alp_reset_check.sv
dv/unit/slice/slice_tb_pkg.sv
dv/unit/slice/tb_slice.sv
