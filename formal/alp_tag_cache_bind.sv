// Tag cache property binding
bind alp_tag_cache alp_tag_cache_props #(
    .Entries(Entries)
) u_tag_cache_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (clear_i),
    .clear_first_i(clear_first_i),
    .clear_last_i (clear_last_i),
    .valid_i      (valid_q)
);
