// Slice invalidation proof harness
module alp_l2_way_fv
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type inv_t = alp_pkg::inv_t,
    parameter int unsigned Sets = 4,
    parameter int unsigned MissEntries = 2,
    parameter int unsigned SuperEntries = 2,
    localparam int unsigned NumCores = 2,
    localparam int unsigned PageBits = 6,
    localparam int unsigned HostBits = 3,
    localparam int unsigned MissIndexWidth = $clog2(MissEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Misses, built from a few free bits each
    input logic                       req_load_i  [NumCores],
    input l1_miss_id_t                req_miss_i  [NumCores],
    input logic        [PageBits-1:0] req_page_i  [NumCores],
    input access_e                    req_access_i[NumCores],
    input logic                       req_walk_i  [NumCores],
    input logic                       req_virt_i  [NumCores],
    input logic                       req_bare_i  [NumCores],
    input logic                       req_asid_i  [NumCores],
    input logic                       req_vmid_i  [NumCores],
    input logic                       fill_ready_i[NumCores],

    // Walk results
    input logic                            walk_ready_i,
    input logic                            result_load_i,
    input logic       [MissIndexWidth-1:0] result_miss_i,
    input page_size_e                      result_size_i,
    input page_size_e                      result_leaf_i,
    input logic                            result_global_i,
    input logic       [      HostBits-1:0] result_ppn_i,
    input logic       [      HostBits-1:0] result_gpa_i,
    input logic                            result_wide_i,
    input logic                            result_fault_i,
    input logic                            result_ahead_i,
    input logic       [               1:0] result_behind_i,

    // Operations
    input logic                   inv_load_i,
    input logic                   inv_leave_i,
    input inv_op_e                inv_op_i,
    input logic                   inv_addr_i,
    input logic                   inv_asid_valid_i,
    input logic                   inv_vmid_valid_i,
    input logic    [PageBits-1:0] inv_page_i,
    input logic                   inv_asid_i,
    input logic                   inv_vmid_i,
    input logic    [HostBits-1:0] inv_first_i,
    input logic    [HostBits-1:0] inv_last_i,
    input logic                   inv_full_i,

    // Operation that the receipt check follows after it leaves
    input logic follow_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, NumCores);
    cfg.L2Sets = Sets;
    cfg.SliceMissEntries = MissEntries;
    cfg.SuperEntries = SuperEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();

  // Page numbers that differ in the set index, a stored page bit and each leaf region
  function automatic vpn_t page_of(logic [PageBits-1:0] code);
    vpn_t vpn;
    vpn = '0;
    vpn[0] = code[0];
    vpn[1] = code[1];
    vpn[4] = code[2];
    vpn[9] = code[3];
    vpn[18] = code[4];
    vpn[27] = code[5];
    return vpn;
  endfunction

  function automatic ppn_t host_of(logic [HostBits-1:0] code);
    ppn_t ppn;
    ppn = '0;
    ppn[0] = code[0];
    ppn[4] = code[1];
    ppn[9] = code[2];
    return ppn;
  endfunction

  function automatic vpn_t guest_of(logic [HostBits-1:0] code);
    vpn_t vpn;
    vpn = '0;
    vpn[0] = code[0];
    vpn[18] = code[1];
    vpn[27] = code[2];
    return vpn;
  endfunction

  // Build a miss of the core's own link
  function automatic miss_req_t miss_of(
      int unsigned core, l1_miss_id_t miss, logic [PageBits-1:0] page, access_e access,
      logic walk_required, logic virt, logic bare, logic asid, logic vmid);
    miss_req_t request;
    request = '0;
    request.core = core_id_t'(core);
    request.miss_id = miss;
    request.vpn = page_of(page);
    request.access = access;
    request.walk_required = walk_required;
    request.ctx.priv = PRIV_S;
    request.ctx.virt = virt;
    request.ctx.satp_mode = bare ? AtpBare : AtpSv39;
    request.ctx.vsatp_mode = bare ? AtpBare : AtpSv39;
    request.ctx.hgatp_mode = AtpSv39;
    request.ctx.satp_asid = asid_t'(asid);
    request.ctx.vsatp_asid = asid_t'(asid);
    request.ctx.hgatp_vmid = vmid_t'(vmid);
    return request;
  endfunction

  // Request-link receive buffers, one miss each
  logic      req_valid_q[NumCores];
  miss_req_t req_q      [NumCores];
  logic      req_pop    [NumCores];

  for (genvar core = 0; core < NumCores; core++) begin : gen_link
    logic free;

    assign free = !req_valid_q[core] || req_pop[core];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        req_valid_q[core] <= 1'b0;
      end else if (free) begin
        req_valid_q[core] <= req_load_i[core];
      end
      if (free && req_load_i[core]) begin
        req_q[core] <= miss_of(
            core,
            req_miss_i[core],
            req_page_i[core],
            req_access_i[core],
            req_walk_i[core],
            req_virt_i[core],
            req_bare_i[core],
            req_asid_i[core],
            req_vmid_i[core]
        );
      end
    end
  end

  // Invalidation channel: one operation at a time, numbered one past the counter, held
  // through the acknowledgment, and the counter moves when it leaves
  logic   inv_valid_q;
  inv_t   inv_q;
  logic   inv_acked_q;
  epoch_t epoch_q;
  logic   inv_ack;
  logic   inv_leave;

  assign inv_leave = inv_valid_q && inv_acked_q && inv_leave_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inv_valid_q <= 1'b0;
      inv_acked_q <= 1'b0;
      epoch_q <= '0;
    end else begin
      if (inv_ack) inv_acked_q <= 1'b1;
      if (inv_leave) begin
        inv_valid_q <= 1'b0;
        inv_acked_q <= 1'b0;
        epoch_q <= inv_q.epoch;
      end else if (!inv_valid_q && inv_load_i) begin
        inv_valid_q <= 1'b1;
      end
    end
    if (!inv_valid_q && inv_load_i) begin
      inv_q <= '0;
      inv_q.epoch <= epoch_q + 1'b1;
      inv_q.op <= inv_op_i;
      inv_q.addr_valid <= inv_addr_i;
      inv_q.vpn <= page_of(inv_page_i);
      inv_q.asid_valid <= inv_asid_valid_i;
      inv_q.asid <= asid_t'(inv_asid_i);
      inv_q.vmid_valid <= inv_vmid_valid_i;
      inv_q.vmid <= vmid_t'(inv_vmid_i);
      inv_q.hpa_first <= inv_full_i ? '0 : host_of(inv_first_i);
      inv_q.hpa_last <= inv_full_i ? '1 : host_of(inv_last_i);
    end
  end

  // Unit under proof
  logic        fill_valid     [NumCores];
  l1_fill_t    fill           [NumCores];
  logic        walk_valid;
  walk_req_t   walk;
  logic        result_valid_q;
  walk_rsp_t   result_q;
  lookup_key_t result_key_q;
  logic        result_ready;
  logic        hit;
  logic        miss;

  alp_l2_slice #(
      .Cfg    (FvCfg),
      .SliceId('0)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       ('0),
      .req_valid_i  (req_valid_q),
      .req_i        (req_q),
      .req_pop_o    (req_pop),
      .fill_valid_o (fill_valid),
      .fill_o       (fill),
      .fill_ready_i (fill_ready_i),
      .walk_valid_o (walk_valid),
      .walk_o       (walk),
      .walk_ready_i (walk_ready_i),
      .wfill_valid_i(result_valid_q),
      .wfill_i      (result_q),
      .wfill_ready_o(result_ready),
      .inv_valid_i  (inv_valid_q),
      .inv_i        (inv_q),
      .inv_ack_o    (inv_ack),
      .epoch_i      (epoch_q),
      .hit_o        (hit),
      .miss_o       (miss)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Walk results for the key of a waiting miss entry, the leaf read for that page
  logic result_free;
  lookup_key_t key;
  entry_t result_entry;

  assign result_free = !result_valid_q || result_ready;
  assign key = dut.entry_key[result_miss_i];

  always_comb begin
    result_entry = '0;
    result_entry.regime = key.regime;
    result_entry.global_page = result_global_i;
    result_entry.asid = key.asid;
    result_entry.vmid = key.vmid;
    result_entry.core = key.core;
    result_entry.vpn = key.vpn[EntryVpnWidth-1:0];
    result_entry.size = result_size_i;
    result_entry.leaf_size = result_leaf_i;
    result_entry.ppn = key.regime == REGIME_BARE ? key.vpn[PpnWidth-1:0] : host_of(result_ppn_i);
    result_entry.vs_perm = '1;
    result_entry.g_perm = '1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) result_valid_q <= 1'b0;
    else if (result_free) result_valid_q <= result_load_i;
    if (result_free && result_load_i) begin
      result_q <= '0;
      result_q.miss_id <= slice_miss_id_t'(result_miss_i);
      result_q.core <= key.core;
      result_q.vpn <= key.vpn;
      result_q.fill.entry <= result_entry;
      result_q.fill.fault.kind <= result_fault_i ? FAULT_PAGE : FAULT_NONE;
      result_q.fill.gpa_vpn <= key.regime == REGIME_GONLY ? key.vpn :
          (key.regime == REGIME_TWO ? guest_of(
          result_gpa_i
      ) : '0);
      result_q.fill.g_leaf_512g <= key.regime == REGIME_GONLY ? result_leaf_i == SIZE_512G :
          key.regime == REGIME_TWO && result_wide_i;
      result_q.fill.epoch <= (result_ahead_i && inv_valid_q) ? inv_q.epoch :
          epoch_q - epoch_t'(result_behind_i);
      result_key_q <= key;
    end
  end

  // An entry is no larger than its leaf, and the miss entry still waits when it is taken
  assume_result_sizes :
  assume property (@(posedge clk_i) !(result_free && result_load_i) ||
      (result_size_i <= SIZE_1G && result_leaf_i >= result_size_i &&
       result_leaf_i <= SIZE_512G));

  // Keys of waiting miss entries hold pages and VMIDs that the links sent
  assume_result_key_page :
  assume property (@(posedge clk_i) !(result_free && result_load_i) ||
      (key.vpn[VpnWidth-1:Shift512G+1] == '0 && (regime_virtual(
      key.regime
  ) || key.vmid == '0)));

  // Items trail the next operation by at most 127 epochs or lead the counter by one. The
  // 8-bit epochs compare modulo 256, and the design relies on no older item.
  function automatic logic epoch_in_window(epoch_t epoch);
    epoch_t behind;
    behind = epoch_q - epoch;
    return behind <= 8'd126 || (inv_valid_q && epoch == inv_q.epoch);
  endfunction

  assume_result_epoch :
  assume property (@(posedge clk_i) !rst_ni || !result_valid_q || epoch_in_window(
      result_q.fill.epoch
  ));

  assume_held_epoch :
  assume property (@(posedge clk_i) !rst_ni || dut.u_fill.state_q == '0 || epoch_in_window(
      dut.u_fill.rsp_q.fill.epoch
  ));

  logic result_taken;
  assign result_taken = result_valid_q && result_ready;

  assume_result_for_entry :
  assume property (@(posedge clk_i) !rst_ni || !result_taken ||
      (dut.entry_valid[result_q.miss_id] && dut.entry_key[result_q.miss_id] == result_key_q));

  // Induction helpers for the channel and the held result
  l2_receipt_helper_env_epoch :
  assert property (@(posedge clk_i) !rst_ni || !inv_valid_q || inv_q.epoch == epoch_q + 1'b1);

  l2_receipt_helper_env_busy :
  assert property (@(posedge clk_i) !rst_ni ||
      (inv_valid_q ? (dut.u_inv.acked_q == inv_acked_q && !(dut.u_inv.busy_q && inv_acked_q)) :
       (!inv_acked_q && !dut.u_inv.busy_q)));

  l2_receipt_helper_env_result_epoch :
  assert property (@(posedge clk_i) !rst_ni || !result_valid_q || !alp_epoch_after(
      result_q.fill.epoch, epoch_q
  ) || (inv_valid_q && result_q.fill.epoch == inv_q.epoch));

  l2_receipt_helper_env_result :
  assert property (@(posedge clk_i) !rst_ni || !result_valid_q ||
      (result_q.fill.entry.vpn == result_key_q.vpn[EntryVpnWidth-1:0] &&
       result_key_q.vpn[VpnWidth-1:EntryVpnWidth] == '0 &&
       result_q.fill.entry.vmid == result_key_q.vmid &&
       result_q.fill.entry.asid == result_key_q.asid &&
       result_q.fill.entry.regime == result_key_q.regime &&
       (regime_virtual(
      result_key_q.regime
  ) || result_key_q.vmid == '0) &&
      (result_key_q.regime != REGIME_GONLY ||
       (result_q.fill.gpa_vpn == result_key_q.vpn && result_q.fill.g_leaf_512g ==
        (result_q.fill.entry.leaf_size == SIZE_512G))) && result_q.fill.entry.size <= SIZE_1G &&
      result_q.fill.entry.leaf_size >= result_q.fill.entry.size &&
      result_q.fill.entry.leaf_size <= SIZE_512G));

endmodule
