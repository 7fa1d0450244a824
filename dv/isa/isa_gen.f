-f dv/model/alp_ref.f
dv/isa/isa_gen.sv
