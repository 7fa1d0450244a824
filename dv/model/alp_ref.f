+incdir+dv/model
rtl/alp_pkg.sv
dv/model/alp_ref_pkg.sv
