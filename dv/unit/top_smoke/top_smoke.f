-f rtl/alp.f
dv/unit/top_smoke/tb_top_smoke.sv
