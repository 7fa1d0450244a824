rtl/alp_pkg.sv
-f rtl/macros.f
dv/gls/alp_gls_pkg.sv
-f dv/gls/tb.f
