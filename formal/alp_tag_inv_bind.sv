// Tag engine invalidation property binding
bind alp_tag_engine alp_tag_inv_props u_tag_inv_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .inv_valid_i        (inv_valid_i),
    .inv_i              (inv_i),
    .inv_ack_i          (inv_ack_o),
    .cache_clear_i      (u_cache.clear_i),
    .cache_clear_first_i(u_cache.clear_first_i),
    .cache_clear_last_i (u_cache.clear_last_i),
    .cache_write_i      (u_cache.write_i)
);
