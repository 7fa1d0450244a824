rtl/alp_pkg.sv
rtl/alp_mem_pool.sv
rtl/alp_mem_port.sv
formal/alp_mem_port_props.sv
formal/alp_mem_port_bind.sv
formal/sim/tb_mem_port_refusal.sv
