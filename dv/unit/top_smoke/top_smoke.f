-f rtl/alp.f
-f rtl/macros.f
dv/tb/alp_top_harness.sv
dv/unit/top_smoke/tb_top_smoke.sv
