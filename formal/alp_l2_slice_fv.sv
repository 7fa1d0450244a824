// L2 slice proof harness
module alp_l2_slice_fv
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter int unsigned Sets = 4,
    parameter int unsigned MissEntries = 2,
    parameter int unsigned SuperEntries = 2,
    parameter int unsigned WalkLatency = 2,
    parameter int unsigned FillBound = 64,
    localparam int unsigned NumCores = 2,
    localparam int unsigned PageBits = 2,
    localparam int unsigned Walks = 1 << SliceMissIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Misses, built from a few free bits each
    input logic                req_load_i    [NumCores],
    input l1_miss_id_t         req_miss_i    [NumCores],
    input logic [PageBits-1:0] req_page_i    [NumCores],
    input access_e             req_access_i  [NumCores],
    input logic                req_walk_i    [NumCores],
    input logic                req_virt_i    [NumCores],
    input logic                req_asid_i    [NumCores],
    input logic                watch_core_i,
    input l1_miss_id_t         watch_miss_i,

    // Walk results
    input logic                walk_ready_i,
    input logic                result_load_i,
    input slice_miss_id_t      result_miss_i,
    input page_size_e          result_size_i,
    input logic [         7:0] result_perms_i,
    input fault_e              result_fault_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = Cfg;
    cfg.NumCores = NumCores;
    cfg.NumSlices = 1;
    cfg.NumWalkers = 2;
    cfg.TagContexts = 2;
    cfg.L2Sets = Sets;
    cfg.SliceMissEntries = MissEntries;
    cfg.SuperEntries = SuperEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned WaitWidth = $clog2(WalkLatency + 1);

  // Build a miss of the core's own link
  function automatic miss_req_t miss_of(int unsigned core, l1_miss_id_t miss,
                                        logic [PageBits-1:0] page, access_e access,
                                        logic walk_required, logic virt, logic asid);
    miss_req_t request;
    request = '0;
    request.core = core_id_t'(core);
    request.miss_id = miss;
    request.vpn = vpn_t'(page);
    request.access = access;
    request.walk_required = walk_required;
    request.ctx.priv = PRIV_S;
    request.ctx.virt = virt;
    request.ctx.satp_mode = AtpSv39;
    request.ctx.vsatp_mode = AtpSv39;
    request.ctx.hgatp_mode = AtpSv39;
    request.ctx.satp_asid = asid_t'(asid);
    request.ctx.vsatp_asid = asid_t'(asid);
    return request;
  endfunction

  // Request-link receive buffers, one miss each
  logic          req_valid_q[NumCores];
  miss_req_t     req_q      [NumCores];
  logic          req_pop    [NumCores];
  l1_miss_mask_t owed_q     [NumCores];
  logic          req_new    [NumCores];

  for (genvar core = 0; core < NumCores; core++) begin : gen_link
    logic free;

    assign free = !req_valid_q[core] || req_pop[core];
    assign req_new[core] = free && req_load_i[core];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        req_valid_q[core] <= 1'b0;
      end else if (free) begin
        req_valid_q[core] <= req_load_i[core];
      end
      if (req_new[core]) begin
        req_q[core] <= miss_of(core, req_miss_i[core], req_page_i[core], req_access_i[core],
                               req_walk_i[core], req_virt_i[core], req_asid_i[core]);
      end
    end

    // The L1 sends a miss entry again only after its fill
    logic resend_ok;

    assign resend_ok = !req_new[core] || (!owed_q[core][req_miss_i[core]] &&
        !(req_valid_q[core] && req_q[core].miss_id == req_miss_i[core]));

    assume_miss_owed_once :
    assume property (@(posedge clk_i) resend_ok);
  end

  // Unit under proof
  logic      fill_valid[NumCores];
  l1_fill_t  fill      [NumCores];
  logic      fill_ready[NumCores];
  logic      walk_valid;
  walk_req_t walk;
  logic      result_valid_q;
  walk_rsp_t result_q;
  logic      result_ready;
  logic      inv_ack;
  logic      hit;
  logic      miss;

  // Fill links always take a fill
  for (genvar core = 0; core < NumCores; core++) begin : gen_fill_ready
    assign fill_ready[core] = 1'b1;
  end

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
      .fill_ready_i (fill_ready),
      .walk_valid_o (walk_valid),
      .walk_o       (walk),
      .walk_ready_i (walk_ready_i),
      .wfill_valid_i(result_valid_q),
      .wfill_i      (result_q),
      .wfill_ready_o(result_ready),
      .inv_valid_i  (1'b0),
      .inv_i        ('0),
      .inv_ack_o    (inv_ack),
      .epoch_i      ('0),
      .hit_o        (hit),
      .miss_o       (miss)
  );

  alp_l2_slice_props #(
      .Cfg      (FvCfg),
      .FillBound(FillBound)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_q),
      .req_i       (req_q),
      .req_pop_i   (req_pop),
      .fill_valid_i(fill_valid),
      .fill_i      (fill),
      .fill_ready_i(fill_ready),
      .watch_core_i(watch_core_i),
      .watch_miss_i(watch_miss_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // The watched miss holds still
  logic        watch_core_q;
  l1_miss_id_t watch_miss_q;

  always_ff @(posedge clk_i) begin
    watch_core_q <= watch_core_i;
    watch_miss_q <= watch_miss_i;
  end

  assume_watch_stable :
  assume property (@(posedge clk_i)
      !started_q || (watch_core_i == watch_core_q && watch_miss_i == watch_miss_q));

  // Track the misses each core is owed a fill for
  always_ff @(posedge clk_i) begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (!rst_ni) begin
        owed_q[core] <= '0;
      end else begin
        owed_q[core] <= (owed_q[core] & ~(fill_valid[core] ? fill[core].waiters : '0)) |
            ((req_valid_q[core] && req_pop[core]) ? l1_miss_mask_t'(1) << req_q[core].miss_id : '0);
      end
    end
  end

  // Walk side: one result per walk, within the latency, for the page it walked
  logic     [    Walks-1:0] walk_owed_q;
  walk_req_t              walk_held_q [Walks];
  logic     [WaitWidth-1:0] walk_age_q [Walks];
  logic     [    Walks-1:0] walk_late;
  logic                     result_free;
  logic                     result_new;

  assign result_free = !result_valid_q || result_ready;
  assign result_new  = result_free && result_load_i;

  always_comb begin
    for (int unsigned index = 0; index < Walks; index++) begin
      walk_late[index] = walk_owed_q[index] && walk_age_q[index] >= WalkLatency;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_owed_q <= '0;
      result_valid_q <= 1'b0;
      for (int unsigned index = 0; index < Walks; index++) walk_age_q[index] <= '0;
    end else begin
      for (int unsigned index = 0; index < Walks; index++) begin
        if (walk_owed_q[index] && walk_age_q[index] != WalkLatency) begin
          walk_age_q[index] <= walk_age_q[index] + 1'b1;
        end
      end
      if (result_new) walk_owed_q[result_miss_i] <= 1'b0;
      if (walk_valid && walk_ready_i) begin
        walk_owed_q[walk.miss_id] <= 1'b1;
        walk_age_q[walk.miss_id] <= '0;
      end
      if (result_free) result_valid_q <= result_load_i;
    end
    if (walk_valid && walk_ready_i) walk_held_q[walk.miss_id] <= walk;
    if (result_new) begin
      result_q <= '0;
      result_q.slice <= '0;
      result_q.miss_id <= result_miss_i;
      result_q.core <= walk_held_q[result_miss_i].core;
      result_q.vpn <= walk_held_q[result_miss_i].vpn;
      result_q.fill.entry.regime <= alp_regime(walk_held_q[result_miss_i].ctx);
      result_q.fill.entry.asid <= alp_asid(walk_held_q[result_miss_i].ctx);
      result_q.fill.entry.core <= walk_held_q[result_miss_i].core;
      result_q.fill.entry.vpn <= entry_vpn_t'(walk_held_q[result_miss_i].vpn);
      result_q.fill.entry.size <= result_size_i;
      result_q.fill.entry.leaf_size <= result_size_i;
      // Set D in both stages, as a store walk does, so that no store misses again
      result_q.fill.entry.vs_perm <= {result_perms_i[7:4], 1'b1};
      result_q.fill.entry.g_perm <= {result_perms_i[3:1], 1'b1};
      result_q.fill.fault.kind <= result_fault_i;
      result_q.fill.gpa_vpn <= walk_held_q[result_miss_i].vpn;
    end
  end

  // Walk requests taken within two cycles
  logic walk_stalled_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) walk_stalled_q <= 1'b0;
    else walk_stalled_q <= walk_valid && !walk_ready_i;
  end

  assume_walk_ready :
  assume property (@(posedge clk_i) !walk_stalled_q || walk_ready_i);
  assume_result_owed :
  assume property (@(posedge clk_i)
      !result_new || (walk_owed_q[result_miss_i] && result_size_i <= SIZE_1G));
  assume_result_late :
  assume property (@(posedge clk_i)
      !result_free || walk_late == '0 || (result_load_i && walk_late[result_miss_i]));

  // Reachability of a watched miss answered by a walk
  logic watch_walked;

  assign watch_walked = u_props.watch_pending_q && u_props.watch_filled && u_props.watch_age_q >= 6;

  cover_walked_fill :
  cover property (@(posedge clk_i) rst_ni && watch_walked);

endmodule
