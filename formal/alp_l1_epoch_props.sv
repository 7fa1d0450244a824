// L1 receipt check properties
module alp_l1_epoch_props
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter core_id_t CoreId = '0,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type l1_item_key_t = alp_l1_pkg::l1_item_key_t,
    parameter int unsigned ShadowDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation channel
    input logic   inv_valid_i,
    input inv_t   inv_i,
    input epoch_t epoch_i,

    // Receipt check
    input l1_item_key_t check_item_i,
    input epoch_t       check_epoch_i,
    input logic         check_current_i,

    // Operation followed by the proof, chosen in its first cycle
    input logic track_i
);

  localparam int unsigned StartWidth = 3;
  localparam int unsigned StartLimit = (1 << StartWidth) - 1;
  localparam int unsigned EpochRange = 1 << EpochWidth;

  typedef logic [StartWidth-1:0] start_count_t;

  // Functions read part of their structs
  /* verilator lint_off UNUSEDSIGNAL */

  // Operation reaches this core's L1
  function automatic logic reaches(inv_t op);
    return op.op == INV_TAG_POLICY || op.global_op || op.core == CoreId;
  endfunction

  // Host pages of an item's leaf
  function automatic ppn_t item_first(l1_item_key_t item);
    return item.ppn & alp_l1_ppn_mask(item.size);
  endfunction

  function automatic ppn_t item_last(l1_item_key_t item);
    return item.ppn | ~alp_l1_ppn_mask(item.size);
  endfunction

  // Item that an operation may have changed: same address space and 1 GiB region (512 GiB
  // for a leaf of that size), or a host-physical overlap for a tag-policy operation
  function automatic logic touches(inv_t op, l1_item_key_t item);
    logic same_asid;
    logic same_vmid;
    logic same_region;
    logic guest;
    same_asid = !op.asid_valid || item.global_page || item.asid == op.asid;
    same_vmid = !op.vmid_valid || item.vmid == op.vmid;
    same_region = !op.addr_valid ||
        ((item.region ^ op.vpn[VpnWidth-1:RegionLsb]) >> (item.wide_leaf ? 9 : 0)) == '0;
    guest = item.regime == REGIME_TWO || item.regime == REGIME_GONLY;
    if (op.op == INV_SFENCE_VMA) return item.regime == REGIME_SINGLE && same_asid && same_region;
    if (op.op == INV_HFENCE_VVMA) begin
      return item.regime == REGIME_TWO && same_vmid && same_asid && same_region;
    end
    if (op.op == INV_HFENCE_GVMA) return guest && same_vmid;
    if (!item.has_leaf) return 1'b1;
    return !(item_last(item) < op.hpa_first || item_first(item) > op.hpa_last);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic   valid_q;
  logic   first;
  epoch_t behind;
  logic   beyond_history;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= inv_valid_i;
  end

  assign first = inv_valid_i && !valid_q;
  assign behind = epoch_i - check_epoch_i;
  assign beyond_history = behind > epoch_t'(Cfg.InvHistory) && behind != '1;

`ifdef FORMAL
  // Follow one operation, counting later starts and completed operations
  logic tracked_q;
  inv_t op_q;
  start_count_t starts_q;
  epoch_t completed_q;
  epoch_t completed;
  epoch_t lag;
  logic item_older;
  logic missed;
  logic too_old_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q   <= 1'b0;
      starts_q    <= '0;
      completed_q <= '0;
    end else if (!tracked_q) begin
      if (first && track_i) begin
        tracked_q   <= 1'b1;
        starts_q    <= start_count_t'(1);
        completed_q <= '0;
      end
    end else begin
      completed_q <= completed;
      if (first && starts_q != start_count_t'(StartLimit)) starts_q <= starts_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracked_q && first) op_q <= inv_i;
  end

  // The epoch moves in the cycle the operation leaves the channel; stop counting at
  // half the range, where no item in the window can be older
  assign completed = (valid_q && !inv_valid_i && completed_q != epoch_t'(EpochRange / 2)) ?
      completed_q + 1'b1 : completed_q;

  // An item is older than the followed operation when it trails the epoch counter by more
  // operations than have completed since
  assign lag = behind + 1'b1;
  assign item_older = lag > completed;

  assign missed = tracked_q && reaches(
      op_q
  ) && item_older && touches(
      op_q, check_item_i
  ) && check_current_i;
  assign too_old_taken = beyond_history && check_current_i;

  l1_stale_item_dropped :
  assert property (@(posedge clk_i) !rst_ni || !missed);
  l1_old_item_dropped :
  assert property (@(posedge clk_i) !rst_ni || !too_old_taken);
`else
  // Shadow of the operations seen, newest first
  logic shadow_valid_q[ShadowDepth];
  inv_t shadow_q[ShadowDepth];
  logic [ShadowDepth-1:0] shadow_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < ShadowDepth; index++) shadow_valid_q[index] <= 1'b0;
    end else if (first) begin
      shadow_valid_q[0] <= 1'b1;
      for (int unsigned index = 1; index < ShadowDepth; index++) begin
        shadow_valid_q[index] <= shadow_valid_q[index-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first) begin
      shadow_q[0] <= inv_i;
      for (int unsigned index = 1; index < ShadowDepth; index++)
      shadow_q[index] <= shadow_q[index-1];
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < ShadowDepth; index++) begin
      shadow_hit[index] = shadow_valid_q[index] && reaches(shadow_q[index]) && alp_epoch_after(
          shadow_q[index].epoch, check_epoch_i) && touches(shadow_q[index], check_item_i);
    end
  end

  // An item that a newer operation may have missed is refused
  alp_l1_stale_item_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_current_i |-> shadow_hit == '0);

  // An item behind the history is refused
  alp_l1_old_item_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beyond_history |-> !check_current_i);

  logic unused_track;
  assign unused_track = track_i;
`endif

endmodule
