rtl/alp_pkg.sv
rtl/alp_link_buf.sv
rtl/alp_inv_net.sv
rtl/alp_shootdown.sv
dv/tb/alp_reset_check.sv
dv/unit/shootdown/tb_shootdown.sv
