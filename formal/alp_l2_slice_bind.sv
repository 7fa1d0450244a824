// L2 slice property binding
`ifndef ALP_SLICE_FILL_BOUND
`define ALP_SLICE_FILL_BOUND 65535
`endif
`ifndef ALP_SLICE_ENTRY_BOUND
`define ALP_SLICE_ENTRY_BOUND 65535
`endif
`ifndef ALP_SLICE_RETRY_BOUND
`define ALP_SLICE_RETRY_BOUND 65535
`endif
`ifndef ALP_SLICE_HEAD_BOUND
`define ALP_SLICE_HEAD_BOUND 65535
`endif
`ifndef ALP_SLICE_LINK_BOUND
`define ALP_SLICE_LINK_BOUND 65535
`endif

bind alp_l2_slice alp_l2_slice_props #(
    .Cfg       (Cfg),
    .FillBound (`ALP_SLICE_FILL_BOUND),
    .EntryBound(`ALP_SLICE_ENTRY_BOUND),
    .RetryBound(`ALP_SLICE_RETRY_BOUND),
    .LinkBound (`ALP_SLICE_LINK_BOUND),
    .HeadBound (`ALP_SLICE_HEAD_BOUND)
) u_l2_slice_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_i        (req_i),
    .req_pop_i    (req_pop_o),
    .fill_valid_i (fill_valid_o),
    .fill_i       (fill_o),
    .fill_ready_i (fill_ready_i),
    .result_take_i(wfill_valid_i && wfill_ready_o),
    .result_i     (wfill_i),
    .shared_ids_i (shared_ids),
    .s4_req_i     (s4_req_q),
    .join_i       (u_miss.merge || u_miss.alloc),
    .join_index_i (u_miss.merge ? u_miss.merge_index : u_miss.free_index),
    .alloc_i      (u_miss.alloc),
    .alloc_index_i(u_miss.free_index),
    .free_i       (free),
    .free_index_i (free_index),
    .entry_valid_i(u_miss.valid_q),
    .s4_retry_i   (s4_retry_q),
    .park_valid_i (park_valid),
    .park_pop_i   (park_pop),
    .park_count_i (park_count),
    .park_i       (u_miss.park),
    .park_req_i   (park_req),
    .retries_i    (retries_in_flight),
    .inv_valid_i  (inv_valid_i),
    .load_s4_i     (u_miss.load_s4),
    .load_pending_i(u_miss.load_pending),
    .pending_index_i(u_miss.pending_index),
    .rewalk_i      (rewalk),
    .rewalk_index_i(rewalk_index),
    .watch_core_i ('0),
    .watch_miss_i ('0),
    .pair_core_i  ('0),
    .pair_miss_i  ('0)
);
