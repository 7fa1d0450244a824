rtl/alp_pkg.sv
rtl/alp_l1_pkg.sv
rtl/alp_l2_pkg.sv
rtl/alp_walk_pkg.sv
rtl/alp_ram_sp.sv
rtl/alp_link_buf.sv
rtl/alp_l1_plru.sv
rtl/alp_l1_cam.sv
rtl/alp_l1_miss.sv
rtl/alp_l1_tlb.sv
rtl/alp_l1_rr_arb.sv
rtl/alp_l1_epoch.sv
rtl/alp_perm_check.sv
rtl/alp_resp_check.sv
rtl/alp_resp.sv
rtl/alp_core_front.sv
rtl/alp_xbar.sv
rtl/alp_l2_ways.sv
rtl/alp_l2_super.sv
rtl/alp_l2_inv.sv
rtl/alp_l2_miss.sv
rtl/alp_l2_fill.sv
rtl/alp_l2_fill_queue.sv
rtl/alp_l2_slice.sv
rtl/alp_walk_age.sv
rtl/alp_walk_queue.sv
rtl/alp_walk_cache.sv
rtl/alp_walk_step.sv
rtl/alp_walk_sched.sv
rtl/alp_mem_pool.sv
rtl/alp_mem_port.sv
rtl/alp_inv_net.sv
rtl/alp_shootdown.sv
rtl/alp_tag_pkg.sv
rtl/alp_tag_arb.sv
rtl/alp_tag_epoch.sv
rtl/alp_tag_cache.sv
rtl/alp_tag_out.sv
rtl/alp_tag_engine.sv
rtl/alp_ctrl.sv
rtl/alp_top.sv
