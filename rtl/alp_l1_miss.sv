// L1 miss entries and fill copies
module alp_l1_miss
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    // Taken for the common parameter list only
    /* verilator lint_off UNUSEDPARAM */
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Ports = DtlbLookupPorts,
    parameter type fill_t = alp_pkg::fill_t,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type l1_miss_key_t = alp_l1_pkg::l1_miss_key_t,
    parameter type l1_item_key_t = alp_l1_pkg::l1_item_key_t,
    parameter type l1_answer_t = alp_l1_pkg::l1_answer_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 2 merges
    input  logic         merge_valid_i  [Ports],
    input  l1_miss_key_t merge_key_i    [Ports],
    output logic         merge_hit_o    [Ports],
    output logic         merge_leaving_o[Ports],
    output miss_index_t  merge_index_o  [Ports],

    // Parked miss, merged or allocated
    input  logic         park_valid_i,
    input  l1_miss_key_t park_key_i,
    output logic         park_done_o,
    output logic         park_leaving_o,
    output miss_index_t  park_index_o,

    // Request link
    output logic         send_valid_o[L1MissPerTlb],
    output l1_miss_key_t send_key_o  [L1MissPerTlb],
    input  logic         send_take_i [L1MissPerTlb],

    // Fill at the head of the chosen receive buffer
    input  logic         [L1MissPerTlb-1:0] fill_mask_i,
    output l1_miss_key_t                    fill_key_o,
    input  logic                            fill_pop_i,
    input  logic                            fill_accept_i,
    // The epoch is checked by the core before the fill gets here
    /* verilator lint_off UNUSEDSIGNAL */
    input  fill_t                           fill_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  l1_item_key_t                    fill_item_i,
    output logic                            copy_ready_o,
    output copy_index_t                     fill_copy_o,
    input  logic         [   CopySlots-1:0] copy_busy_i,

    // Stage 2 copy reads
    input  copy_index_t read_copy_i  [Ports],
    output l1_answer_t  read_answer_o[Ports],

    // Invalidation, registered in its first cycle
    input logic inv_apply_i,
    input inv_t inv_i,
    input ppn_t inv_block_i,

    // An entry has waited StarveWaitCycles, and the hold that keeps new marks back
    output logic starving_o,
    input  logic starve_hold_i
);

  typedef enum logic [1:0] {
    MISS_FREE,
    MISS_SEND,
    MISS_SENT
  } miss_state_e;

  typedef struct packed {
    ppn_t ppn;
    vs_perm_t vs_perm;
    g_perm_t g_perm;
    pbmt_e pbmt;
    tag_attr_t tag_attr;
    fault_t fault;
    fault_t store_fault;
    logic gpa_valid;
    vpn_t gpa_vpn;
  } copy_t;

  typedef logic [MissAgeWidth-1:0] miss_age_t;
  localparam miss_age_t AgeLimit = miss_age_t'(StarveWaitCycles);
  localparam miss_age_t AgeBeforeMark = miss_age_t'(StarveWaitCycles - 1);

  miss_state_e state_q[L1MissPerTlb];
  l1_miss_key_t key_q[L1MissPerTlb];
  miss_age_t age_q[L1MissPerTlb];
  logic [L1MissPerTlb-1:0] starving;
  logic refused;
  miss_age_t refused_age;
  logic carry_valid_q;
  miss_age_t carry_age_q;

  logic [L1MissPerTlb-1:0] busy;
  logic [L1MissPerTlb-1:0] freeing;
  logic [L1MissPerTlb-1:0] allocate;
  logic [L1MissPerTlb-1:0] park_match;
  logic park_merge;
  logic fill_from_walk;

  logic [CopySlots-1:0] copy_stale_q;
  copy_t copy_q[CopySlots];
  l1_item_key_t copy_item_q[CopySlots];
  logic copy_write;
  logic [CopySlots-1:0] copy_overlap;

  // Same page and walk, and the entry can serve the request
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic can_merge(l1_miss_key_t entry, l1_miss_key_t request);
    return entry.vpn == request.vpn && alp_l1_walk_ctx(entry.ctx) == alp_l1_walk_ctx(request.ctx) &&
        (!alp_l1_is_store(request.access) || alp_l1_store_serves(entry, request)) &&
        (!request.walk_required || entry.walk_required);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A miss joining an entry that its fill leaves this cycle is answered by that fill
  always_comb begin
    for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
      busy[index] = state_q[index] != MISS_FREE;
      freeing[index] = fill_pop_i && fill_mask_i[index];
    end
  end

  // Merge stage 2 misses into entries in flight
  for (genvar port = 0; port < Ports; port++) begin : gen_merge
    logic [L1MissPerTlb-1:0] mergeable;
    always_comb begin
      for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
        mergeable[index] = can_merge(key_q[index], merge_key_i[port]);
      end
    end

    always_comb begin
      merge_hit_o[port] = merge_valid_i[port] && (busy & mergeable) != '0;
      merge_leaving_o[port] = 1'b0;
      merge_index_o[port] = '0;
      for (int index = L1MissPerTlb - 1; index >= 0; index--) begin
        if (busy[index] && mergeable[index]) begin
          merge_leaving_o[port] = freeing[index];
          merge_index_o[port]   = miss_index_t'(index);
        end
      end
    end
  end

  // Merge the parked miss, else allocate the lowest free entry
  always_comb begin
    park_merge = 1'b0;
    park_leaving_o = 1'b0;
    park_index_o = '0;
    allocate = '0;
    for (int index = L1MissPerTlb - 1; index >= 0; index--) begin
      park_match[index] = busy[index] && can_merge(key_q[index], park_key_i);
      if (park_match[index]) begin
        park_merge = 1'b1;
        park_leaving_o = freeing[index];
        park_index_o = miss_index_t'(index);
      end
    end
    if (!park_merge) begin
      for (int index = L1MissPerTlb - 1; index >= 0; index--) begin
        if (!busy[index] || freeing[index]) park_index_o = miss_index_t'(index);
      end
      if (park_valid_i && (!busy[park_index_o] || freeing[park_index_o])) begin
        allocate[park_index_o] = 1'b1;
      end
    end
    park_done_o = park_valid_i && (park_merge || allocate != '0);
  end

  // Offer new and waiting misses to the link
  always_comb begin
    for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
      send_valid_o[index] = state_q[index] == MISS_SEND || allocate[index];
      send_key_o[index]   = allocate[index] ? park_key_i : key_q[index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
        state_q[index] <= MISS_FREE;
      end
    end else begin
      for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
        if (allocate[index]) begin
          state_q[index] <= send_take_i[index] ? MISS_SENT : MISS_SEND;
        end else if (freeing[index]) begin
          state_q[index] <= MISS_FREE;
        end else if (state_q[index] == MISS_SEND && send_take_i[index]) begin
          state_q[index] <= MISS_SENT;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
      if (allocate[index]) key_q[index] <= park_key_i;
    end
  end

  // Take the oldest age among the entries of a refused fill
  assign refused = fill_pop_i && !fill_accept_i && fill_mask_i != '0;

  always_comb begin
    refused_age = '0;
    for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
      if (fill_mask_i[index] && age_q[index] > refused_age) refused_age = age_q[index];
    end
  end

  // A refused fill sends its waiters back to park, and their miss comes back in a new entry.
  // Carry the age over to the next parked miss, so that a walk whose fill keeps being
  // refused still reaches the mark.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_valid_q <= 1'b0;
      carry_age_q   <= '0;
    end else if (refused) begin
      carry_valid_q <= 1'b1;
      carry_age_q   <= refused_age;
    end else if (park_done_o) begin
      carry_valid_q <= 1'b0;
      carry_age_q   <= '0;
    end
  end

  // Count the cycles each entry waits, up to the starving mark. An entry stops one short of
  // the mark while the controller holds an operation, so that a hold ends once the waiters
  // that began it are served.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < L1MissPerTlb; index++) age_q[index] <= '0;
    end else begin
      for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
        if (allocate[index]) begin
          age_q[index] <= carry_valid_q ? carry_age_q : '0;
        end else if (busy[index] && age_q[index] != AgeLimit &&
                     !(starve_hold_i && age_q[index] == AgeBeforeMark)) begin
          age_q[index] <= age_q[index] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
      starving[index] = busy[index] && age_q[index] == AgeLimit;
    end
  end

  // Stay starving between a refused fill and its replayed miss
  assign starving_o = starving != '0 || (carry_valid_q && carry_age_q == AgeLimit);

  // Pick the lowest waiting entry as the fill's representative
  always_comb begin
    fill_key_o = key_q[0];
    for (int index = L1MissPerTlb - 1; index >= 0; index--) begin
      if (fill_mask_i[index]) fill_key_o = key_q[index];
    end
    fill_from_walk = 1'b0;
    for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
      if (fill_mask_i[index] && key_q[index].walk_required) fill_from_walk = 1'b1;
    end
  end

  // Keep a copy of every current fill for its waiters
  always_comb begin
    fill_copy_o = '0;
    for (int index = CopySlots - 1; index >= 0; index--) begin
      if (!copy_busy_i[index]) fill_copy_o = copy_index_t'(index);
    end
  end

  // Mark copies that an operation covers
  always_comb begin
    for (int unsigned index = 0; index < CopySlots; index++) begin
      copy_overlap[index] = alp_l1_overlaps(inv_i, copy_item_q[index], inv_block_i);
    end
  end

  assign copy_ready_o = copy_busy_i != '1;
  // Write the copy whatever the receipt check says, because a fill that fails it leaves
  // the copy unreferenced; this keeps the check off the copy registers.
  assign copy_write   = fill_pop_i && fill_mask_i != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_stale_q <= '0;
    end else begin
      for (int unsigned index = 0; index < CopySlots; index++) begin
        if (copy_write && fill_copy_o == copy_index_t'(index)) begin
          copy_stale_q[index] <= 1'b0;
        end else if (inv_apply_i && copy_busy_i[index] && copy_overlap[index]) begin
          copy_stale_q[index] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_write) begin
      copy_q[fill_copy_o].ppn <= fill_i.entry.ppn;
      copy_q[fill_copy_o].vs_perm <= fill_i.entry.vs_perm;
      copy_q[fill_copy_o].g_perm <= fill_i.entry.g_perm;
      copy_q[fill_copy_o].pbmt <= fill_i.entry.pbmt;
      copy_q[fill_copy_o].tag_attr <= fill_i.entry.tag_attr;
      copy_q[fill_copy_o].fault <= fill_i.fault;
      copy_q[fill_copy_o].store_fault <= fill_i.store_fault;
      copy_q[fill_copy_o].gpa_valid <= fill_from_walk;
      copy_q[fill_copy_o].gpa_vpn <= fill_i.gpa_vpn;
      copy_item_q[fill_copy_o] <= fill_item_i;
    end
  end

  // Answer replays from their copy
  for (genvar port = 0; port < Ports; port++) begin : gen_read
    copy_t copy;
    assign copy = copy_q[read_copy_i[port]];
    always_comb begin
      read_answer_o[port] = '0;
      read_answer_o[port].hit = 1'b1;
      read_answer_o[port].stale = copy_stale_q[read_copy_i[port]];
      read_answer_o[port].ppn = copy.ppn;
      read_answer_o[port].size = SIZE_4K;
      read_answer_o[port].vs_perm = copy.vs_perm;
      read_answer_o[port].g_perm = copy.g_perm;
      read_answer_o[port].pbmt = copy.pbmt;
      read_answer_o[port].tag_attr = copy.tag_attr;
      read_answer_o[port].fault = copy.fault;
      read_answer_o[port].store_fault = copy.store_fault;
      read_answer_o[port].gpa_valid = copy.gpa_valid;
      read_answer_o[port].gpa_vpn = copy.gpa_vpn;
    end
  end

`ifndef SYNTHESIS
  // A miss entry is never held twice
  for (genvar index = 0; index < L1MissPerTlb; index++) begin : gen_entry_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     allocate[index] |-> !busy[index] || freeing[index]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     freeing[index] |-> state_q[index] == MISS_SENT);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     send_take_i[index] |-> send_valid_o[index]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(allocate));
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_write |-> copy_ready_o);

  // The count stops at the mark, and a new miss starts from zero unless it takes a carry
  for (genvar index = 0; index < L1MissPerTlb; index++) begin : gen_age_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) age_q[index] <= AgeLimit);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     allocate[index] && !carry_valid_q |=> age_q[index] == '0);
  end
`endif

endmodule
