// Core front-end proof harness
module alp_core_front_fv
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type ctrl_t = alp_pkg::ctrl_t,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter int unsigned TlbEntries = 2,
    parameter int unsigned WaitEntries = 4,
    parameter int unsigned ReadyStall = 2,
    parameter int unsigned FillLatency = 4,
    parameter int unsigned ResponseBound = 64,
    localparam int unsigned PageBits = 2,
    localparam int unsigned Misses = NumTlbs * L1MissPerTlb
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups, built from a few free bits each
    input logic                req_valid_i [L1Ports],
    input logic                req_watched_i[L1Ports],
    input logic [PageBits-1:0] req_page_i  [L1Ports],
    input logic                req_high_i  [L1Ports],
    input access_e             req_access_i[L1Ports],
    input logic                req_hlvx_i  [L1Ports],
    input priv_e               req_priv_i  [L1Ports],
    input logic                req_virt_i  [L1Ports],
    input logic [         1:0] req_modes_i [L1Ports][3],
    input logic                req_asid_i  [L1Ports],
    input logic                req_vmid_i  [L1Ports],
    input logic [         7:0] req_bits_i  [L1Ports],

    // Request link and fill buffer
    input logic                miss_ready_i,
    input logic                fill_load_i,
    input logic [Misses-1:0]   fill_waiters_i,
    input page_size_e          fill_size_i,
    input logic [PageBits-1:0] fill_ppn_i,
    input logic [         7:0] fill_perms_i,
    input logic                fill_global_i,
    input fault_e              fill_fault_i,
    input fault_stage_e        fill_stage_i,
    input fault_e              fill_store_fault_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = Cfg;
    cfg.NumCores = 2;
    cfg.NumSlices = 1;
    cfg.NumWalkers = 2;
    cfg.TagContexts = 2;
    cfg.DtlbEntries = TlbEntries;
    cfg.ItlbEntries = TlbEntries;
    cfg.RespWaitEntries = WaitEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned StallWidth = $clog2(ReadyStall + 2);
  localparam int unsigned FillWaitWidth = $clog2(FillLatency + 1);

  // Map a two-bit choice onto Bare, Sv39 and Sv48
  function automatic atp_mode_t mode_of(logic [1:0] choice);
    case (choice)
      2'd1: return AtpSv39;
      2'd2: return AtpSv48;
      default: return AtpBare;
    endcase
  endfunction

  // Tags are only carried, so a watched tag of zero and one other tag stand for all values
  localparam req_tag_t WatchTag = '0;

  // Build the lookups
  lookup_req_t req[L1Ports];

  always_comb begin
    for (int unsigned port = 0; port < L1Ports; port++) begin
      req[port] = '0;
      req[port].tag = req_tag_t'(!req_watched_i[port]);
      req[port].vaddr[PageOffsetWidth+:PageBits] = req_page_i[port];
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
  logic        dtlb_req_valid[DtlbLookupPorts];
  lookup_req_t dtlb_req      [DtlbLookupPorts];
  logic        dtlb_req_ready[DtlbLookupPorts];
  logic        dtlb_rsp_valid[DtlbLookupPorts];
  lookup_rsp_t dtlb_rsp      [DtlbLookupPorts];
  logic        itlb_req_valid[ItlbLookupPorts];
  lookup_req_t itlb_req      [ItlbLookupPorts];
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

  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_dtlb
    assign dtlb_req_valid[port] = req_valid_i[port];
    assign dtlb_req[port] = req[port];
  end

  assign itlb_req_valid[0] = req_valid_i[ItlbPortIndex];
  assign itlb_req[0] = req[ItlbPortIndex];
  assign miss_ready[0] = miss_ready_i;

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
      .miss_ready_i    (miss_ready),
      .fill_valid_i    (fill_valid),
      .fill_i          (fill),
      .fill_pop_o      (fill_pop),
      .inv_valid_i     (1'b0),
      .inv_i           ('0),
      .inv_ack_o       (inv_ack),
      .epoch_i         ('0),
      .dtlb_hits_o     (dtlb_hits),
      .dtlb_misses_o   (dtlb_misses),
      .itlb_hit_o      (itlb_hit),
      .itlb_miss_o     (itlb_miss)
  );

  // Ports as one row for the properties
  logic        req_ready[L1Ports];
  logic        rsp_valid[L1Ports];
  lookup_rsp_t rsp      [L1Ports];

  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_row
    assign req_ready[port] = dtlb_req_ready[port];
    assign rsp_valid[port] = dtlb_rsp_valid[port];
    assign rsp[port] = dtlb_rsp[port];
  end

  assign req_ready[ItlbPortIndex] = itlb_req_ready[0];
  assign rsp_valid[ItlbPortIndex] = itlb_rsp_valid[0];
  assign rsp[ItlbPortIndex] = itlb_rsp[0];

  alp_core_front_props #(
      .Cfg          (FvCfg),
      .ResponseBound(ResponseBound)
  ) u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_i      (req),
      .req_ready_i(req_ready),
      .rsp_valid_i(rsp_valid),
      .rsp_i      (rsp),
      .watch_tag_i(WatchTag)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // The core holds a refused lookup and reuses the watched tag only after its response
  logic        refused_q [L1Ports];
  lookup_req_t refused_req_q [L1Ports];
  logic        watch_busy;
  logic        watch_answered;
  logic        ports_apart;

  assign watch_busy = u_props.watch_pending_q;

  always_comb begin
    watch_answered = 1'b0;
    ports_apart = 1'b1;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (rsp_valid[port] && rsp[port].tag == WatchTag) watch_answered = 1'b1;
      for (int unsigned other = port + 1; other < L1Ports; other++) begin
        if (req_valid_i[port] && req_valid_i[other] && req_watched_i[port] && req_watched_i[other]) begin
          ports_apart = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < L1Ports; port++) refused_q[port] <= 1'b0;
    end else begin
      for (int unsigned port = 0; port < L1Ports; port++) begin
        refused_q[port] <= req_valid_i[port] && !req_ready[port];
      end
    end
    for (int unsigned port = 0; port < L1Ports; port++) refused_req_q[port] <= req[port];
  end

  for (genvar port = 0; port < L1Ports; port++) begin : gen_core_rules
    logic held_ok;
    logic tag_ok;

    assign held_ok = !refused_q[port] || (req_valid_i[port] && req[port] == refused_req_q[port]);
    assign tag_ok = !req_valid_i[port] || !req_watched_i[port] || !watch_busy ||
        watch_answered || refused_q[port];

    assume_req_held :
    assume property (@(posedge clk_i) held_ok);
    assume_watch_free :
    assume property (@(posedge clk_i) tag_ok);
  end

  assume_ports_apart :
  assume property (@(posedge clk_i) ports_apart);

  // Request link ready within the stall limit
  logic [StallWidth-1:0] miss_stall_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) miss_stall_q <= '0;
    else miss_stall_q <= (miss_valid[0] && !miss_ready_i) ? miss_stall_q + 1'b1 : '0;
  end

  assume_miss_ready :
  assume property (@(posedge clk_i) miss_stall_q < ReadyStall || miss_ready_i);

  // Slice side: every miss taken on the link is owed one fill, of its own page, in time
  logic [       Misses-1:0] owed_q;
  logic [     PageBits-1:0] owed_page_q [Misses];
  logic [FillWaitWidth-1:0] owed_age_q  [Misses];
  logic [       Misses-1:0] late;
  logic                     fill_valid_q;
  l1_fill_t                 fill_q;
  logic                     fill_free;
  logic                     fill_new;
  logic                     same_page;
  logic [     PageBits-1:0] fill_page;

  assign fill_free = !fill_valid_q || fill_pop[0];
  assign fill_new  = fill_free && fill_load_i;

  always_comb begin
    fill_page = '0;
    for (int unsigned index = 0; index < Misses; index++) begin
      if (fill_waiters_i[index]) fill_page = owed_page_q[index];
    end
    same_page = 1'b1;
    for (int unsigned index = 0; index < Misses; index++) begin
      if (fill_waiters_i[index] && owed_page_q[index] != fill_page) same_page = 1'b0;
      late[index] = owed_q[index] && owed_age_q[index] >= FillLatency;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= '0;
      fill_valid_q <= 1'b0;
      for (int unsigned index = 0; index < Misses; index++) owed_age_q[index] <= '0;
    end else begin
      for (int unsigned index = 0; index < Misses; index++) begin
        if (owed_q[index] && owed_age_q[index] != FillLatency) begin
          owed_age_q[index] <= owed_age_q[index] + 1'b1;
        end
        if (fill_new && fill_waiters_i[index]) owed_q[index] <= 1'b0;
      end
      if (miss_valid[0] && miss_ready_i) begin
        owed_q[miss[0].miss_id] <= 1'b1;
        owed_age_q[miss[0].miss_id] <= '0;
      end
      if (fill_free) fill_valid_q <= fill_load_i;
    end
    if (miss_valid[0] && miss_ready_i) begin
      owed_page_q[miss[0].miss_id] <= miss[0].vpn[PageBits-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_new) begin
      fill_q <= '0;
      fill_q.waiters <= fill_waiters_i;
      fill_q.fill.entry.size <= fill_size_i;
      fill_q.fill.entry.leaf_size <= fill_size_i;
      fill_q.fill.entry.ppn <= ppn_t'(fill_ppn_i);
      fill_q.fill.entry.global_page <= fill_global_i;
      // Set D in both stages, as a store walk does, so that no store returns as a miss
      fill_q.fill.entry.vs_perm <= {fill_perms_i[7:4], 1'b1};
      fill_q.fill.entry.g_perm <= {fill_perms_i[3:1], 1'b1};
      fill_q.fill.fault.kind <= fill_fault_i;
      fill_q.fill.fault.stage <= fill_stage_i;
      fill_q.fill.store_fault.kind <= fill_store_fault_i;
    end
  end

  assign fill_valid[0] = fill_valid_q;
  assign fill[0] = fill_q;

  assume_fill_size :
  assume property (@(posedge clk_i) !fill_new || fill_size_i <= SIZE_1G);
  assume_fill_owed :
  assume property (@(posedge clk_i)
      !fill_new || (fill_waiters_i != '0 && (fill_waiters_i & ~owed_q) == '0 && same_page));
  assume_fill_late :
  assume property (@(posedge clk_i)
      !fill_free || late == '0 || (fill_load_i && (fill_waiters_i & late) != '0));

  // Reachability of the cases the proofs are about
  logic watch_slow;
  logic watch_merged;

  assign watch_slow = u_props.watch_pending_q && watch_answered && u_props.watch_age_q >= 8;
  assign watch_merged = fill_new && $countones(fill_waiters_i) >= 2;

  cover_slow_answer :
  cover property (@(posedge clk_i) rst_ni && watch_slow);
  cover_merged_fill :
  cover property (@(posedge clk_i) rst_ni && watch_merged);

endmodule
