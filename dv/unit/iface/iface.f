-f rtl/alp.f
-f rtl/macros.f
dv/tb/alp_top_harness.sv
dv/unit/iface/tb_iface.sv
