// Tag engine flow invariants binding for proofs
bind alp_tag_engine alp_tag_flow_props #(
    .Cfg(Cfg)
) u_tag_flow_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni)
);
