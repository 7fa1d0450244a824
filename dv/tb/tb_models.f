-f dv/tb/models.f
dv/tb/tb_models.sv
