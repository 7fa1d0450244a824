rtl/alp_ram_sp.sv
rtl/macros/fakeram7_128x64.sv
dv/tb/alp_reset_check.sv
dv/unit/ram/tb_ram_sp.sv
