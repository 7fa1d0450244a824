// Slice miss entry property binding
`ifdef ALP_L2_MISS_WALK_REFUSAL
`define ALP_L2_MISS_CHECK_TIME 1'b1
`else
`define ALP_L2_MISS_CHECK_TIME 1'b0
`define ALP_L2_MISS_WALK_REFUSAL 0
`endif

bind alp_l2_miss alp_l2_miss_props #(
    .Entries    (Entries),
    .IndexWidth (alp_pkg::SliceMissIdWidth),
    .CheckTime  (`ALP_L2_MISS_CHECK_TIME),
    .WalkRefusal(`ALP_L2_MISS_WALK_REFUSAL)
) u_l2_miss_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .pending_i      (pending_q),
    .load_pending_i (load_pending),
    .pending_index_i(pending_index)
);
