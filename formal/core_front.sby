[tasks]
bound
wide
matched
reach
bound_inv
matched_inv
reach_inv
link
link_inv
figures
matched_walk2 long
matched_walk15 long
link_walk2 long
link_walk15 long
hold_s1 hold
hold_s2 hold
hold_s4 hold
hold_s1_w16 hold long
hold_s4_w16 hold long
hold_inv_s1 hold
hold_inv_s4 hold
hold_inv_s1_w16 hold long
hold_inv_s4_w16 hold long
hold_reach hold
matched_inv_w16 long
matched_refuse2 long
matched_refuse15 long
matched_park_refuse2 long
matched_park_refuse15 long
link_refuse2 long
link_refuse15 long
link_park_refuse2 long
link_park_refuse15 long
matched_inv_park_refuse15 long
link_inv_park_refuse15 long
matched_tag2 long
matched_tag15 long
matched_park_tag2 long
matched_park_tag15 long
link_tag2 long
link_tag15 long
link_park_tag2 long
link_park_tag15 long
matched_any
link_any

[options]
bound: mode prove
bound: depth 2
wide: mode prove
wide: depth 3
matched: mode prove
matched: depth 2
reach: mode cover
reach: depth 14
~long: timeout 600
long: timeout 1500
bound_inv: mode prove
bound_inv: depth 2
matched_inv: mode prove
matched_inv: depth 2
reach_inv: mode cover
reach_inv: depth 12
link: mode prove
link: depth 2
link_inv: mode prove
link_inv: depth 2
figures: mode prove
figures: depth 2
matched_walk2: mode prove
matched_walk2: depth 2
matched_walk15: mode prove
matched_walk15: depth 2
link_walk2: mode prove
link_walk2: depth 2
link_walk15: mode prove
link_walk15: depth 2
hold_s1: mode prove
hold_s1: depth 2
hold_s2: mode prove
hold_s2: depth 2
hold_s4: mode prove
hold_s4: depth 2
hold_s1_w16: mode prove
hold_s1_w16: depth 2
hold_s4_w16: mode prove
hold_s4_w16: depth 2
hold_inv_s1: mode prove
hold_inv_s1: depth 2
hold_inv_s4: mode prove
hold_inv_s4: depth 2
hold_inv_s1_w16: mode prove
hold_inv_s1_w16: depth 2
hold_inv_s4_w16: mode prove
hold_inv_s4_w16: depth 2
hold_reach: mode cover
hold_reach: depth 16
matched_inv_w16: mode prove
matched_inv_w16: depth 3
matched_refuse2: mode prove
matched_refuse2: depth 2
matched_refuse15: mode prove
matched_refuse15: depth 2
matched_park_refuse2: mode prove
matched_park_refuse2: depth 2
matched_park_refuse15: mode prove
matched_park_refuse15: depth 2
link_refuse2: mode prove
link_refuse2: depth 2
link_refuse15: mode prove
link_refuse15: depth 2
link_park_refuse2: mode prove
link_park_refuse2: depth 2
link_park_refuse15: mode prove
link_park_refuse15: depth 2
matched_inv_park_refuse15: mode prove
matched_inv_park_refuse15: depth 2
link_inv_park_refuse15: mode prove
link_inv_park_refuse15: depth 2
matched_tag2: mode prove
matched_tag2: depth 2
matched_tag15: mode prove
matched_tag15: depth 2
matched_park_tag2: mode prove
matched_park_tag2: depth 2
matched_park_tag15: mode prove
matched_park_tag15: depth 2
link_tag2: mode prove
link_tag2: depth 2
link_tag15: mode prove
link_tag15: depth 2
link_park_tag2: mode prove
link_park_tag2: depth 2
link_park_tag15: mode prove
link_park_tag15: depth 2
matched_any: mode prove
matched_any: depth 2
link_any: mode prove
link_any: depth 2

[engines]
bound: smtbmc bitwuzla
wide: smtbmc bitwuzla
matched: smtbmc bitwuzla
reach: smtbmc yices
bound_inv: smtbmc bitwuzla
matched_inv: smtbmc bitwuzla
reach_inv: smtbmc yices
link: smtbmc bitwuzla
link_inv: smtbmc bitwuzla
figures: smtbmc bitwuzla
matched_walk2: smtbmc bitwuzla
matched_walk15: smtbmc bitwuzla
link_walk2: smtbmc bitwuzla
link_walk15: smtbmc bitwuzla
hold_s1: smtbmc bitwuzla
hold_s2: smtbmc bitwuzla
hold_s4: smtbmc bitwuzla
hold_s1_w16: smtbmc bitwuzla
hold_s4_w16: smtbmc bitwuzla
hold_inv_s1: smtbmc bitwuzla
hold_inv_s4: smtbmc bitwuzla
hold_inv_s1_w16: smtbmc bitwuzla
hold_inv_s4_w16: smtbmc bitwuzla
hold_reach: smtbmc yices
matched_inv_w16: smtbmc bitwuzla
matched_refuse2: smtbmc bitwuzla
matched_refuse15: smtbmc bitwuzla
matched_park_refuse2: smtbmc bitwuzla
matched_park_refuse15: smtbmc bitwuzla
link_refuse2: smtbmc bitwuzla
link_refuse15: smtbmc bitwuzla
link_park_refuse2: smtbmc bitwuzla
link_park_refuse15: smtbmc bitwuzla
matched_inv_park_refuse15: smtbmc bitwuzla
link_inv_park_refuse15: smtbmc bitwuzla
matched_tag2: smtbmc bitwuzla
matched_tag15: smtbmc bitwuzla
matched_park_tag2: smtbmc bitwuzla
matched_park_tag15: smtbmc bitwuzla
link_tag2: smtbmc bitwuzla
link_tag15: smtbmc bitwuzla
link_park_tag2: smtbmc bitwuzla
link_park_tag15: smtbmc bitwuzla
matched_any: smtbmc bitwuzla
link_any: smtbmc bitwuzla

