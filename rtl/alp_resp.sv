// Fault and response unit
module alp_resp
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter type l1_req_t = alp_l1_pkg::l1_req_t,
    parameter type l1_miss_key_t = alp_l1_pkg::l1_miss_key_t,
    parameter type l1_answer_t = alp_l1_pkg::l1_answer_t
) (
    input logic clk_i,
    // The lookup readies and the assertions read the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Core lookup ports, DTLB ports first
    input  logic        req_valid_i[L1Ports],
    input  lookup_req_t req_i      [L1Ports],
    output logic        req_ready_o[L1Ports],
    output logic        rsp_valid_o[L1Ports],
    output lookup_rsp_t rsp_o      [L1Ports],

    // Stage 1 compare of new requests
    output logic lookup_valid_o[L1Ports],

    // Stage 2 translations and merges
    output logic         replay_o       [L1Ports],
    output copy_index_t  copy_o         [L1Ports],
    input  l1_answer_t   answer_i       [L1Ports],
    output logic         merge_valid_o  [L1Ports],
    output l1_miss_key_t merge_key_o    [L1Ports],
    input  logic         merge_hit_i    [L1Ports],
    input  logic         merge_leaving_i[L1Ports],
    input  miss_index_t  merge_index_i  [L1Ports],

    // Parked misses, one candidate per TLB
    output logic         park_valid_o  [NumTlbs],
    output l1_miss_key_t park_key_o    [NumTlbs],
    input  logic         park_done_i   [NumTlbs],
    input  logic         park_leaving_i[NumTlbs],
    input  miss_index_t  park_index_i  [NumTlbs],

    // Fill answers
    input  logic                           fill_pop_i,
    input  logic        [L1MissPerTlb-1:0] fill_mask_i  [NumTlbs],
    input  logic                           fill_accept_i,
    input  copy_index_t                    fill_copy_i  [NumTlbs],
    output logic        [   CopySlots-1:0] copy_busy_o  [NumTlbs],

    // Events
    output logic hit_o [L1Ports],
    output logic miss_o[L1Ports],

    // A waiter has waited StarveWaitCycles for its fill, and the hold that keeps new marks back
    output logic starving_o,
    input  logic starve_hold_i
);

  localparam int unsigned Waits = Cfg.RespWaitEntries;
  localparam int unsigned WaitIndexWidth = $clog2(Waits);
  localparam int unsigned WaitCountWidth = $clog2(Waits + 1);
  localparam int unsigned Sv39Bits = 39;
  localparam int unsigned Sv48Bits = 48;
  localparam int unsigned Sv39x4Bits = 41;
  localparam int unsigned Sv48x4Bits = 50;

  typedef logic [WaitIndexWidth-1:0] wait_index_t;
  typedef logic [WaitCountWidth-1:0] wait_count_t;
  typedef logic [MissAgeWidth-1:0] wait_age_t;
  localparam wait_age_t AgeLimit = wait_age_t'(StarveWaitCycles);
  localparam wait_age_t AgeBeforeMark = wait_age_t'(StarveWaitCycles - 1);

  typedef enum logic [2:0] {
    WAIT_FREE,
    WAIT_PARK,
    WAIT_CAND,
    WAIT_MISS,
    WAIT_COPY,
    WAIT_PIPE,
    WAIT_FILL
  } wait_state_e;

  typedef struct packed {
    l1_req_t req;
    port_id_t port;
    logic walk_required;
    miss_index_t miss;
    copy_index_t copy;
  } waiter_t;

  wait_state_e state_q[Waits];
  wait_state_e state_d[Waits];
  wait_age_t age_q[Waits];
  logic [Waits-1:0] starving;
  logic accept_q;
  waiter_t waiter_q[Waits];
  waiter_t waiter_d[Waits];

  // Stage 2 registers
  logic s2_valid_q[L1Ports];
  logic s2_replay_q[L1Ports];
  wait_index_t s2_waiter_q[L1Ports];
  copy_index_t s2_copy_q[L1Ports];
  l1_req_t s2_req_q[L1Ports];
  fault_e s2_range_q[L1Ports];

  // Stage 1 choices
  logic replay_avail[L1Ports];
  wait_index_t replay_index[L1Ports];
  logic room[L1Ports];
  logic accept[L1Ports];
  wait_count_t free_count;
  wait_count_t pending_count;

  // Stage 2 outcomes
  logic respond[L1Ports];
  logic need_miss[L1Ports];
  logic miss_walk[L1Ports];
  logic parks[L1Ports];
  lookup_rsp_t rsp_d[L1Ports];
  logic need_waiter[L1Ports];
  wait_index_t new_waiter[L1Ports];
  logic waiter_found[L1Ports];

  // Park candidates
  logic cand_valid_q[NumTlbs];
  wait_index_t cand_index_q[NumTlbs];
  l1_miss_key_t cand_key_q[NumTlbs];
  logic cand_load[NumTlbs];
  logic park_avail[NumTlbs];
  wait_index_t park_pick[NumTlbs];
  logic cand_from_stage[NumTlbs];
  port_id_t cand_port[NumTlbs];

  // TLB of a port, zero for the DTLB
  function automatic logic tlb_of(port_id_t port);
    return int'(port) >= ItlbPortIndex;
  endfunction

  // Miss as a miss entry holds it, the tag stays with the waiter
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic l1_miss_key_t key_of(l1_req_t req, logic walk_required);
    l1_miss_key_t key;
    key.vpn = req.vaddr[XlenWidth-1:PageOffsetWidth];
    key.access = req.access;
    key.hlvx = req.hlvx;
    key.walk_required = walk_required;
    key.ctx = req.ctx;
    key.slice = alp_slice_of(key.vpn, Cfg.NumSlices);
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Canonical form and address range of a new request
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fault_e range_fault(lookup_req_t req);
    vaddr_t vaddr;
    atp_mode_t mode;
    regime_e regime;
    vaddr  = req.vaddr;
    regime = alp_regime(req.ctx);
    case (regime)
      REGIME_BARE: return (vaddr[XlenWidth-1:PaWidth] != '0) ? FAULT_ACCESS : FAULT_NONE;
      REGIME_GONLY: begin
        case (req.ctx.hgatp_mode)
          AtpSv39: return (vaddr[XlenWidth-1:Sv39x4Bits] != '0) ? FAULT_GUEST : FAULT_NONE;
          AtpSv48: return (vaddr[XlenWidth-1:Sv48x4Bits] != '0) ? FAULT_GUEST : FAULT_NONE;
          default: return (vaddr[XlenWidth-1:PaWidth] != '0) ? FAULT_ACCESS : FAULT_NONE;
        endcase
      end
      default: begin
        mode = (regime == REGIME_TWO) ? req.ctx.vsatp_mode : req.ctx.satp_mode;
        if (mode == AtpSv48) begin
          return (&vaddr[XlenWidth-1:Sv48Bits-1] || ~|vaddr[XlenWidth-1:Sv48Bits-1]) ?
              FAULT_NONE : FAULT_PAGE;
        end
        return (&vaddr[XlenWidth-1:Sv39Bits-1] || ~|vaddr[XlenWidth-1:Sv39Bits-1]) ?
            FAULT_NONE : FAULT_PAGE;
      end
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Count free waiters and new lookups that may still need one
  always_comb begin
    free_count = '0;
    for (int unsigned index = 0; index < Waits; index++) begin
      if (state_q[index] == WAIT_FREE) free_count = free_count + 1'b1;
    end
    pending_count = '0;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (s2_valid_q[port] && !s2_replay_q[port]) pending_count = pending_count + 1'b1;
    end
  end

  // Pick a replay per port, ahead of new requests. A waiter of last cycle's current fill
  // replays at once, so the registered receipt check costs no cycle.
  for (genvar port = 0; port < L1Ports; port++) begin : gen_replay_pick
    logic [Waits-1:0] request;
    always_comb begin
      for (int unsigned index = 0; index < Waits; index++) begin
        request[index] = (state_q[index] == WAIT_COPY || (state_q[index] == WAIT_FILL && accept_q)) &&
            waiter_q[index].port == port_id_t'(port);
      end
    end

    alp_l1_rr_arb #(
        .Cfg  (Cfg),
        .Width(Waits)
    ) u_replay_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(request),
        .take_i(1'b1),
        .valid_o(replay_avail[port]),
        // Only the index of the grant is needed
        /* verilator lint_off PINCONNECTEMPTY */
        .grant_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .grant_index_o(replay_index[port])
    );
  end

  // Accept requests only while every lookup in flight could still wait; all ports see
  // the same condition so that none of them starves when the buffer runs low.
  always_comb begin
    wait_count_t takers;
    takers = pending_count;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (!replay_avail[port]) takers = takers + 1'b1;
    end
    for (int unsigned port = 0; port < L1Ports; port++) begin
      room[port] = !replay_avail[port] && free_count >= takers;
      accept[port] = req_valid_i[port] && room[port];
      lookup_valid_o[port] = accept[port];
    end
  end

  // Refuse lookups while in reset
  for (genvar port = 0; port < L1Ports; port++) begin : gen_ready
    assign req_ready_o[port] = rst_ni && room[port];
  end

  // Stage 1 to stage 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < L1Ports; port++) begin
        s2_valid_q[port]  <= 1'b0;
        s2_replay_q[port] <= 1'b0;
      end
    end else begin
      for (int unsigned port = 0; port < L1Ports; port++) begin
        s2_valid_q[port]  <= accept[port] || replay_avail[port];
        s2_replay_q[port] <= replay_avail[port];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (replay_avail[port]) begin
        s2_waiter_q[port] <= replay_index[port];
        s2_copy_q[port] <= waiter_q[replay_index[port]].copy;
        s2_req_q[port] <= waiter_q[replay_index[port]].req;
        s2_range_q[port] <= FAULT_NONE;
      end else if (accept[port]) begin
        s2_req_q[port]   <= alp_l1_pack_req(req_i[port]);
        s2_range_q[port] <= range_fault(req_i[port]);
      end
    end
  end

  // Check each lookup against its translation, stage 2
  for (genvar port = 0; port < L1Ports; port++) begin : gen_check
    l1_req_t req;
    assign req = s2_req_q[port];

    alp_resp_check #(
        .Cfg(Cfg),
        .lookup_req_t(lookup_req_t),
        .lookup_rsp_t(lookup_rsp_t),
        .l1_answer_t(l1_answer_t)
    ) u_check (
        .req_i(alp_l1_unpack_req(req)),
        .range_i(s2_range_q[port]),
        .replay_i(s2_replay_q[port]),
        .answer_i(answer_i[port]),
        .respond_o(respond[port]),
        .need_miss_o(need_miss[port]),
        .walk_required_o(miss_walk[port]),
        .rsp_o(rsp_d[port])
    );

    // Offer a miss to the entries in flight
    assign merge_valid_o[port] = s2_valid_q[port] && need_miss[port];
    assign merge_key_o[port] = key_of(req, miss_walk[port]);

    assign parks[port] = s2_valid_q[port] && need_miss[port] && !merge_hit_i[port];
    assign need_waiter[port] = s2_valid_q[port] && !s2_replay_q[port] && need_miss[port];
    assign replay_o[port] = s2_replay_q[port];
    assign copy_o[port] = s2_copy_q[port];
  end

  // Lowest and highest set bit of a vector, one-hot, through prefix ORs
  function automatic logic [Waits-1:0] lowest_of(logic [Waits-1:0] vector);
    logic [Waits-1:0] below;
    below = vector;
    for (int unsigned step = 1; step < Waits; step = step * 2) below = below | (below << step);
    return vector & ~(below << 1);
  endfunction

  function automatic logic [Waits-1:0] highest_of(logic [Waits-1:0] vector);
    logic [Waits-1:0] above;
    above = vector;
    for (int unsigned step = 1; step < Waits; step = step * 2) above = above | (above >> step);
    return vector & ~(above >> 1);
  endfunction

  function automatic wait_index_t index_of(logic [Waits-1:0] one_hot);
    wait_index_t index;
    index = '0;
    for (int unsigned bit_index = 0; bit_index < Waits; bit_index++) begin
      if (one_hot[bit_index]) index = index | wait_index_t'(bit_index);
    end
    return index;
  endfunction

  // Reserve a free waiter for every new lookup in stage 2, so that the late miss decision
  // selects only the state and never the payload write. The first data port takes the
  // lowest free waiter and the second the highest, and the instruction port takes one of
  // those that is left over, else the one above the lowest. No chain runs across the ports.
  always_comb begin
    logic [Waits-1:0] free;
    logic [Waits-1:0] lowest;
    logic [Waits-1:0] highest;
    logic [Waits-1:0] second;
    logic [Waits-1:0] chosen[L1Ports];
    logic first_taking;
    logic second_taking;
    for (int unsigned index = 0; index < Waits; index++) begin
      free[index] = state_q[index] == WAIT_FREE;
    end
    first_taking = s2_valid_q[0] && !s2_replay_q[0];
    second_taking = s2_valid_q[1] && !s2_replay_q[1];
    lowest = lowest_of(free);
    highest = highest_of(free);
    second = lowest_of(free & ~lowest);
    chosen[0] = lowest;
    chosen[1] = highest;
    chosen[2] = !first_taking ? lowest : !second_taking ? highest : second;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      new_waiter[port]   = index_of(chosen[port]);
      waiter_found[port] = chosen[port] != '0;
    end
  end

  // Choose the next parked miss of each TLB
  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_park_pick
    logic [Waits-1:0] request;
    always_comb begin
      for (int unsigned index = 0; index < Waits; index++) begin
        request[index] = state_q[index] == WAIT_PARK && tlb_of(waiter_q[index].port) == tlb;
      end
    end

    alp_l1_rr_arb #(
        .Cfg  (Cfg),
        .Width(Waits)
    ) u_park_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .request_i(request),
        .take_i(cand_load[tlb]),
        .valid_o(park_avail[tlb]),
        // Only the index of the grant is needed
        /* verilator lint_off PINCONNECTEMPTY */
        .grant_o(),
        /* verilator lint_on PINCONNECTEMPTY */
        .grant_index_o(park_pick[tlb])
    );

    // Without an older parked miss, a miss parking now on the first port of the TLB
    // goes straight in; the other ports park and are picked up a cycle later
    localparam int unsigned FirstPort = (tlb == ItlbIndex) ? ItlbPortIndex : 0;
    l1_miss_key_t stage_key;
    wait_index_t  stage_index;
    always_comb begin
      cand_load[tlb] = !cand_valid_q[tlb] || park_done_i[tlb];
      cand_from_stage[tlb] = parks[FirstPort] && !park_avail[tlb];
      cand_port[tlb] = port_id_t'(FirstPort);
      stage_key = merge_key_o[FirstPort];
      stage_index = s2_replay_q[FirstPort] ? s2_waiter_q[FirstPort] : new_waiter[FirstPort];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_valid_q[tlb] <= 1'b0;
        cand_index_q[tlb] <= '0;
      end else if (cand_load[tlb]) begin
        cand_valid_q[tlb] <= park_avail[tlb] || cand_from_stage[tlb];
        cand_index_q[tlb] <= park_avail[tlb] ? park_pick[tlb] : stage_index;
      end
    end

    // Build the candidate from the parked waiter or the stage 2 miss
    l1_miss_key_t park_key;
    l1_miss_key_t next_key;
    assign park_key = key_of(waiter_q[park_pick[tlb]].req, waiter_q[park_pick[tlb]].walk_required);
    assign next_key = park_avail[tlb] ? park_key : stage_key;

    always_ff @(posedge clk_i) begin
      if (cand_load[tlb]) cand_key_q[tlb] <= next_key;
    end

    assign park_valid_o[tlb] = cand_valid_q[tlb];
    assign park_key_o[tlb]   = cand_key_q[tlb];
  end

  // Move every waiter along
  always_comb begin
    for (int unsigned index = 0; index < Waits; index++) begin
      state_d[index]  = state_q[index];
      waiter_d[index] = waiter_q[index];
    end

    // Answer or re-send the waiters of last cycle's fill. The receipt check is taken from a
    // register to keep it off the waiter state, so the waiters of a fill spend one cycle in
    // WAIT_FILL, from which they may already replay.
    for (int unsigned index = 0; index < Waits; index++) begin
      if (state_q[index] == WAIT_FILL) state_d[index] = accept_q ? WAIT_COPY : WAIT_PARK;
    end

    // Take the waiters of a popped fill
    for (int unsigned index = 0; index < Waits; index++) begin
      logic tlb;
      tlb = tlb_of(waiter_q[index].port);
      if (state_q[index] == WAIT_MISS && fill_pop_i && fill_mask_i[tlb][waiter_q[index].miss]) begin
        state_d[index] = WAIT_FILL;
        waiter_d[index].copy = fill_copy_i[tlb];
      end
    end

    // Replays entering stage 1
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (replay_avail[port]) state_d[replay_index[port]] = WAIT_PIPE;
    end

    // Parked misses placed on an entry, and new candidates
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      if (cand_valid_q[tlb] && park_done_i[tlb]) begin
        state_d[cand_index_q[tlb]] = park_leaving_i[tlb] ? WAIT_FILL : WAIT_MISS;
        waiter_d[cand_index_q[tlb]].miss = park_index_i[tlb];
        waiter_d[cand_index_q[tlb]].copy = fill_copy_i[tlb];
      end
      if (cand_load[tlb] && park_avail[tlb]) state_d[park_pick[tlb]] = WAIT_CAND;
    end

    // Stage 2 outcomes
    for (int unsigned port = 0; port < L1Ports; port++) begin
      wait_index_t target;
      wait_state_e wait_state;
      logic tlb;
      tlb = tlb_of(port_id_t'(port));
      target = s2_replay_q[port] ? s2_waiter_q[port] : new_waiter[port];
      if (merge_hit_i[port] && merge_leaving_i[port]) begin
        wait_state = WAIT_FILL;
      end else if (merge_hit_i[port]) begin
        wait_state = WAIT_MISS;
      end else if (cand_load[tlb] && cand_from_stage[tlb] && cand_port[tlb] == port_id_t'(port)) begin
        wait_state = WAIT_CAND;
      end else begin
        wait_state = WAIT_PARK;
      end
      if (s2_valid_q[port]) begin
        waiter_d[target].req = s2_req_q[port];
        waiter_d[target].port = port_id_t'(port);
        waiter_d[target].walk_required = miss_walk[port];
        waiter_d[target].miss = merge_index_i[port];
        waiter_d[target].copy = fill_copy_i[tlb];
      end
      if (s2_valid_q[port] && s2_replay_q[port] && respond[port]) begin
        state_d[target] = WAIT_FREE;
      end else if (s2_valid_q[port] && need_miss[port]) begin
        state_d[target] = wait_state;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Waits; index++) begin
        state_q[index] <= WAIT_FREE;
      end
      accept_q <= 1'b0;
    end else begin
      accept_q <= fill_pop_i && fill_accept_i;
      for (int unsigned index = 0; index < Waits; index++) begin
        state_q[index] <= state_d[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Waits; index++) begin
      waiter_q[index] <= waiter_d[index];
    end
  end

  // Count the cycles each waiter spends before its answer, up to the starving mark. A waiter
  // stops one short of the mark while the controller holds an operation, so that a hold ends
  // once the waiters that began it are answered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Waits; index++) age_q[index] <= '0;
    end else begin
      for (int unsigned index = 0; index < Waits; index++) begin
        if (state_q[index] == WAIT_FREE) begin
          age_q[index] <= '0;
        end else if (age_q[index] != AgeLimit &&
                     !(starve_hold_i && age_q[index] == AgeBeforeMark)) begin
          age_q[index] <= age_q[index] + 1'b1;
        end
      end
    end
  end

  // Flag a waiter at the mark until it is answered. A miss parked behind busy miss entries
  // ages here before any entry of its own does, so the entry ages alone would miss it. A
  // waiter stays flagged while it holds its fill copy, because an operation let go as soon
  // as the fill is taken marks the copies of the later replays stale and sends them back to
  // park.
  always_comb begin
    for (int unsigned index = 0; index < Waits; index++) begin
      starving[index] = age_q[index] == AgeLimit && state_q[index] != WAIT_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) starving_o <= 1'b0;
    else starving_o <= starving != '0;
  end

  // Copies still referenced by a waiter
  always_comb begin
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      copy_busy_o[tlb] = '0;
      for (int unsigned index = 0; index < Waits; index++) begin
        logic holds_copy;
        holds_copy = state_q[index] == WAIT_COPY || state_q[index] == WAIT_PIPE ||
            state_q[index] == WAIT_FILL;
        if (holds_copy && tlb_of(waiter_q[index].port) == 1'(tlb)) begin
          copy_busy_o[tlb][waiter_q[index].copy] = 1'b1;
        end
      end
    end
  end

  // Register responses and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < L1Ports; port++) begin
        rsp_valid_o[port] <= 1'b0;
        hit_o[port] <= 1'b0;
        miss_o[port] <= 1'b0;
      end
    end else begin
      for (int unsigned port = 0; port < L1Ports; port++) begin
        rsp_valid_o[port] <= s2_valid_q[port] && respond[port];
        hit_o[port] <= s2_valid_q[port] && !s2_replay_q[port] && respond[port] &&
            answer_i[port].hit && s2_range_q[port] == FAULT_NONE;
        miss_o[port] <= need_waiter[port];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (s2_valid_q[port] && respond[port]) rsp_o[port] <= rsp_d[port];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Waits >= L1Ports)
    else $fatal(1, "alp_resp: needs at least %0d waiting entries", L1Ports);
    assert (L1Ports == 3)
    else $fatal(1, "alp_resp: the waiter reservation is written for three ports");
  end

  // New lookups of one cycle never share a waiter
  for (genvar port = 0; port < L1Ports; port++) begin : gen_reserve_check
    for (genvar other = port + 1; other < L1Ports; other++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       need_waiter[port] && need_waiter[other] |->
                       new_waiter[port] != new_waiter[other]);
    end
  end

  // Exactly one response per outstanding tag
  logic [(1<<ReqTagWidth)-1:0] outstanding_q;
  logic [(1<<ReqTagWidth)-1:0] outstanding_left;
  logic [(1<<ReqTagWidth)-1:0] outstanding_d;
  always_comb begin
    outstanding_left = outstanding_q;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (rsp_valid_o[port]) outstanding_left[rsp_o[port].tag] = 1'b0;
    end
    outstanding_d = outstanding_left;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (accept[port]) outstanding_d[req_i[port].tag] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  for (genvar port = 0; port < L1Ports; port++) begin : gen_tag_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     accept[port] |-> !outstanding_left[req_i[port].tag]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rsp_valid_o[port] |-> outstanding_q[rsp_o[port].tag]);
    for (genvar other = port + 1; other < L1Ports; other++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       rsp_valid_o[port] && rsp_valid_o[other] |->
                       rsp_o[port].tag != rsp_o[other].tag);
    end
  end

  for (genvar port = 0; port < L1Ports; port++) begin : gen_port_check
    logic refused_q;
    lookup_req_t refused_req_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        refused_q <= 1'b0;
      end else begin
        refused_q <= req_valid_i[port] && !room[port];
      end
    end
    always_ff @(posedge clk_i) refused_req_q <= req_i[port];
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     refused_q |-> req_valid_i[port] && req_i[port] == refused_req_q);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     need_waiter[port] |-> waiter_found[port]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     s2_valid_q[port] |-> respond[port] != need_miss[port]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     s2_valid_q[port] && s2_replay_q[port] |-> state_q[s2_waiter_q[port]] == WAIT_PIPE);
  end

  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_cand_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     cand_valid_q[tlb] |-> state_q[cand_index_q[tlb]] == WAIT_CAND);
  end
`endif

endmodule
