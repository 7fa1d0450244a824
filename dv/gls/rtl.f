-f rtl/alp.f
-f rtl/macros.f
dv/gls/alp_gls_pkg.sv
dv/gls/alp_gls_top.sv
-f dv/gls/tb.f
