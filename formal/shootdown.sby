[tasks]
channel
order
slice_ack
walk_ack
l1_ack

[options]
channel: mode prove
channel: depth 4
order: mode prove
order: depth 6
slice_ack: mode prove
slice_ack: depth 4
walk_ack: mode prove
walk_ack: depth 4
l1_ack: mode prove
l1_ack: depth 4
timeout 600

[engines]
channel: smtbmc bitwuzla
order: smtbmc bitwuzla
slice_ack: smtbmc bitwuzla
walk_ack: smtbmc bitwuzla
l1_ack: smtbmc bitwuzla

[script]
channel: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_link_buf.sv alp_shootdown.sv alp_inv_net.sv alp_shootdown_props.sv alp_shootdown_hold_props.sv alp_shootdown_order_props.sv alp_shootdown_fv.sv --top alp_shootdown_fv
order: read_slang -D FORMAL -D ALP_SHOOTDOWN_ORDER alp_pkg.sv alp_fv_pkg.sv alp_link_buf.sv alp_shootdown.sv alp_inv_net.sv alp_shootdown_props.sv alp_shootdown_hold_props.sv alp_shootdown_order_props.sv alp_shootdown_fv.sv --top alp_shootdown_fv
slice_ack: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l2_pkg.sv alp_l2_inv.sv alp_shootdown_target_props.sv alp_shootdown_slice_bind.sv alp_shootdown_l2_inv_fv.sv --top alp_shootdown_l2_inv_fv
walk_ack: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_walk_pkg.sv alp_walk_age.sv alp_ram_sp.sv alp_walk_cache.sv alp_walk_queue.sv alp_walk_step.sv alp_walk_sched.sv alp_shootdown_target_props.sv alp_shootdown_walk_bind.sv alp_shootdown_walk_fv_bind.sv alp_walk_sched_fv.sv --top alp_walk_sched_fv
l1_ack: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_epoch.sv alp_shootdown_target_props.sv alp_shootdown_l1_bind.sv alp_shootdown_l1_fv.sv --top alp_shootdown_l1_fv
channel: prep -top alp_shootdown_fv
order: prep -top alp_shootdown_fv
slice_ack: prep -top alp_shootdown_l2_inv_fv
walk_ack: prep -top alp_walk_sched_fv
l1_ack: prep -top alp_shootdown_l1_fv
flatten
memory_map
opt -fast

[files]
../rtl/alp_l1_pkg.sv
../rtl/alp_l1_epoch.sv
alp_shootdown_l1_bind.sv
alp_shootdown_l1_fv.sv
../rtl/alp_l2_pkg.sv
../rtl/alp_l2_inv.sv
../rtl/alp_walk_pkg.sv
../rtl/alp_walk_age.sv
../rtl/alp_ram_sp.sv
../rtl/alp_walk_cache.sv
../rtl/alp_walk_queue.sv
../rtl/alp_walk_step.sv
../rtl/alp_walk_sched.sv
alp_shootdown_target_props.sv
alp_shootdown_slice_bind.sv
alp_shootdown_walk_bind.sv
alp_shootdown_walk_fv_bind.sv
alp_shootdown_l2_inv_fv.sv
alp_walk_sched_fv.sv
../rtl/alp_pkg.sv
../rtl/alp_link_buf.sv
../rtl/alp_shootdown.sv
../rtl/alp_inv_net.sv
alp_fv_pkg.sv
alp_shootdown_props.sv
alp_shootdown_hold_props.sv
alp_shootdown_order_props.sv
alp_shootdown_fv.sv
