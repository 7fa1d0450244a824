// Core front end cover points
module alp_cover_front
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dtlb_req_valid_i[DtlbLookupPorts],
    input logic dtlb_req_ready_i[DtlbLookupPorts],
    input logic dtlb_rsp_valid_i[DtlbLookupPorts],
    input lookup_rsp_t dtlb_rsp_i[DtlbLookupPorts],
    input logic itlb_req_valid_i[ItlbLookupPorts],
    input logic itlb_req_ready_i[ItlbLookupPorts],
    input logic itlb_rsp_valid_i[ItlbLookupPorts],
    input lookup_rsp_t itlb_rsp_i[ItlbLookupPorts],
    input logic miss_valid_i[Cfg.NumSlices],
    input miss_req_t miss_i[Cfg.NumSlices],
    input logic miss_ready_i[Cfg.NumSlices],
    input logic fill_pop_i,
    input l1_fill_t fill_i,
    input logic fill_accept_i,
    input logic merge_valid_i[L1Ports],
    input logic merge_hit_i[L1Ports],
    input logic park_valid_i[NumTlbs],
    input logic inv_valid_i,
    input inv_t inv_i
);

  // Responses by cause, over every port
  logic [31:0] causes;
  logic implicit_read;
  logic implicit_write;
  logic stalled;
  logic first_cycle_lookup;
  logic busy;
  logic walk_required;
  logic store_after_load;
  logic merged;
  logic parked;
  vpn_t load_vpn_q;
  logic [2:0] load_age_q;
  logic rst_q;

  always_comb begin
    causes = '0;
    implicit_read = 1'b0;
    implicit_write = 1'b0;
    stalled = 1'b0;
    first_cycle_lookup = 1'b0;
    for (int port = 0; port < DtlbLookupPorts; port++) begin
      if (dtlb_rsp_valid_i[port] && dtlb_rsp_i[port].fault) begin
        causes[dtlb_rsp_i[port].cause] = 1'b1;
        if (dtlb_rsp_i[port].implicit && !dtlb_rsp_i[port].implicit_write) implicit_read = 1'b1;
        if (dtlb_rsp_i[port].implicit && dtlb_rsp_i[port].implicit_write) implicit_write = 1'b1;
      end
      if (dtlb_req_valid_i[port] && !dtlb_req_ready_i[port]) stalled = 1'b1;
      if (dtlb_req_valid_i[port] && dtlb_req_ready_i[port] && !rst_q) first_cycle_lookup = 1'b1;
    end
    for (int port = 0; port < ItlbLookupPorts; port++) begin
      if (itlb_rsp_valid_i[port] && itlb_rsp_i[port].fault) begin
        causes[itlb_rsp_i[port].cause] = 1'b1;
        if (itlb_rsp_i[port].implicit) implicit_read = 1'b1;
      end
      if (itlb_req_valid_i[port] && !itlb_req_ready_i[port]) stalled = 1'b1;
    end
    walk_required = 1'b0;
    store_after_load = 1'b0;
    busy = fill_pop_i;
    for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
      if (miss_valid_i[slice]) begin
        busy = 1'b1;
        if (miss_i[slice].walk_required) walk_required = 1'b1;
        if (miss_i[slice].access inside {ACC_STORE, ACC_AMO} && load_age_q != '0 &&
            miss_i[slice].vpn == load_vpn_q) begin
          store_after_load = 1'b1;
        end
      end
    end
    merged = 1'b0;
    for (int port = 0; port < L1Ports; port++) if (merge_valid_i[port] && merge_hit_i[port]) merged = 1'b1;
    parked = 1'b0;
    for (int tlb = 0; tlb < NumTlbs; tlb++) if (park_valid_i[tlb]) parked = 1'b1;
  end

  // Remember the last load miss for a few cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_vpn_q <= '0;
      load_age_q <= '0;
      rst_q <= 1'b0;
    end else begin
      rst_q <= 1'b1;
      if (load_age_q != '0) load_age_q <= load_age_q - 1'b1;
      for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
        if (miss_valid_i[slice] && miss_ready_i[slice] && miss_i[slice].access == ACC_LOAD) begin
          load_vpn_q <= miss_i[slice].vpn;
          load_age_q <= 3'd4;
        end
      end
    end
  end

  // Fault causes
  cp_fetch_access : cover property (@(posedge clk_i) disable iff (!rst_ni)
    causes[CAUSE_FETCH_ACCESS]);
  cp_load_access : cover property (@(posedge clk_i) disable iff (!rst_ni)
    causes[CAUSE_LOAD_ACCESS]);
  cp_store_access : cover property (@(posedge clk_i) disable iff (!rst_ni)
    causes[CAUSE_STORE_ACCESS]);
  cp_fetch_page : cover property (@(posedge clk_i) disable iff (!rst_ni) causes[CAUSE_FETCH_PAGE]);
  cp_load_page : cover property (@(posedge clk_i) disable iff (!rst_ni) causes[CAUSE_LOAD_PAGE]);
  cp_store_page : cover property (@(posedge clk_i) disable iff (!rst_ni) causes[CAUSE_STORE_PAGE]);
  cp_fetch_guest : cover property (@(posedge clk_i) disable iff (!rst_ni)
    causes[CAUSE_FETCH_GUEST]);
  cp_load_guest : cover property (@(posedge clk_i) disable iff (!rst_ni) causes[CAUSE_LOAD_GUEST]);
  cp_store_guest : cover property (@(posedge clk_i) disable iff (!rst_ni)
    causes[CAUSE_STORE_GUEST]);
  cp_guest_implicit_read : cover property (@(posedge clk_i) disable iff (!rst_ni) implicit_read);
  cp_guest_implicit_write : cover property (@(posedge clk_i) disable iff (!rst_ni)
    implicit_write);
  cp_staged_fault_fill : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_pop_i && fill_i.fill.fault.kind != FAULT_NONE && fill_i.fill.fault.stage != FAULT_AT_WALK);

  // Merges and resources
  cp_l1_merge : cover property (@(posedge clk_i) disable iff (!rst_ni) merged);
  cp_l1_miss_entries_full : cover property (@(posedge clk_i) disable iff (!rst_ni) parked);
  cp_l1_port_stalled : cover property (@(posedge clk_i) disable iff (!rst_ni) stalled);

  // Review cases
  cp_r1_piece_fill : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_pop_i && fill_accept_i && fill_i.fill.fault.kind == FAULT_NONE &&
    fill_i.fill.entry.size < fill_i.fill.entry.leaf_size);
  cp_r2_stale_fill_dropped : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_pop_i && !fill_accept_i);
  cp_r3_walk_required : cover property (@(posedge clk_i) disable iff (!rst_ni) walk_required);
  cp_r4_store_only_failure : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_pop_i && fill_i.fill.fault.kind == FAULT_NONE &&
    fill_i.fill.store_fault.kind != FAULT_NONE);
  cp_r5_store_after_load : cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_after_load);

  // Invalidations applied at the L1
  cp_l1_sfence : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_SFENCE_VMA);
  cp_l1_hfence_vvma : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_HFENCE_VVMA);
  cp_l1_hfence_gvma : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_HFENCE_GVMA);
  cp_l1_tag_policy : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_TAG_POLICY);
  cp_l1_local_operation : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && !inv_i.global_op);

  // Reset
  cp_reset_mid_traffic : cover property (@(posedge clk_i) !rst_ni && $past(rst_ni && busy));
  cp_lookup_first_cycle : cover property (@(posedge clk_i) disable iff (!rst_ni)
    first_cycle_lookup);

endmodule

bind alp_core_front alp_cover_front #(
    .Cfg(Cfg)
) u_cover_front (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .dtlb_req_valid_i(dtlb_req_valid_i),
    .dtlb_req_ready_i(dtlb_req_ready_o),
    .dtlb_rsp_valid_i(dtlb_rsp_valid_o),
    .dtlb_rsp_i      (dtlb_rsp_o),
    .itlb_req_valid_i(itlb_req_valid_i),
    .itlb_req_ready_i(itlb_req_ready_o),
    .itlb_rsp_valid_i(itlb_rsp_valid_o),
    .itlb_rsp_i      (itlb_rsp_o),
    .miss_valid_i    (miss_valid_o),
    .miss_i          (miss_o),
    .miss_ready_i    (miss_ready_i),
    .fill_pop_i      (fill_pop),
    .fill_i          (fill),
    .fill_accept_i   (fill_accept),
    .merge_valid_i   (merge_valid),
    .merge_hit_i     (merge_hit),
    .park_valid_i    (park_valid),
    .inv_valid_i     (inv_valid_i),
    .inv_i           (inv_i)
);
