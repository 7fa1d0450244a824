// Walk cache property binding
bind alp_walk_cache alp_walk_cache_props #(
    .Kind   (Kind),
    .Entries(Entries)
) u_walk_cache_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .inv_start_i    (inv_start_i),
    .inv_i          (inv_i),
    .install_valid_i(install_valid_i),
    .valid_i        (valid_q)
);
