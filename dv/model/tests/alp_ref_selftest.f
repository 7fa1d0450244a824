-f dv/model/alp_ref.f
dv/model/tests/alp_ref_selftest.sv
