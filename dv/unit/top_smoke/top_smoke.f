-f rtl/alp.f
-f rtl/macros.f
dv/unit/top_smoke/tb_top_smoke.sv
