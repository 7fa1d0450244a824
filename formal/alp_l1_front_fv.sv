// L1 front-end proof harness
module alp_l1_front_fv
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type ctrl_t = alp_pkg::ctrl_t,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type inv_t = alp_pkg::inv_t,
    parameter int unsigned TlbEntries = 2,
    parameter int unsigned WaitEntries = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic starve_hold_i,

    // Free stimulus
    input ctrl_t       ctrl_i,
    input logic        dtlb_req_valid_i[DtlbLookupPorts],
    input lookup_req_t dtlb_req_i      [DtlbLookupPorts],
    input logic        itlb_req_valid_i[ItlbLookupPorts],
    input lookup_req_t itlb_req_i      [ItlbLookupPorts],
    input logic        miss_ready_i,
    input logic        fill_valid_i,
    input l1_fill_t    fill_i,
    input logic        inv_valid_i,
    input inv_t        inv_i,
    input epoch_t      epoch_i,
    input inv_t        probe_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.DtlbEntries = TlbEntries;
    cfg.ItlbEntries = TlbEntries;
    cfg.RespWaitEntries = WaitEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam core_id_t CoreId = core_id_t'(1);
  localparam int unsigned MissIds = 2 * L1MissPerTlb;

  logic        dtlb_req_ready[DtlbLookupPorts];
  logic        dtlb_rsp_valid[DtlbLookupPorts];
  lookup_rsp_t dtlb_rsp      [DtlbLookupPorts];
  logic        itlb_req_ready[ItlbLookupPorts];
  logic        itlb_rsp_valid[ItlbLookupPorts];
  lookup_rsp_t itlb_rsp      [ItlbLookupPorts];
  logic        miss_valid    [1];
  miss_req_t   miss          [1];
  logic        miss_ready    [1];
  logic        fill_valid    [1];
  l1_fill_t    fill          [1];
  logic        fill_pop      [1];
  logic        inv_ack;
  logic [1:0]  dtlb_hits;
  logic [1:0]  dtlb_misses;
  logic        itlb_hit;
  logic        itlb_miss;
  logic        starving;

  assign miss_ready[0] = miss_ready_i;
  assign fill_valid[0] = fill_valid_i;
  assign fill[0] = fill_i;

  alp_core_front #(
      .Cfg   (FvCfg),
      .CoreId(CoreId)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_i          (ctrl_i),
      .dtlb_req_valid_i(dtlb_req_valid_i),
      .dtlb_req_i      (dtlb_req_i),
      .dtlb_req_ready_o(dtlb_req_ready),
      .dtlb_rsp_valid_o(dtlb_rsp_valid),
      .dtlb_rsp_o      (dtlb_rsp),
      .itlb_req_valid_i(itlb_req_valid_i),
      .itlb_req_i      (itlb_req_i),
      .itlb_req_ready_o(itlb_req_ready),
      .itlb_rsp_valid_o(itlb_rsp_valid),
      .itlb_rsp_o      (itlb_rsp),
      .miss_valid_o    (miss_valid),
      .miss_o          (miss),
      .miss_ready_i    (miss_ready),
      .fill_valid_i    (fill_valid),
      .fill_i          (fill),
      .fill_pop_o      (fill_pop),
      .inv_valid_i     (inv_valid_i),
      .inv_i           (inv_i),
      .inv_ack_o       (inv_ack),
      .epoch_i         (epoch_i),
      .dtlb_hits_o     (dtlb_hits),
      .dtlb_misses_o   (dtlb_misses),
      .itlb_hit_o      (itlb_hit),
      .itlb_miss_o     (itlb_miss),
      .starving_o      (starving),
      .starve_hold_i   (starve_hold_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // The core holds a refused lookup
  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_dtlb_held
    logic        held_q;
    lookup_req_t last_q;

    always_ff @(posedge clk_i) begin
      held_q <= rst_ni && dtlb_req_valid_i[port] && !dtlb_req_ready[port];
      last_q <= dtlb_req_i[port];
    end

    assume_dtlb_held :
    assume property (@(posedge clk_i)
        !held_q || (dtlb_req_valid_i[port] && dtlb_req_i[port] == last_q));
  end

  for (genvar port = 0; port < ItlbLookupPorts; port++) begin : gen_itlb_held
    logic        held_q;
    lookup_req_t last_q;

    always_ff @(posedge clk_i) begin
      held_q <= rst_ni && itlb_req_valid_i[port] && !itlb_req_ready[port];
      last_q <= itlb_req_i[port];
    end

    assume_itlb_held :
    assume property (@(posedge clk_i)
        !held_q || (itlb_req_valid_i[port] && itlb_req_i[port] == last_q));
  end

  // Keep the address space small: Sv39 or Bare modes, one free bit of ASID and VMID, zero
  // table bases, and virtual addresses that differ in the bits that choose 4 KiB, 64 KiB,
  // 2 MiB and 1 GiB pages and the sign. The fields left at zero steer no decision here.
  localparam vpn_t FreeVpnBits = vpn_t'((1 << 0) | (1 << 1) | (1 << 4) | (1 << 9) | (1 << 18));
  localparam asid_t FreeAsidBits = asid_t'(1);
  localparam vmid_t FreeVmidBits = vmid_t'(1);

  function automatic logic small_ctx(xlate_ctx_t ctx);
    return ctx.satp_mode[2:0] == '0 && ctx.vsatp_mode[2:0] == '0 && ctx.hgatp_mode[2:0] == '0 &&
        (ctx.satp_asid & ~FreeAsidBits) == '0 && (ctx.vsatp_asid & ~FreeAsidBits) == '0 &&
        (ctx.hgatp_vmid & ~FreeVmidBits) == '0 && ctx.satp_ppn == '0 && ctx.vsatp_ppn == '0 &&
        ctx.hgatp_ppn == '0;
  endfunction

  function automatic logic small_vpn(vpn_t vpn);
    vpn_t sign;
    sign = vpn[26] ? ~(vpn_t'(1 << 27) - 1'b1) : '0;
    return (vpn & ~FreeVpnBits & ~vpn_t'(1 << 26)) == sign;
  endfunction

  function automatic logic small_lookup(lookup_req_t req);
    return small_ctx(req.ctx) && small_vpn(req.vaddr[XlenWidth-1:PageOffsetWidth]);
  endfunction

  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_dtlb_small
    assume_dtlb_small :
    assume property (@(posedge clk_i) small_lookup(dtlb_req_i[port]));
  end

  for (genvar port = 0; port < ItlbLookupPorts; port++) begin : gen_itlb_small
    assume_itlb_small :
    assume property (@(posedge clk_i) small_lookup(itlb_req_i[port]));
  end

  assume_fill_small :
  assume property (@(posedge clk_i)
      (fill_i.fill.entry.ppn & ~ppn_t'(FreeVpnBits)) == '0 &&
      fill_i.fill.fault.gpa == '0 && fill_i.fill.store_fault.gpa == '0 &&
      fill_i.fill.gpa_vpn == '0);

  // Helper invariants for induction, the response unit's own bookkeeping
  localparam logic [2:0] WaitFree = 3'd0;
  localparam logic [2:0] WaitCand = 3'd2;
  localparam logic [2:0] WaitPipe = 3'd5;
  localparam logic [2:0] WaitUnused = 3'd7;

  logic waiters_consistent;

  always_comb begin
    waiters_consistent = dut.u_resp.pending_count <= dut.u_resp.free_count;

    // Check that a park candidate points at a candidate waiter of its own TLB
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      logic [2:0] state;
      logic itlb_port;
      state = 3'(dut.u_resp.state_q[dut.u_resp.cand_index_q[tlb]]);
      itlb_port = int'(dut.u_resp.waiter_q[dut.u_resp.cand_index_q[tlb]].port) >= ItlbPortIndex;
      if (dut.u_resp.cand_valid_q[tlb] &&
          (state != WaitCand || itlb_port != (tlb == ItlbIndex))) begin
        waiters_consistent = 1'b0;
      end
    end

    // Check that a replay in stage 2 carries its waiter's request and port
    for (int unsigned port = 0; port < L1Ports; port++) begin
      logic [2:0] state;
      logic same;
      state = 3'(dut.u_resp.state_q[dut.u_resp.s2_waiter_q[port]]);
      same = dut.u_resp.waiter_q[dut.u_resp.s2_waiter_q[port]].port == port_id_t'(port) &&
          dut.u_resp.waiter_q[dut.u_resp.s2_waiter_q[port]].req == dut.u_resp.s2_req_q[port];
      if (dut.u_resp.s2_valid_q[port] && dut.u_resp.s2_replay_q[port] &&
          (state != WaitPipe || !same)) begin
        waiters_consistent = 1'b0;
      end
    end

    // Check that every waiter in the pipe has exactly one replay in stage 2
    for (int unsigned index = 0; index < WaitEntries; index++) begin
      logic [2:0] state;
      int unsigned replays;
      state = 3'(dut.u_resp.state_q[index]);
      replays = 0;
      for (int unsigned port = 0; port < L1Ports; port++) begin
        if (dut.u_resp.s2_valid_q[port] && dut.u_resp.s2_replay_q[port] &&
            int'(dut.u_resp.s2_waiter_q[port]) == index) begin
          replays++;
        end
      end
      if (replays != ((state == WaitPipe) ? 1 : 0) || state == WaitUnused) begin
        waiters_consistent = 1'b0;
      end
      if (state != WaitFree && int'(dut.u_resp.waiter_q[index].port) >= L1Ports) begin
        waiters_consistent = 1'b0;
      end
    end

    // Check that the waiters of last cycle's fill see the receipt check it met
    if (dut.u_resp.accept_q != dut.u_l1_front_props.accepted_q) waiters_consistent = 1'b0;
  end

  helper_waiters :
  assert property (@(posedge clk_i) !rst_ni || waiters_consistent);

  // Helper invariants for induction: every request and miss key held in the front end is
  // one that the core could send
  function automatic logic small_req(l1_req_t req);
    return small_ctx(alp_l1_unpack_ctx(req.ctx)) &&
        small_vpn(req.vaddr[XlenWidth-1:PageOffsetWidth]);
  endfunction

  function automatic logic small_key(l1_miss_key_t key);
    return small_ctx(alp_l1_unpack_ctx(key.ctx)) && small_vpn(key.vpn);
  endfunction

  logic keys_small;

  always_comb begin
    keys_small = 1'b1;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (dut.u_resp.s2_valid_q[port] && !small_req(dut.u_resp.s2_req_q[port])) begin
        keys_small = 1'b0;
      end
    end
    for (int unsigned index = 0; index < WaitEntries; index++) begin
      if (3'(dut.u_resp.state_q[index]) != WaitFree &&
          !small_req(dut.u_resp.waiter_q[index].req)) begin
        keys_small = 1'b0;
      end
    end
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      if (dut.u_resp.cand_valid_q[tlb] && !small_key(dut.u_resp.cand_key_q[tlb])) begin
        keys_small = 1'b0;
      end
    end
    for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
      if (2'(dut.u_dtlb.u_miss.state_q[index]) != '0 &&
          !small_key(dut.u_dtlb.u_miss.key_q[index])) begin
        keys_small = 1'b0;
      end
      if (2'(dut.u_itlb.u_miss.state_q[index]) != '0 &&
          !small_key(dut.u_itlb.u_miss.key_q[index])) begin
        keys_small = 1'b0;
      end
    end
  end

  helper_keys_small :
  assert property (@(posedge clk_i) !rst_ni || keys_small);

  // The slice answers only misses that went out, merges them only on one page and walk,
  // and returns the translation of that page. The miss entries' own keys stand for what
  // was sent, because an entry holds its key from allocation until its fill.
  localparam logic [1:0] MissSent = 2'd2;

  l1_miss_key_t waiting_key[MissIds];
  logic [MissIds-1:0] sent;
  logic [MissIds-1:0] same_walk;
  l1_miss_key_t first_key;
  l1_ctx_t first_walk;
  xlate_ctx_t first_ctx;
  regime_e first_regime;
  entry_vpn_t size_mask;
  logic entry_fits;

  always_comb begin
    for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
      waiting_key[index] = dut.u_dtlb.u_miss.key_q[index];
      waiting_key[L1MissPerTlb+index] = dut.u_itlb.u_miss.key_q[index];
      sent[index] = 2'(dut.u_dtlb.u_miss.state_q[index]) == MissSent;
      sent[L1MissPerTlb+index] = 2'(dut.u_itlb.u_miss.state_q[index]) == MissSent;
    end
    first_key = waiting_key[0];
    for (int index = MissIds - 1; index >= 0; index--) begin
      if (fill_i.waiters[index]) first_key = waiting_key[index];
    end
    first_walk = alp_l1_walk_ctx(first_key.ctx);
    first_ctx = alp_l1_unpack_ctx(first_walk);
    for (int unsigned index = 0; index < MissIds; index++) begin
      same_walk[index] = !fill_i.waiters[index] || (waiting_key[index].vpn == first_key.vpn &&
          alp_l1_walk_ctx(waiting_key[index].ctx) == first_walk);
    end
    first_regime = alp_regime(first_ctx);
    size_mask = alp_size_mask(fill_i.fill.entry.size);
    entry_fits = fill_i.fill.entry.regime == first_regime &&
        (!alp_l1_has_asid(first_regime) || fill_i.fill.entry.asid == alp_asid(first_ctx)) &&
        (!alp_l1_has_vmid(first_regime) || fill_i.fill.entry.vmid == first_ctx.hgatp_vmid) &&
        fill_i.fill.entry.size <= fill_i.fill.entry.leaf_size &&
        fill_i.fill.entry.leaf_size <= SIZE_512G &&
        ((first_regime == REGIME_BARE) ?
         ((fill_i.fill.entry.ppn ^ ppn_t'(first_key.vpn)) &
          alp_l1_ppn_mask(fill_i.fill.entry.size)) == '0 :
         ((fill_i.fill.entry.vpn ^ first_key.vpn[EntryVpnWidth-1:0]) & size_mask) == '0);
  end

  assume_fill_owed :
  assume property (@(posedge clk_i)
      !fill_valid_i || (fill_i.waiters != '0 && (fill_i.waiters & ~sent) == '0));
  assume_fill_merge :
  assume property (@(posedge clk_i) !fill_valid_i || same_walk == '1);
  assume_fill_entry :
  assume property (@(posedge clk_i)
      !fill_valid_i || fill_i.fill.fault.kind != FAULT_NONE || entry_fits);

  // The receive buffer holds a fill until it is popped
  logic     fill_held_q;
  l1_fill_t fill_last_q;

  always_ff @(posedge clk_i) begin
    fill_held_q <= rst_ni && fill_valid_i && !fill_pop[0];
    fill_last_q <= fill_i;
  end

  assume_fill_held :
  assume property (@(posedge clk_i) !fill_held_q || (fill_valid_i && fill_i == fill_last_q));

  // Fence addresses of translated regimes are sign-extended, as the ISA's valid addresses are
  logic fence_address_valid;
  assign fence_address_valid = !inv_i.addr_valid || inv_i.op == INV_HFENCE_GVMA ||
      inv_i.op == INV_TAG_POLICY || &inv_i.vpn[VpnWidth-1:EntryVpnWidth-1] ||
      ~|inv_i.vpn[VpnWidth-1:EntryVpnWidth-1];

  logic probe_address_valid;
  assign probe_address_valid = !probe_i.addr_valid || probe_i.op == INV_HFENCE_GVMA ||
      probe_i.op == INV_TAG_POLICY || &probe_i.vpn[VpnWidth-1:EntryVpnWidth-1] ||
      ~|probe_i.vpn[VpnWidth-1:EntryVpnWidth-1];

  // Channel: one operation at a time, stable until it leaves, numbered one past the
  // epoch counter, which moves in the cycle the operation leaves
  logic   valid_q;
  inv_t   inv_q;
  epoch_t epoch_q;
  logic   acked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      acked_q <= 1'b0;
    end else begin
      valid_q <= inv_valid_i;
      acked_q <= inv_valid_i && (acked_q || inv_ack);
    end
    inv_q   <= inv_i;
    epoch_q <= epoch_i;
  end

  assume_inv_stable :
  assume property (@(posedge clk_i) !(valid_q && inv_valid_i) || inv_i == inv_q);
  assume_inv_held :
  assume property (@(posedge clk_i) !valid_q || acked_q || inv_valid_i);
  assume_inv_number :
  assume property (@(posedge clk_i) !inv_valid_i || valid_q || inv_i.epoch == epoch_i + 1'b1);
  assume_inv_address :
  assume property (@(posedge clk_i) !inv_valid_i || fence_address_valid);
  assume_probe_address :
  assume property (@(posedge clk_i) probe_address_valid);
  // Count the cycles since the last operation started
  localparam int unsigned SweepCycles = (TlbEntries + CoverLanes - 1) / CoverLanes;
  localparam int unsigned AckPhase = SweepCycles + 2;
  localparam int unsigned SweptPhase = SweepCycles + 2;
  localparam int unsigned PhaseLimit = 15;

  logic [3:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= 4'(PhaseLimit);
    else if (inv_valid_i && !valid_q) phase_q <= 4'd1;
    else if (phase_q != 4'(PhaseLimit)) phase_q <= phase_q + 1'b1;
  end

  // Helper invariants for induction: the operation's timing in the L1 and the properties
  logic operation_matches;
  logic running;
  logic applies;

  assign running = phase_q != '0 && int'(phase_q) <= AckPhase;
  assign applies = dut.u_epoch.history_q[0].applies;
  assign operation_matches = phase_q != '0 && dut.u_epoch.seen_q == valid_q &&
      dut.u_epoch.second_q == (phase_q == 4'd1) &&
      dut.u_epoch.sweep_q == (phase_q >= 4'd2 && phase_q < 4'(AckPhase)) &&
      (!dut.u_epoch.sweep_q || int'(dut.u_epoch.group_q) == int'(phase_q) - 2) &&
      dut.u_epoch.ack_q == (phase_q == 4'(AckPhase)) &&
      (!running || (valid_q && !acked_q && dut.u_epoch.history_q[0].valid &&
       dut.u_epoch.history_q[0].op == inv_q &&
       applies == alp_l1_op_applies(inv_q, CoreId))) &&
      (!running || phase_q == 4'd1 || dut.u_epoch.history_q[0].block ==
       alp_l1_block_mask(inv_q.hpa_first, inv_q.hpa_last)) &&
      dut.u_l1_front_props.valid_q == valid_q &&
      dut.u_l1_front_props.first_q == (phase_q == 4'd1) &&
      dut.u_l1_front_props.acked_q == acked_q &&
      (!valid_q || int'(phase_q) <= AckPhase || acked_q) &&
      (!running || dut.u_l1_front_props.swept_q ==
       ((applies && int'(phase_q) > SweptPhase - 1) ? 2'b11 : 2'b00));

  timing_operation :
  assert property (@(posedge clk_i) !rst_ni || !started_q || operation_matches);

  assume_epoch_step :
  assume property (@(posedge clk_i)
      !started_q || !rst_ni || epoch_i == epoch_q + epoch_t'(valid_q && !inv_valid_i));

endmodule
