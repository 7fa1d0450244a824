// Core front-end held-fill harness
module alp_core_front_hold_fv
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter int unsigned Slices = 2,
    parameter int unsigned TlbEntries = 2,
    parameter int unsigned WaitEntries = 4,
    parameter bit Invalidations = 1'b0,
    localparam int unsigned PageBits = 2,
    localparam int unsigned SliceBits = 2,
    localparam int unsigned Misses = NumTlbs * L1MissPerTlb
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups, built from a few free bits each
    input logic                    req_valid_i [L1Ports],
    input logic    [ PageBits-1:0] req_page_i  [L1Ports],
    input logic    [SliceBits-1:0] req_slice_i [L1Ports],
    input logic                    req_high_i  [L1Ports],
    input access_e                 req_access_i[L1Ports],
    input logic                    req_hlvx_i  [L1Ports],
    input priv_e                   req_priv_i  [L1Ports],
    input logic                    req_virt_i  [L1Ports],
    input logic    [          1:0] req_modes_i [L1Ports][3],
    input logic                    req_asid_i  [L1Ports],
    input logic                    req_vmid_i  [L1Ports],
    input logic    [          7:0] req_bits_i  [L1Ports],

    // Request links and fill links, one of each per slice
    input logic                        miss_ready_i      [Slices],
    input logic                        fill_load_i       [Slices],
    input logic         [  Misses-1:0] fill_waiters_i    [Slices],
    input page_size_e                  fill_size_i       [Slices],
    input logic         [PageBits-1:0] fill_ppn_i        [Slices],
    input logic         [         7:0] fill_perms_i      [Slices],
    input logic         [         1:0] fill_dirty_i      [Slices],
    input logic                        fill_global_i     [Slices],
    input fault_e                      fill_fault_i      [Slices],
    input fault_stage_e                fill_stage_i      [Slices],
    input fault_e                      fill_store_fault_i[Slices],
    input epoch_t                      fill_epoch_i      [Slices],

    // Invalidation channel, idle unless Invalidations is set
    input logic   inv_valid_i,
    input inv_t   inv_i,
    input epoch_t epoch_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.NumSlices = Slices;
    cfg.DtlbEntries = TlbEntries;
    cfg.ItlbEntries = TlbEntries;
    cfg.RespWaitEntries = WaitEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned SliceIndexWidth = (Slices > 1) ? $clog2(Slices) : 1;

  // Copy age, held fill and credit bounds
  localparam int unsigned ReplayBound = WaitEntries - 1;
  localparam int unsigned CopyBound = ReplayBound + 1;
  localparam int unsigned SweepCycles = (TlbEntries + CoverLanes - 1) / CoverLanes;
  localparam int unsigned AckPhase = SweepCycles + 2;
  localparam int unsigned OpGap = AckPhase + 2;

  // Cycles in which operations can still hold the fill intake, at worst, while it has the
  // given number of fills left to take. An operation holds it in its first two cycles, and
  // the next one starts OpGap cycles after it at the earliest.
  function automatic int unsigned late_holds(int unsigned fills, int unsigned age);
    int unsigned pops;
    int unsigned phase;
    int unsigned holds;
    phase = (age >= OpGap) ? 0 : age;
    holds = (phase == 0) ? 2 : (phase == 1) ? 1 : 0;
    pops  = OpGap - ((phase < 2) ? 2 : phase);
    if (fills > pops) begin
      holds = holds + 2 + 2 * ((fills - pops - 1) / (OpGap - 2));
    end
    return holds;
  endfunction

  localparam int unsigned OpHold = Invalidations ? late_holds(Slices, 0) : 0;
  localparam int unsigned HoldBound = CopyBound + Slices + OpHold;
  localparam int unsigned CreditStall = HoldBound + 1;

  typedef logic [7:0] ghost_t;

  // Count up and stop at the top
  function automatic ghost_t ghost_step(ghost_t count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // Map a two-bit choice onto Bare, Sv39 and Sv48
  function automatic atp_mode_t mode_of(logic [1:0] choice);
    case (choice)
      2'd1: return AtpSv39;
      2'd2: return AtpSv48;
      default: return AtpBare;
    endcase
  endfunction

  // Build the lookups, none of them with the tag that the response invariants watch
  localparam req_tag_t WatchTag = '0;

  lookup_req_t req[L1Ports];

  always_comb begin
    for (int unsigned port = 0; port < L1Ports; port++) begin
      req[port] = '0;
      req[port].tag = req_tag_t'(1);
      req[port].vaddr[PageOffsetWidth+:PageBits] = req_page_i[port];
      req[port].vaddr[PageOffsetWidth+9+:SliceBits] = req_slice_i[port];
      req[port].vaddr[XlenWidth-1] = req_high_i[port];
      req[port].access = req_access_i[port];
      req[port].hlvx = req_hlvx_i[port];
      req[port].ctx.priv = req_priv_i[port];
      req[port].ctx.virt = req_virt_i[port];
      req[port].ctx.satp_mode = mode_of(req_modes_i[port][0]);
      req[port].ctx.vsatp_mode = mode_of(req_modes_i[port][1]);
      req[port].ctx.hgatp_mode = mode_of(req_modes_i[port][2]);
      req[port].ctx.satp_asid = asid_t'(req_asid_i[port]);
      req[port].ctx.vsatp_asid = asid_t'(req_asid_i[port]);
      req[port].ctx.hgatp_vmid = vmid_t'(req_vmid_i[port]);
      {req[port].ctx.sum, req[port].ctx.mxr, req[port].ctx.vs_sum, req[port].ctx.vs_mxr,
       req[port].ctx.adue, req[port].ctx.vs_adue, req[port].ctx.pbmte,
       req[port].ctx.vs_pbmte} = req_bits_i[port];
    end
  end

  // Unit under proof
  logic              dtlb_req_valid[DtlbLookupPorts];
  lookup_req_t       dtlb_req      [DtlbLookupPorts];
  logic              dtlb_req_ready[DtlbLookupPorts];
  logic              dtlb_rsp_valid[DtlbLookupPorts];
  lookup_rsp_t       dtlb_rsp      [DtlbLookupPorts];
  logic              itlb_req_valid[ItlbLookupPorts];
  lookup_req_t       itlb_req      [ItlbLookupPorts];
  logic              itlb_req_ready[ItlbLookupPorts];
  logic              itlb_rsp_valid[ItlbLookupPorts];
  lookup_rsp_t       itlb_rsp      [ItlbLookupPorts];
  logic              miss_valid    [         Slices];
  miss_req_t         miss          [         Slices];
  logic              fill_valid    [         Slices];
  l1_fill_t          fill          [         Slices];
  logic              fill_pop      [         Slices];
  logic              inv_ack;
  logic        [1:0] dtlb_hits;
  logic        [1:0] dtlb_misses;
  logic              itlb_hit;
  logic              itlb_miss;

  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_dtlb
    assign dtlb_req_valid[port] = req_valid_i[port];
    assign dtlb_req[port] = req[port];
  end

  assign itlb_req_valid[0] = req_valid_i[ItlbPortIndex];
  assign itlb_req[0] = req[ItlbPortIndex];

  alp_core_front #(
      .Cfg   (FvCfg),
      .CoreId('0)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_i          ('0),
      .dtlb_req_valid_i(dtlb_req_valid),
      .dtlb_req_i      (dtlb_req),
      .dtlb_req_ready_o(dtlb_req_ready),
      .dtlb_rsp_valid_o(dtlb_rsp_valid),
      .dtlb_rsp_o      (dtlb_rsp),
      .itlb_req_valid_i(itlb_req_valid),
      .itlb_req_i      (itlb_req),
      .itlb_req_ready_o(itlb_req_ready),
      .itlb_rsp_valid_o(itlb_rsp_valid),
      .itlb_rsp_o      (itlb_rsp),
      .miss_valid_o    (miss_valid),
      .miss_o          (miss),
      .miss_ready_i    (miss_ready_i),
      .fill_valid_i    (fill_valid),
      .fill_i          (fill),
      .fill_pop_o      (fill_pop),
      .inv_valid_i     (Invalidations && inv_valid_i),
      .inv_i           (inv_i),
      .inv_ack_o       (inv_ack),
      .epoch_i         (Invalidations ? epoch_i : '0),
      .dtlb_hits_o     (dtlb_hits),
      .dtlb_misses_o   (dtlb_misses),
      .itlb_hit_o      (itlb_hit),
      .itlb_miss_o     (itlb_miss),
      .starving_o      (),
      .starve_hold_i   (1'b0)
  );

  // Ports as one row
  logic        rsp_valid[L1Ports];
  lookup_rsp_t rsp      [L1Ports];

  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_row
    assign rsp_valid[port] = dtlb_rsp_valid[port];
    assign rsp[port] = dtlb_rsp[port];
  end

  assign rsp_valid[ItlbPortIndex] = itlb_rsp_valid[0];
  assign rsp[ItlbPortIndex] = itlb_rsp[0];

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Gather the miss entries of both TLBs
  localparam int unsigned EntrySent = 2;

  logic [Misses-1:0][1:0] entry_state;
  logic [Misses-1:0][PageBits+SliceBits-1:0] entry_page;
  slice_id_t [Misses-1:0] entry_slice;

  for (genvar index = 0; index < L1MissPerTlb; index++) begin : gen_entry_view
    assign entry_state[index] = dut.u_dtlb.u_miss.state_q[index];
    assign entry_state[L1MissPerTlb+index] = dut.u_itlb.u_miss.state_q[index];
    assign entry_page[index] = {
      dut.u_dtlb.u_miss.key_q[index].vpn[9+:SliceBits],
      dut.u_dtlb.u_miss.key_q[index].vpn[PageBits-1:0]
    };
    assign entry_page[L1MissPerTlb+index] = {
      dut.u_itlb.u_miss.key_q[index].vpn[9+:SliceBits],
      dut.u_itlb.u_miss.key_q[index].vpn[PageBits-1:0]
    };
    assign entry_slice[index] = dut.u_dtlb.u_miss.key_q[index].slice;
    assign entry_slice[L1MissPerTlb+index] = dut.u_itlb.u_miss.key_q[index].slice;
  end

  // Model the slices. A popped miss is owed one fill of its own page on the fill link of its
  // slice, which has two places and a credit while one of them is free.
  logic [Slices-1:0][Misses-1:0] owed_q;
  logic [Misses-1:0][PageBits+SliceBits-1:0] owed_page_q;
  logic [Slices-1:0] head_valid_q;
  logic [Slices-1:0] next_valid_q;
  l1_fill_t head_q[Slices];
  l1_fill_t next_q[Slices];
  l1_fill_t fill_in[Slices];
  logic [Slices-1:0] fill_free;
  logic [Slices-1:0] fill_new;
  logic [Slices-1:0] fill_to_head;
  logic [Slices-1:0] same_page;
  logic [Slices-1:0] pops;

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
    logic [PageBits+SliceBits-1:0] page;

    assign pops[slice] = fill_pop[slice];
    assign fill_free[slice] = !(head_valid_q[slice] && next_valid_q[slice]);
    assign fill_new[slice] = fill_free[slice] && fill_load_i[slice];
    assign fill_to_head[slice] = !head_valid_q[slice] || (pops[slice] && !next_valid_q[slice]);

    always_comb begin
      page = '0;
      for (int unsigned index = 0; index < Misses; index++) begin
        if (fill_waiters_i[slice][index]) page = owed_page_q[index];
      end
      same_page[slice] = 1'b1;
      for (int unsigned index = 0; index < Misses; index++) begin
        if (fill_waiters_i[slice][index] && owed_page_q[index] != page) same_page[slice] = 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        owed_q[slice] <= '0;
        head_valid_q[slice] <= 1'b0;
        next_valid_q[slice] <= 1'b0;
      end else begin
        if (fill_new[slice]) owed_q[slice] <= owed_q[slice] & ~fill_waiters_i[slice];
        if (miss_valid[slice] && miss_ready_i[slice]) owed_q[slice][miss[slice].miss_id] <= 1'b1;
        if (pops[slice]) begin
          head_valid_q[slice] <= next_valid_q[slice];
          next_valid_q[slice] <= 1'b0;
        end
        if (fill_new[slice] && fill_to_head[slice]) head_valid_q[slice] <= 1'b1;
        if (fill_new[slice] && !fill_to_head[slice]) next_valid_q[slice] <= 1'b1;
      end
    end

    // Build the fill from its free bits
    always_comb begin
      fill_in[slice] = '0;
      fill_in[slice].waiters = fill_waiters_i[slice];
      fill_in[slice].fill.entry.size = fill_size_i[slice];
      fill_in[slice].fill.entry.leaf_size = fill_size_i[slice];
      fill_in[slice].fill.entry.ppn = ppn_t'(fill_ppn_i[slice]);
      fill_in[slice].fill.entry.global_page = fill_global_i[slice];
      fill_in[slice].fill.entry.vs_perm = {fill_perms_i[slice][7:4], fill_dirty_i[slice][1]};
      fill_in[slice].fill.entry.g_perm = {fill_perms_i[slice][3:1], fill_dirty_i[slice][0]};
      fill_in[slice].fill.fault.kind = fill_fault_i[slice];
      fill_in[slice].fill.fault.stage = fill_stage_i[slice];
      fill_in[slice].fill.store_fault.kind = fill_store_fault_i[slice];
      fill_in[slice].fill.epoch = Invalidations ? fill_epoch_i[slice] : '0;
    end

    always_ff @(posedge clk_i) begin
      if (pops[slice]) head_q[slice] <= next_q[slice];
      if (fill_new[slice] && fill_to_head[slice]) head_q[slice] <= fill_in[slice];
      if (fill_new[slice] && !fill_to_head[slice]) next_q[slice] <= fill_in[slice];
    end

    assign fill_valid[slice] = head_valid_q[slice];
    assign fill[slice] = head_q[slice];

    assume_fill_size :
    assume property (@(posedge clk_i) !fill_new[slice] || fill_size_i[slice] <= SIZE_1G);
    assume_fill_owed :
    assume property (@(posedge clk_i)
        !fill_new[slice] || (fill_waiters_i[slice] != '0 &&
                             (fill_waiters_i[slice] & ~owed_q[slice]) == '0 && same_page[slice]));
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      if (miss_valid[slice] && miss_ready_i[slice]) begin
        owed_page_q[miss[slice].miss_id] <= {
          miss[slice].vpn[9+:SliceBits], miss[slice].vpn[PageBits-1:0]
        };
      end
    end
  end

  // Keep every sent miss entry in exactly one place, as the front-end assertions need it
  for (genvar entry = 0; entry < Misses; entry++) begin : gen_entry_place
    int unsigned places;

    always_comb begin
      places = 0;
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        if (dut.link_valid_q[slice] && dut.link_q[slice].miss_id == l1_miss_id_t'(entry)) begin
          places++;
        end
        if (owed_q[slice][entry]) places++;
        if (head_valid_q[slice] && head_q[slice].waiters[entry]) places++;
        if (next_valid_q[slice] && next_q[slice].waiters[entry]) places++;
      end
    end

    helper_entry_state :
    assert property (@(posedge clk_i) !rst_ni || entry_state[entry] != 2'd3);
    helper_entry_place :
    assert property (@(posedge clk_i)
        !rst_ni || places == ((entry_state[entry] == 2'(EntrySent)) ? 1 : 0));
  end

  // Tie links and owed misses to their entries
  for (genvar slice = 0; slice < Slices; slice++) begin : gen_link_view
    l1_miss_id_t link_id;
    logic [PageBits+SliceBits-1:0] link_page;
    logic head_named;
    logic next_named;
    logic head_epoch_ok;

    assign link_id = dut.link_q[slice].miss_id;
    assign link_page = {dut.link_q[slice].vpn[9+:SliceBits], dut.link_q[slice].vpn[PageBits-1:0]};
    assign head_named = head_q[slice].waiters != '0;
    assign next_named = next_q[slice].waiters != '0;
    assign head_epoch_ok = Invalidations || head_q[slice].fill.epoch == '0;

    helper_link_home :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.link_valid_q[slice] ||
        (entry_slice[link_id] == slice_id_t'(slice) && entry_page[link_id] == link_page));
    for (genvar entry = 0; entry < Misses; entry++) begin : gen_owed
      helper_owed_page :
      assert property (@(posedge clk_i)
          !rst_ni || !owed_q[slice][entry] ||
          (owed_page_q[entry] == entry_page[entry] && entry_slice[entry] == slice_id_t'(slice)));
    end
    helper_next_head :
    assert property (@(posedge clk_i) !rst_ni || !next_valid_q[slice] || head_valid_q[slice]);
    helper_fill_named :
    assert property (@(posedge clk_i)
        !rst_ni || ((!head_valid_q[slice] || (head_named && head_epoch_ok)) &&
                    (!next_valid_q[slice] || next_named)));
  end

  // Waiting requests, and the copies that they hold
  localparam int unsigned Waits = WaitEntries;
  localparam int unsigned WaitIndexWidth = $clog2(Waits);
  localparam int unsigned StateCopy = 4;
  localparam int unsigned StatePipe = 5;
  localparam int unsigned StateFill = 6;

  typedef logic [WaitIndexWidth-1:0] wait_index_t;

  logic        [  Waits-1:0][2:0] wait_state;
  logic        [  Waits-1:0]      wait_tlb;
  copy_index_t [  Waits-1:0]      wait_copy;
  logic        [L1Ports-1:0]      port_replaying;
  wait_index_t [L1Ports-1:0]      replay_pointer;

  for (genvar waiter = 0; waiter < Waits; waiter++) begin : gen_wait_view
    assign wait_state[waiter] = dut.u_resp.state_q[waiter];
    assign wait_tlb[waiter]   = int'(dut.u_resp.waiter_q[waiter].port) >= ItlbPortIndex;
    assign wait_copy[waiter]  = dut.u_resp.waiter_q[waiter].copy;
  end

  for (genvar port = 0; port < L1Ports; port++) begin : gen_port_view
    assign port_replaying[port] = dut.u_resp.s2_valid_q[port] && dut.u_resp.s2_replay_q[port];
  end

  assign replay_pointer[0] = dut.u_resp.gen_replay_pick[0].u_replay_arb.pointer_q;
  assign replay_pointer[1] = dut.u_resp.gen_replay_pick[1].u_replay_arb.pointer_q;
  assign replay_pointer[2] = dut.u_resp.gen_replay_pick[2].u_replay_arb.pointer_q;

  // Response unit invariants, as proved on the unit alone
  logic     [2:0] inv_state[Waits];
  l1_req_t        inv_req  [Waits];
  port_id_t       inv_port [Waits];

  for (genvar waiter = 0; waiter < Waits; waiter++) begin : gen_inv_view
    assign inv_state[waiter] = wait_state[waiter];
    assign inv_req[waiter]   = dut.u_resp.waiter_q[waiter].req;
    assign inv_port[waiter]  = dut.u_resp.waiter_q[waiter].port;
  end

  alp_resp_inv #(
      .lookup_req_t(alp_l1_pkg::l1_req_t),
      .Waits       (Waits)
  ) u_resp_inv (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .watch_tag_i    (WatchTag),
      .watch_pending_i(1'b0),
      .state_i        (inv_state),
      .waiter_req_i   (inv_req),
      .waiter_port_i  (inv_port),
      .s2_valid_i     (dut.u_resp.s2_valid_q),
      .s2_replay_i    (dut.u_resp.s2_replay_q),
      .s2_waiter_i    (dut.u_resp.s2_waiter_q),
      .s2_req_i       (dut.u_resp.s2_req_q),
      .rsp_valid_i    (rsp_valid),
      .rsp_i          (rsp),
      .cand_valid_i   (dut.u_resp.cand_valid_q),
      .cand_index_i   (dut.u_resp.cand_index_q)
  );

  // Count the cycles each waiter waits for its replay and each copy stays in use
  ghost_t [Waits-1:0] replay_age_q;
  ghost_t [NumTlbs-1:0][CopySlots-1:0] copy_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      replay_age_q <= '0;
      copy_age_q   <= '0;
    end else begin
      for (int unsigned waiter = 0; waiter < Waits; waiter++) begin
        replay_age_q[waiter] <=
            (wait_state[waiter] == StateCopy || wait_state[waiter] == StateFill) ?
            ghost_step(replay_age_q[waiter]) : '0;
      end
      for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
        for (int unsigned copy = 0; copy < CopySlots; copy++) begin
          copy_age_q[tlb][copy] <= dut.copy_busy[tlb][copy] ? ghost_step(copy_age_q[tlb][copy]) :
              '0;
        end
      end
    end
  end

  // Every holder of a copy took it with the fill, and is replayed in time
  for (genvar waiter = 0; waiter < Waits; waiter++) begin : gen_wait_bound
    logic [2:0] state;
    logic [1:0] port;
    wait_index_t replay_distance;
    ghost_t copy_age;

    assign state = wait_state[waiter];
    assign port = 2'(dut.u_resp.waiter_q[waiter].port);
    assign replay_distance = wait_index_t'(waiter) - replay_pointer[port];
    assign copy_age = copy_age_q[wait_tlb[waiter]][wait_copy[waiter]];

    helper_wait_state :
    assert property (@(posedge clk_i) !rst_ni || state != 3'd7);
    helper_wait_port :
    assert property (@(posedge clk_i) !rst_ni || state == '0 || int'(port) < L1Ports);
    helper_wait_fill :
    assert property (@(posedge clk_i)
        !rst_ni || state != StateFill ||
        ((Invalidations || dut.u_resp.accept_q) && replay_age_q[waiter] == '0));
    helper_wait_copy_age :
    assert property (@(posedge clk_i)
        !rst_ni || state != StateCopy || (replay_age_q[waiter] != '0 && port_replaying[port]));
    helper_copy_age :
    assert property (@(posedge clk_i)
        !rst_ni || !(state == StateCopy || state == StateFill) || replay_age_q[waiter] == copy_age);
    helper_pipe_age :
    assert property (@(posedge clk_i)
        !rst_ni || state != StatePipe || int'(copy_age) <= ReplayBound + 1);
    phase_replay :
    assert property (@(posedge clk_i)
        !rst_ni || !(state == StateCopy || state == StateFill) ||
        int'(replay_age_q[waiter]) + int'(replay_distance) <= ReplayBound);
  end

  // A replay answers from its own copy
  for (genvar port = 0; port < L1Ports; port++) begin : gen_replay_copy
    copy_index_t copy;
    wait_index_t waiter;

    assign copy   = dut.u_resp.s2_copy_q[port];
    assign waiter = dut.u_resp.s2_waiter_q[port];

    helper_replay_copy :
    assert property (@(posedge clk_i) !rst_ni || !port_replaying[port] || copy == wait_copy[waiter]);
  end

  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_copy_bound
    for (genvar copy = 0; copy < CopySlots; copy++) begin : gen_copy
      copy_in_time :
      assert property (@(posedge clk_i)
          !rst_ni || !dut.copy_busy[tlb][copy] || int'(copy_age_q[tlb][copy]) <= CopyBound);
    end
  end

  // Follow the head of every fill link. Count its held cycles, the fills of other slices taken
  // meanwhile, and the cycles that operations held it after its copies were free.
  logic any_pop;
  logic [SliceIndexWidth-1:0] fill_pointer;
  ghost_t [Slices-1:0] held_age_q;
  ghost_t [Slices-1:0] taken_q;
  ghost_t [Slices-1:0] late_q;
  ghost_t [Slices-1:0] credit_run_q;

  assign any_pop = pops != '0;
  assign fill_pointer = dut.u_fill_arb.pointer_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_age_q <= '0;
      taken_q <= '0;
      late_q <= '0;
      credit_run_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        if (head_valid_q[slice] && !pops[slice]) begin
          held_age_q[slice] <= ghost_step(held_age_q[slice]);
          taken_q[slice] <= taken_q[slice] + ghost_t'(any_pop);
          if (dut.inv_hold && int'(held_age_q[slice]) > CopyBound + int'(taken_q[slice])) begin
            late_q[slice] <= ghost_step(late_q[slice]);
          end
        end else begin
          held_age_q[slice] <= '0;
          taken_q[slice] <= '0;
          late_q[slice] <= '0;
        end
        credit_run_q[slice] <= !fill_free[slice] ? ghost_step(credit_run_q[slice]) : '0;
      end
    end
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_hold
    int unsigned distance;
    logic [NumTlbs-1:0][CopySlots:0] young;

    assign distance = (Slices == 1) ? 0 :
        int'(SliceIndexWidth'(SliceIndexWidth'(slice) - fill_pointer));

    // Copies in use that were taken while this head waited
    always_comb begin
      for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
        young[tlb] = '0;
        for (int unsigned copy = 0; copy < CopySlots; copy++) begin
          if (dut.copy_busy[tlb][copy] && copy_age_q[tlb][copy] < held_age_q[slice]) begin
            young[tlb] = young[tlb] + 1'b1;
          end
        end
      end
    end

    helper_taken_turn :
    assert property (@(posedge clk_i)
        !rst_ni || !head_valid_q[slice] || int'(taken_q[slice]) + distance <= Slices - 1);
    helper_taken_idle :
    assert property (@(posedge clk_i)
        !rst_ni || head_valid_q[slice] || (held_age_q[slice] == '0 && taken_q[slice] == '0));
    for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_young
      helper_young :
      assert property (@(posedge clk_i) !rst_ni || int'(young[tlb]) <= int'(taken_q[slice]));
    end
    helper_held_late :
    assert property (@(posedge clk_i)
        !rst_ni || int'(held_age_q[slice]) <= CopyBound + 1 + int'(taken_q[slice]) +
        int'(late_q[slice]));
    helper_late_ops :
    assert property (@(posedge clk_i) !rst_ni || int'(late_q[slice]) <= OpHold);
    helper_credit_run :
    assert property (@(posedge clk_i)
        !rst_ni || fill_free[slice] || credit_run_q[slice] <= held_age_q[slice]);

    // The head of a fill link is held for at most HoldBound cycles in a row, and the link
    // lacks a credit for at most one cycle more
    fill_held_in_time :
    assert property (@(posedge clk_i) !rst_ni || int'(held_age_q[slice]) <= HoldBound);
    fill_credit_in_time :
    assert property (@(posedge clk_i) !rst_ni || int'(credit_run_q[slice]) <= CreditStall);
  end

  // Invalidations on the channel
  if (Invalidations) begin : gen_inv
    logic   valid_q;
    logic   acked_q;
    inv_t   inv_q;
    epoch_t epoch_q;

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

    // One operation at a time, held until acknowledged and numbered one past the epoch
    // counter, which steps in the cycle the operation leaves
    assume_inv_stable :
    assume property (@(posedge clk_i) !(valid_q && inv_valid_i) || inv_i == inv_q);
    assume_inv_held :
    assume property (@(posedge clk_i) !valid_q || acked_q || inv_valid_i);
    assume_inv_number :
    assume property (@(posedge clk_i) !inv_valid_i || valid_q || inv_i.epoch == epoch_i + 1'b1);
    assume_epoch_step :
    assume property (@(posedge clk_i)
        !started_q || !rst_ni || epoch_i == epoch_q + epoch_t'(valid_q && !inv_valid_i));

    // Follow the operation from its first cycle to the acknowledgment
    localparam int unsigned PhaseLimit = 15;

    logic [3:0] phase_q;
    logic timing_ok;
    logic first_cycle;
    int unsigned op_age;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) phase_q <= 4'(PhaseLimit);
      else if (inv_valid_i && !valid_q) phase_q <= 4'd1;
      else if (phase_q != 4'(PhaseLimit)) phase_q <= phase_q + 1'b1;
    end

    assign first_cycle = inv_valid_i && !valid_q;
    assign op_age = first_cycle ? 0 : int'(phase_q);
    assign timing_ok = dut.u_epoch.seen_q == valid_q &&
        dut.u_epoch.second_q == (phase_q == 4'd1) &&
        dut.u_epoch.sweep_q == (phase_q >= 4'd2 && int'(phase_q) < AckPhase) &&
        (!dut.u_epoch.sweep_q || int'(dut.u_epoch.group_q) == int'(phase_q) - 2) &&
        dut.u_epoch.ack_q == (int'(phase_q) == AckPhase) && phase_q != '0 &&
        (valid_q ? (int'(phase_q) > AckPhase || !acked_q) :
                   (int'(phase_q) > AckPhase && !acked_q));

    helper_inv_timing :
    assert property (@(posedge clk_i) !rst_ni || !started_q || timing_ok);
    helper_op_gap :
    assert property (@(posedge clk_i) !rst_ni || !first_cycle || int'(phase_q) >= OpGap);

    // Once a head has waited out its copies, operations hold it only as often as they can
    for (genvar slice = 0; slice < Slices; slice++) begin : gen_late
      int unsigned distance;
      logic late;

      assign distance = (Slices == 1) ? 0 :
          int'(SliceIndexWidth'(SliceIndexWidth'(slice) - fill_pointer));
      assign late = int'(held_age_q[slice]) > CopyBound + int'(taken_q[slice]);

      helper_late_idle :
      assert property (@(posedge clk_i) !rst_ni || late || late_q[slice] == '0);
      helper_late_left :
      assert property (@(posedge clk_i)
          !rst_ni || !late || !head_valid_q[slice] ||
          int'(late_q[slice]) + late_holds(
          distance + 1, op_age
      ) <= OpHold);
    end
  end

  // Reach a fill held for its copies while another slice's fill waits behind it
  logic blocked_pair;

  always_comb begin
    blocked_pair = 1'b0;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned other = 0; other < Slices; other++) begin
        if (slice != other && head_valid_q[slice] && head_valid_q[other] && !any_pop &&
            !dut.inv_hold && held_age_q[other] >= 2) begin
          blocked_pair = 1'b1;
        end
      end
    end
  end

  cover_blocked_pair :
  cover property (@(posedge clk_i) rst_ni && blocked_pair);

endmodule
