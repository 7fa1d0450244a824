// L2 slice fill-link property binding
`ifndef ALP_SLICE_FILL_STALL
`define ALP_SLICE_FILL_STALL 65535
`endif
`ifndef ALP_SLICE_WALK_LATENCY
`define ALP_SLICE_WALK_LATENCY 65535
`endif
`ifndef ALP_SLICE_WALK_REFUSAL
`define ALP_SLICE_WALK_REFUSAL 65535
`endif
`ifndef ALP_SLICE_LINK_ANY_BOUND
`define ALP_SLICE_LINK_ANY_BOUND 65535
`endif
`ifndef ALP_SLICE_UNPARKED_BOUND
`define ALP_SLICE_UNPARKED_BOUND 65535
`endif

bind alp_l2_slice alp_l2_slice_link_props #(
    .Cfg          (Cfg),
    .FillStall    (`ALP_SLICE_FILL_STALL),
    .WalkLatency  (`ALP_SLICE_WALK_LATENCY),
    .WalkRefusal  (`ALP_SLICE_WALK_REFUSAL),
    .UnparkedBound(`ALP_SLICE_UNPARKED_BOUND),
    .LinkAnyBound (`ALP_SLICE_LINK_ANY_BOUND)
) u_l2_slice_link_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid_i),
    .req_i         (req_i),
    .req_pop_i     (req_pop_o),
    .fill_valid_i  (fill_valid_o),
    .fill_i        (fill_o),
    .fill_ready_i  (fill_ready_i),
    .walk_valid_i  (walk_valid_o),
    .walk_i        (walk_o),
    .walk_ready_i  (walk_ready_i),
    .result_valid_i(wfill_valid_i),
    .result_i      (wfill_i),
    .park_i        (u_miss.park),
    .parked_i      (park_count != '0 || retries_in_flight != '0),
    .s4_req_i      (s4_req_q),
    .inv_valid_i   (inv_valid_i)
);
