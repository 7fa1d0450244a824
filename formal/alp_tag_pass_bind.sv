// Tag engine pass-through property binding
bind alp_tag_engine alp_tag_pass_props #(
    .Cfg(Cfg)
) u_tag_pass_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .walk_valid_i(walk_valid_i),
    .walk_i      (walk_i),
    .walk_ready_i(walk_ready_o),
    .fill_valid_i(fill_valid_o),
    .fill_i      (fill_o)
);
