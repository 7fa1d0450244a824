// Per-core translation front end
module alp_core_front
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter core_id_t CoreId = '0,
    parameter type ctrl_t = alp_pkg::ctrl_t,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type inv_t = alp_pkg::inv_t
) (
    input logic  clk_i,
    // The fill pops and the assertions read the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input ctrl_t ctrl_i,

    // Data lookups
    input  logic        dtlb_req_valid_i[DtlbLookupPorts],
    input  lookup_req_t dtlb_req_i      [DtlbLookupPorts],
    output logic        dtlb_req_ready_o[DtlbLookupPorts],
    output logic        dtlb_rsp_valid_o[DtlbLookupPorts],
    output lookup_rsp_t dtlb_rsp_o      [DtlbLookupPorts],

    // Instruction lookups
    input  logic        itlb_req_valid_i[ItlbLookupPorts],
    input  lookup_req_t itlb_req_i      [ItlbLookupPorts],
    output logic        itlb_req_ready_o[ItlbLookupPorts],
    output logic        itlb_rsp_valid_o[ItlbLookupPorts],
    output lookup_rsp_t itlb_rsp_o      [ItlbLookupPorts],

    // Request links, one per slice
    output logic      miss_valid_o[Cfg.NumSlices],
    output miss_req_t miss_o      [Cfg.NumSlices],
    input  logic      miss_ready_i[Cfg.NumSlices],

    // Fill receive buffers, one per slice
    input  logic     fill_valid_i[Cfg.NumSlices],
    input  l1_fill_t fill_i      [Cfg.NumSlices],
    output logic     fill_pop_o  [Cfg.NumSlices],

    // Invalidation channel
    input  logic   inv_valid_i,
    input  inv_t   inv_i,
    output logic   inv_ack_o,
    input  epoch_t epoch_i,

    // Events
    output logic [1:0] dtlb_hits_o,
    output logic [1:0] dtlb_misses_o,
    output logic       itlb_hit_o,
    output logic       itlb_miss_o,

    // A miss entry of either TLB, or a waiting lookup, has waited StarveWaitCycles, and the
    // shootdown controller's hold that keeps new marks back
    output logic starving_o,
    input  logic starve_hold_i
);

  localparam int unsigned Slices = Cfg.NumSlices;
  localparam int unsigned SliceIndexWidth = (Slices > 1) ? $clog2(Slices) : 1;
  localparam int unsigned Candidates = NumTlbs * L1MissPerTlb;
  localparam int unsigned CandidateWidth = $clog2(Candidates);

  // Lookup ports of both TLBs in one row
  logic req_valid[L1Ports];
  lookup_req_t req[L1Ports];
  logic req_ready[L1Ports];
  logic rsp_valid[L1Ports];
  lookup_rsp_t rsp[L1Ports];
  logic lookup_valid[L1Ports];
  logic replay[L1Ports];
  copy_index_t copy[L1Ports];
  l1_answer_t answer[L1Ports];
  logic merge_valid[L1Ports];
  l1_miss_key_t merge_key[L1Ports];
  logic merge_hit[L1Ports];
  logic merge_leaving[L1Ports];
  miss_index_t merge_index[L1Ports];
  logic hit_event[L1Ports];
  logic miss_event[L1Ports];

  // Per-TLB signals
  logic park_valid[NumTlbs];
  l1_miss_key_t park_key[NumTlbs];
  logic park_done[NumTlbs];
  logic park_leaving[NumTlbs];
  miss_index_t park_index[NumTlbs];
  logic send_valid[NumTlbs][L1MissPerTlb];
  l1_miss_key_t send_key[NumTlbs][L1MissPerTlb];
  logic send_take[NumTlbs][L1MissPerTlb];
  logic [L1MissPerTlb-1:0] fill_mask[NumTlbs];
  l1_miss_key_t fill_key[NumTlbs];
  logic copy_ready[NumTlbs];
  copy_index_t fill_copy[NumTlbs];
  logic [CopySlots-1:0] copy_busy[NumTlbs];

  // Fill selection
  logic [Slices-1:0] fill_eligible;
  logic [Slices-1:0] fill_head;
  logic fill_head_any;
  logic [SliceIndexWidth-1:0] fill_pick;
  logic fill_any;
  logic fill_pop;
  l1_fill_t fill;
  l1_item_key_t fill_item;
  logic fill_accept;

  // Invalidation state
  logic inv_hold;
  logic [NumTlbs-1:0] tlb_starving;
  logic waiter_starving;
  logic inv_cancel;
  logic inv_apply;
  logic inv_sweep;
  cover_group_t inv_group;
  inv_t inv_op;
  ppn_t inv_block;
  epoch_t stamp;

  // Request links, the miss held with its packed translation state
  typedef struct packed {
    l1_miss_id_t miss_id;
    vpn_t vpn;
    access_e access;
    logic hlvx;
    logic walk_required;
    l1_ctx_t ctx;
    epoch_t epoch;
  } link_t;

  logic link_valid_q[Slices];
  link_t link_q[Slices];
  logic link_load[Slices];
  logic [Candidates-1:0] link_grant[Slices];

  logic unused_ctrl;
  assign unused_ctrl = ^ctrl_i;

  // Join the core ports
  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_dtlb_port
    assign req_valid[port] = dtlb_req_valid_i[port];
    assign req[port] = dtlb_req_i[port];
    assign dtlb_req_ready_o[port] = req_ready[port];
    assign dtlb_rsp_valid_o[port] = rsp_valid[port];
    assign dtlb_rsp_o[port] = rsp[port];
    assign dtlb_hits_o[port] = hit_event[port];
    assign dtlb_misses_o[port] = miss_event[port];
  end

  for (genvar port = 0; port < ItlbLookupPorts; port++) begin : gen_itlb_port
    assign req_valid[ItlbPortIndex+port] = itlb_req_valid_i[port];
    assign req[ItlbPortIndex+port] = itlb_req_i[port];
    assign itlb_req_ready_o[port] = req_ready[ItlbPortIndex+port];
    assign itlb_rsp_valid_o[port] = rsp_valid[ItlbPortIndex+port];
    assign itlb_rsp_o[port] = rsp[ItlbPortIndex+port];
  end

  assign itlb_hit_o  = hit_event[ItlbPortIndex];
  assign itlb_miss_o = miss_event[ItlbPortIndex];

  alp_resp #(
      .Cfg(Cfg),
      .lookup_req_t(lookup_req_t),
      .lookup_rsp_t(lookup_rsp_t)
  ) u_resp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid),
      .req_i(req),
      .req_ready_o(req_ready),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .lookup_valid_o(lookup_valid),
      .replay_o(replay),
      .copy_o(copy),
      .answer_i(answer),
      .merge_valid_o(merge_valid),
      .merge_key_o(merge_key),
      .merge_hit_i(merge_hit),
      .merge_leaving_i(merge_leaving),
      .merge_index_i(merge_index),
      .park_valid_o(park_valid),
      .park_key_o(park_key),
      .park_done_i(park_done),
      .park_leaving_i(park_leaving),
      .park_index_i(park_index),
      .fill_pop_i(fill_pop),
      .fill_mask_i(fill_mask),
      .fill_accept_i(fill_accept),
      .fill_copy_i(fill_copy),
      .copy_busy_o(copy_busy),
      .hit_o(hit_event),
      .miss_o(miss_event),
      .starving_o(waiter_starving),
      .starve_hold_i(starve_hold_i)
  );

  // Data TLB
  logic         dtlb_lookup_valid [DtlbLookupPorts];
  lookup_req_t  dtlb_lookup       [DtlbLookupPorts];
  logic         dtlb_replay       [DtlbLookupPorts];
  copy_index_t  dtlb_copy         [DtlbLookupPorts];
  l1_answer_t   dtlb_answer       [DtlbLookupPorts];
  logic         dtlb_merge_valid  [DtlbLookupPorts];
  l1_miss_key_t dtlb_merge_key    [DtlbLookupPorts];
  logic         dtlb_merge_hit    [DtlbLookupPorts];
  logic         dtlb_merge_leaving[DtlbLookupPorts];
  miss_index_t  dtlb_merge_index  [DtlbLookupPorts];

  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_dtlb_wire
    assign dtlb_lookup_valid[port] = lookup_valid[port];
    assign dtlb_lookup[port] = req[port];
    assign dtlb_replay[port] = replay[port];
    assign dtlb_copy[port] = copy[port];
    assign answer[port] = dtlb_answer[port];
    assign dtlb_merge_valid[port] = merge_valid[port];
    assign dtlb_merge_key[port] = merge_key[port];
    assign merge_hit[port] = dtlb_merge_hit[port];
    assign merge_leaving[port] = dtlb_merge_leaving[port];
    assign merge_index[port] = dtlb_merge_index[port];
  end

  alp_l1_tlb #(
      .Cfg(Cfg),
      .Entries(Cfg.DtlbEntries),
      .Ports(DtlbLookupPorts),
      .lookup_req_t(lookup_req_t),
      .inv_t(inv_t)
  ) u_dtlb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_valid_i(dtlb_lookup_valid),
      .lookup_i(dtlb_lookup),
      .replay_i(dtlb_replay),
      .copy_i(dtlb_copy),
      .answer_o(dtlb_answer),
      .merge_valid_i(dtlb_merge_valid),
      .merge_key_i(dtlb_merge_key),
      .merge_hit_o(dtlb_merge_hit),
      .merge_leaving_o(dtlb_merge_leaving),
      .merge_index_o(dtlb_merge_index),
      .park_valid_i(park_valid[0]),
      .park_key_i(park_key[0]),
      .park_done_o(park_done[0]),
      .park_leaving_o(park_leaving[0]),
      .park_index_o(park_index[0]),
      .send_valid_o(send_valid[0]),
      .send_key_o(send_key[0]),
      .send_take_i(send_take[0]),
      .fill_mask_i(fill_mask[0]),
      .fill_key_o(fill_key[0]),
      .fill_pop_i(fill_pop),
      .fill_accept_i(fill_accept),
      .fill_i(fill.fill),
      .fill_item_i(fill_item),
      .copy_ready_o(copy_ready[0]),
      .fill_copy_o(fill_copy[0]),
      .copy_busy_i(copy_busy[0]),
      .inv_cancel_i(inv_cancel),
      .inv_apply_i(inv_apply),
      .inv_sweep_i(inv_sweep),
      .inv_group_i(inv_group),
      .inv_i(inv_op),
      .inv_block_i(inv_block),
      .starving_o(tlb_starving[0]),
      .starve_hold_i(starve_hold_i)
  );

  // Instruction TLB
  logic         itlb_lookup_valid [ItlbLookupPorts];
  lookup_req_t  itlb_lookup       [ItlbLookupPorts];
  logic         itlb_replay       [ItlbLookupPorts];
  copy_index_t  itlb_copy         [ItlbLookupPorts];
  l1_answer_t   itlb_answer       [ItlbLookupPorts];
  logic         itlb_merge_valid  [ItlbLookupPorts];
  l1_miss_key_t itlb_merge_key    [ItlbLookupPorts];
  logic         itlb_merge_hit    [ItlbLookupPorts];
  logic         itlb_merge_leaving[ItlbLookupPorts];
  miss_index_t  itlb_merge_index  [ItlbLookupPorts];

  for (genvar port = 0; port < ItlbLookupPorts; port++) begin : gen_itlb_wire
    assign itlb_lookup_valid[port] = lookup_valid[ItlbPortIndex+port];
    assign itlb_lookup[port] = req[ItlbPortIndex+port];
    assign itlb_replay[port] = replay[ItlbPortIndex+port];
    assign itlb_copy[port] = copy[ItlbPortIndex+port];
    assign answer[ItlbPortIndex+port] = itlb_answer[port];
    assign itlb_merge_valid[port] = merge_valid[ItlbPortIndex+port];
    assign itlb_merge_key[port] = merge_key[ItlbPortIndex+port];
    assign merge_hit[ItlbPortIndex+port] = itlb_merge_hit[port];
    assign merge_leaving[ItlbPortIndex+port] = itlb_merge_leaving[port];
    assign merge_index[ItlbPortIndex+port] = itlb_merge_index[port];
  end

  alp_l1_tlb #(
      .Cfg(Cfg),
      .Entries(Cfg.ItlbEntries),
      .Ports(ItlbLookupPorts),
      .lookup_req_t(lookup_req_t),
      .inv_t(inv_t)
  ) u_itlb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_valid_i(itlb_lookup_valid),
      .lookup_i(itlb_lookup),
      .replay_i(itlb_replay),
      .copy_i(itlb_copy),
      .answer_o(itlb_answer),
      .merge_valid_i(itlb_merge_valid),
      .merge_key_i(itlb_merge_key),
      .merge_hit_o(itlb_merge_hit),
      .merge_leaving_o(itlb_merge_leaving),
      .merge_index_o(itlb_merge_index),
      .park_valid_i(park_valid[ItlbIndex]),
      .park_key_i(park_key[ItlbIndex]),
      .park_done_o(park_done[ItlbIndex]),
      .park_leaving_o(park_leaving[ItlbIndex]),
      .park_index_o(park_index[ItlbIndex]),
      .send_valid_o(send_valid[ItlbIndex]),
      .send_key_o(send_key[ItlbIndex]),
      .send_take_i(send_take[ItlbIndex]),
      .fill_mask_i(fill_mask[ItlbIndex]),
      .fill_key_o(fill_key[ItlbIndex]),
      .fill_pop_i(fill_pop),
      .fill_accept_i(fill_accept),
      .fill_i(fill.fill),
      .fill_item_i(fill_item),
      .copy_ready_o(copy_ready[ItlbIndex]),
      .fill_copy_o(fill_copy[ItlbIndex]),
      .copy_busy_i(copy_busy[ItlbIndex]),
      .inv_cancel_i(inv_cancel),
      .inv_apply_i(inv_apply),
      .inv_sweep_i(inv_sweep),
      .inv_group_i(inv_group),
      .inv_i(inv_op),
      .inv_block_i(inv_block),
      .starving_o(tlb_starving[ItlbIndex]),
      .starve_hold_i(starve_hold_i)
  );

  // Take one fill per cycle, round robin over the slices, and none in the first two
  // cycles of an operation, before the operation is complete in the history
  always_comb begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      fill_eligible[slice] = fill_valid_i[slice] && !inv_hold &&
          (fill_i[slice].waiters[L1MissPerTlb-1:0] == '0 || copy_ready[0]) &&
          (fill_i[slice].waiters[Candidates-1:L1MissPerTlb] == '0 || copy_ready[ItlbIndex]);
    end
  end

  // Wait on the fill at the head of the round robin and take no other fill meanwhile. Fills
  // of other slices passing a held fill could take each copy it waits for as soon as it is
  // released, with no bound on its wait.
  alp_l1_rr_arb #(
      .Cfg  (Cfg),
      .Width(Slices)
  ) u_fill_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(fill_head),
      .take_i(fill_any),
      .valid_o(fill_head_any),
      // Only the index of the grant is needed
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index_o(fill_pick)
  );

  always_comb begin
    for (int unsigned slice = 0; slice < Slices; slice++) fill_head[slice] = fill_valid_i[slice];
  end

  // Pad the fill links to a power of two, so every value of the pick indexes a link
  l1_fill_t fill_row[1 << SliceIndexWidth];
  logic [(1 << SliceIndexWidth)-1:0] fill_eligible_row;

  always_comb begin
    fill_eligible_row = '0;
    for (int unsigned slice = 0; slice < (1 << SliceIndexWidth); slice++) fill_row[slice] = '0;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      fill_row[slice] = fill_i[slice];
      fill_eligible_row[slice] = fill_eligible[slice];
    end
  end

  assign fill_any = fill_head_any && fill_eligible_row[fill_pick];
  assign fill_pop = fill_any;
  assign fill = fill_row[fill_pick];
  assign fill_mask[0] = fill.waiters[L1MissPerTlb-1:0];
  assign fill_mask[ItlbIndex] = fill.waiters[Candidates-1:L1MissPerTlb];

  // Pop nothing while in reset
  always_comb begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      fill_pop_o[slice] = rst_ni && fill_any && fill_pick == SliceIndexWidth'(slice);
    end
  end

  // Describe the fill by the miss it answers
  /* verilator lint_off UNUSEDSIGNAL */
  l1_miss_key_t fill_rep;
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    fill_rep = (fill_mask[0] != '0) ? fill_key[0] : fill_key[ItlbIndex];
    fill_item.regime = alp_regime(alp_l1_unpack_ctx(fill_rep.ctx));
    fill_item.global_page = fill.fill.entry.global_page || fill.fill.fault.kind != FAULT_NONE;
    fill_item.asid = fill_rep.ctx.root_asid;
    fill_item.vmid = fill_rep.ctx.hgatp_vmid;
    fill_item.region = fill_rep.vpn[VpnWidth-1:RegionLsb];
    fill_item.wide_leaf = fill.fill.entry.leaf_size == SIZE_512G;
    fill_item.has_leaf = fill.fill.fault.kind == FAULT_NONE;
    fill_item.ppn = fill.fill.entry.ppn;
    fill_item.size = fill.fill.entry.size;
  end

  alp_l1_epoch #(
      .Cfg(Cfg),
      .CoreId(CoreId),
      .inv_t(inv_t)
  ) u_epoch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .inv_valid_i(inv_valid_i),
      .inv_i(inv_i),
      .inv_ack_o(inv_ack_o),
      .epoch_i(epoch_i),
      .inv_hold_o(inv_hold),
      .inv_cancel_o(inv_cancel),
      .inv_apply_o(inv_apply),
      .inv_sweep_o(inv_sweep),
      .inv_group_o(inv_group),
      .inv_op_o(inv_op),
      .inv_block_o(inv_block),
      .stamp_o(stamp),
      .check_item_i(fill_item),
      .check_epoch_i(fill.fill.epoch),
      .check_current_o(fill_accept)
  );

  // Send one miss per link, round robin over both TLBs' entries
  for (genvar slice = 0; slice < Slices; slice++) begin : gen_link
    logic [Candidates-1:0] request;
    logic [Candidates-1:0] grant;
    logic [CandidateWidth-1:0] grant_index;
    logic any;
    logic load;
    // The slice field is implied by the link
    /* verilator lint_off UNUSEDSIGNAL */
    l1_miss_key_t key;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
        for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
          request[tlb*L1MissPerTlb+index] = send_valid[tlb][index] &&
              send_key[tlb][index].slice == slice_id_t'(slice);
        end
      end
    end

    alp_l1_rr_arb #(
        .Cfg  (Cfg),
        .Width(Candidates)
    ) u_send_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(request),
        .take_i(load),
        .valid_o(any),
        .grant_o(grant),
        .grant_index_o(grant_index)
    );

    assign load = any && (!link_valid_q[slice] || miss_ready_i[slice]);
    assign key = send_key[grant_index[CandidateWidth-1]][grant_index[MissIndexWidth-1:0]];
    assign link_load[slice] = load;
    assign link_grant[slice] = grant;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_valid_q[slice] <= 1'b0;
      end else if (load) begin
        link_valid_q[slice] <= 1'b1;
      end else if (miss_ready_i[slice]) begin
        link_valid_q[slice] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load) begin
        link_q[slice].miss_id <= l1_miss_id_t'(grant_index);
        link_q[slice].vpn <= key.vpn;
        link_q[slice].access <= key.access;
        link_q[slice].hlvx <= key.hlvx;
        link_q[slice].walk_required <= key.walk_required;
        link_q[slice].ctx <= key.ctx;
        link_q[slice].epoch <= stamp;
      end
    end

    assign miss_valid_o[slice] = link_valid_q[slice];
    always_comb begin
      miss_o[slice] = '0;
      miss_o[slice].core = CoreId;
      miss_o[slice].miss_id = link_q[slice].miss_id;
      miss_o[slice].vpn = link_q[slice].vpn;
      miss_o[slice].access = link_q[slice].access;
      miss_o[slice].hlvx = link_q[slice].hlvx;
      miss_o[slice].walk_required = link_q[slice].walk_required;
      miss_o[slice].ctx = alp_l1_unpack_ctx(link_q[slice].ctx);
      miss_o[slice].epoch = link_q[slice].epoch;
    end
  end

  // Tell each entry whether its link took it
  always_comb begin
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
        send_take[tlb][index] = 1'b0;
        for (int unsigned slice = 0; slice < Slices; slice++) begin
          if (link_load[slice] && link_grant[slice][tlb*L1MissPerTlb+index]) begin
            send_take[tlb][index] = 1'b1;
          end
        end
      end
    end
  end

  // Register the starving flag for the shootdown controller
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) starving_o <= 1'b0;
    else starving_o <= tlb_starving != '0 || waiter_starving;
  end

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.L1MissEntries == L1MissPerTlb)
    else $fatal(1, "alp_core_front: the L1 has exactly %0d miss entries per TLB", L1MissPerTlb);
    assert (Slices <= MaxSlices)
    else $fatal(1, "alp_core_front: too many slices");
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_link_check
    logic held_q;
    miss_req_t held_miss_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
      end else begin
        held_q <= miss_valid_o[slice] && !miss_ready_i[slice];
      end
    end
    always_ff @(posedge clk_i) held_miss_q <= miss_o[slice];
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     held_q |-> miss_valid_o[slice] && miss_o[slice] == held_miss_q);
    slice_id_t home;
    assign home = alp_slice_of(miss_o[slice].vpn, Slices);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     miss_valid_o[slice] |-> home == slice_id_t'(slice));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fill_any && fill_pick == SliceIndexWidth'(slice) |-> fill_valid_i[slice]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fill_valid_i[slice] |-> fill_i[slice].waiters != '0);
  end

  // The pick names a real link, so the padded links are never read
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_any |-> 32'(fill_pick) < Slices);

  // Every entry goes out on at most one link
  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_take_check
    for (genvar index = 0; index < L1MissPerTlb; index++) begin : gen_entry
      logic [Slices-1:0] takes;
      for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
        assign takes[slice] = link_load[slice] && link_grant[slice][tlb*L1MissPerTlb+index];
      end
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(takes));
    end
  end
`endif

endmodule