[script]
bound: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv
matched: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=44 -G LinkBound=16
reach: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G LinkBound=4
wide: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G WaitEntries=8
bound_inv: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G Invalidations=1
matched_inv: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G Invalidations=1 -G FillLatency=84 -G LinkBound=16
reach_inv: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G Invalidations=1 -G LinkBound=4
link: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1
link_inv: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G Invalidations=1
figures: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FreeLinkBound=1 -G FreeFillLatency=1
matched_walk2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=2363 -G LinkBound=34
matched_walk15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=3897 -G LinkBound=34
link_walk2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=2363 -G LinkBound=34
link_walk15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=3897 -G LinkBound=34
hold_s1: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=1
hold_s2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=2
hold_s4: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=4
hold_s1_w16: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=1 -G WaitEntries=16
hold_s4_w16: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=4 -G WaitEntries=16
hold_inv_s1: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=1 -G Invalidations=1
hold_inv_s4: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=4 -G Invalidations=1
hold_inv_s1_w16: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=1 -G WaitEntries=16 -G Invalidations=1
hold_inv_s4_w16: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=4 -G WaitEntries=16 -G Invalidations=1
hold_reach: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_resp_inv.sv alp_core_front_hold_fv.sv --top alp_core_front_hold_fv -G Slices=2 -G WaitEntries=8
matched_inv_w16: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G WaitEntries=16 -G Invalidations=1 -G FillLatency=84 -G LinkBound=16
matched_refuse2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=4641 -G LinkBound=34
matched_refuse15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=7709 -G LinkBound=34
matched_park_refuse2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=41932 -G LinkBound=34
matched_park_refuse15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=69544 -G LinkBound=34
link_refuse2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=4641 -G LinkBound=34
link_refuse15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=7709 -G LinkBound=34
link_park_refuse2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=41932 -G LinkBound=34
link_park_refuse15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=69544 -G LinkBound=34
matched_inv_park_refuse15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G Invalidations=1 -G FillLatency=69544 -G LinkBound=34
link_inv_park_refuse15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G Invalidations=1 -G FillLatency=69544 -G LinkBound=34
matched_tag2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=178906 -G LinkBound=34
matched_tag15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=232024 -G LinkBound=34
matched_park_tag2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=1610317 -G LinkBound=34
matched_park_tag15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=2088379 -G LinkBound=34
link_tag2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=178906 -G LinkBound=34
link_tag15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=232024 -G LinkBound=34
link_park_tag2: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=1610317 -G LinkBound=34
link_park_tag15: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=2088379 -G LinkBound=34
matched_any: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLatency=463 -G LinkBound=135
link_any: read_slang -D FORMAL alp_pkg.sv alp_fv_pkg.sv alp_l1_pkg.sv alp_l1_plru.sv alp_l1_cam.sv alp_l1_miss.sv alp_l1_tlb.sv alp_l1_rr_arb.sv alp_l1_epoch.sv alp_perm_check.sv alp_resp_check.sv alp_resp.sv alp_core_front.sv alp_core_front_props.sv alp_core_front_inv_props.sv alp_resp_inv.sv alp_core_front_fv.sv --top alp_core_front_fv -G FillLink=1 -G FillLatency=463 -G LinkBound=135
~hold: prep -top alp_core_front_fv
hold: prep -top alp_core_front_hold_fv
flatten
memory_map
opt -fast
reach: chformal -remove -assert
bound_inv: chformal -remove alp_core_front_fv/*rsp_in_time
matched_inv: chformal -remove alp_core_front_fv/*rsp_in_time
reach_inv: chformal -remove -assert
link_inv: chformal -remove alp_core_front_fv/*rsp_in_time
matched_inv_w16: chformal -remove alp_core_front_fv/*rsp_in_time
hold_reach: chformal -remove -assert
matched_inv_park_refuse15: chformal -remove alp_core_front_fv/*rsp_in_time
link_inv_park_refuse15: chformal -remove alp_core_front_fv/*rsp_in_time

[files]
../rtl/alp_pkg.sv
../rtl/alp_l1_pkg.sv
../rtl/alp_l1_plru.sv
../rtl/alp_l1_cam.sv
../rtl/alp_l1_miss.sv
../rtl/alp_l1_tlb.sv
../rtl/alp_l1_rr_arb.sv
../rtl/alp_l1_epoch.sv
../rtl/alp_perm_check.sv
../rtl/alp_resp_check.sv
../rtl/alp_resp.sv
../rtl/alp_core_front.sv
alp_fv_pkg.sv
alp_core_front_props.sv
alp_core_front_inv_props.sv
alp_resp_inv.sv
alp_core_front_fv.sv
alp_core_front_hold_fv.sv
