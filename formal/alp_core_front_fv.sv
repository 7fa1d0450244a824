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
    parameter int unsigned FillLatency = NumTlbs * L1MissPerTlb,
    parameter int unsigned LinkBound = 1,
    parameter bit Invalidations = 1'b0,
    parameter bit FillLink = 1'b0,
    parameter bit FreeLinkBound = 1'b0,
    parameter bit FreeFillLatency = 1'b0,
    parameter int unsigned LinkBoundWidth = 8,
    parameter int unsigned FillLatencyWidth = 16,
    localparam int unsigned PageBits = 2,
    localparam int unsigned Misses = NumTlbs * L1MissPerTlb
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookups, built from a few free bits each
    input logic                   req_valid_i  [L1Ports],
    input logic                   req_watched_i[L1Ports],
    input logic    [PageBits-1:0] req_page_i   [L1Ports],
    input logic                   req_high_i   [L1Ports],
    input access_e                req_access_i [L1Ports],
    input logic                   req_hlvx_i   [L1Ports],
    input priv_e                  req_priv_i   [L1Ports],
    input logic                   req_virt_i   [L1Ports],
    input logic    [         1:0] req_modes_i  [L1Ports][3],
    input logic                   req_asid_i   [L1Ports],
    input logic                   req_vmid_i   [L1Ports],
    input logic    [         7:0] req_bits_i   [L1Ports],

    // Request link and fill buffer
    input logic                        link_pop_i,
    input logic                        fill_load_i,
    input logic         [  Misses-1:0] fill_waiters_i,
    input page_size_e                  fill_size_i,
    input logic         [PageBits-1:0] fill_ppn_i,
    input logic         [         7:0] fill_perms_i,
    input logic         [         1:0] fill_dirty_i,
    input logic                        fill_global_i,
    input fault_e                      fill_fault_i,
    input fault_stage_e                fill_stage_i,
    input fault_e                      fill_store_fault_i,
    input epoch_t                      fill_epoch_i,

    // Slice figures P and F, each read only if it is free, and held from reset
    input logic [  LinkBoundWidth-1:0] link_bound_i,
    input logic [FillLatencyWidth-1:0] fill_latency_i,

    // Invalidation channel, idle unless Invalidations is set
    input logic   inv_valid_i,
    input inv_t   inv_i,
    input epoch_t epoch_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.DtlbEntries = TlbEntries;
    cfg.ItlbEntries = TlbEntries;
    cfg.RespWaitEntries = WaitEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();

  // Phase bounds, each proved below, and the response bound they add up to. The slice's
  // figures P and F are parameters, or inputs that the solver picks once.
  localparam int unsigned BlockBound = WaitEntries + 1;
  localparam int unsigned StreakBound = FillLink ? BlockBound + 1 : BlockBound;
  localparam int unsigned HeadWait = FillLink ? BlockBound + 1 : 0;
  localparam int unsigned ReplayBound = WaitEntries - 1;
  localparam int unsigned LastPipe = 2;

  // Held fill: copies in use, then the first two cycles of an operation
  localparam int unsigned HoldBound = BlockBound + (Invalidations ? 2 : 0);
  localparam int unsigned CreditStall = HoldBound + 1;

  typedef struct packed {
    int unsigned stall;
    int unsigned send;
    int unsigned pop;
    int unsigned fill;
    int unsigned entry;
    int unsigned park;
    int unsigned round;
    int unsigned first_pipe;
    int unsigned response;
    int unsigned quiet_start;
    int unsigned quiet;
  } figures_t;

  function automatic figures_t figures_of(int unsigned link, int unsigned latency);
    figures_t figures;
    figures.stall = link;
    figures.send = (Misses - 1) * (link + 1) + link;
    figures.pop = figures.send + 2 + link + 2 * link;
    figures.fill = figures.pop + latency * (StreakBound + 1);
    figures.entry = figures.fill + HeadWait + BlockBound;
    figures.park = (figures.entry + 1) * (WaitEntries - 1) + figures.entry;
    figures.round = figures.park + 1 + figures.entry + 1 + figures.entry + 1 + ReplayBound + 1;
    figures.first_pipe = 2 + figures.round + LastPipe;
    figures.response = 2 + figures.round + figures.first_pipe;
    figures.quiet_start = figures.entry + 2;
    figures.quiet = figures.quiet_start + figures.response;
    return figures;
  endfunction

  localparam int unsigned MaxLinkBound = FreeLinkBound ? (1 << LinkBoundWidth) - 1 : LinkBound;
  localparam int unsigned MaxFillLatency =
      FreeFillLatency ? (1 << FillLatencyWidth) - 1 : FillLatency;
  localparam figures_t MaxFigures = figures_of(MaxLinkBound, MaxFillLatency);
  localparam int unsigned QuietWidth = $clog2(MaxFigures.quiet + 2);
  localparam int unsigned GhostWidth = (QuietWidth > 14) ? QuietWidth : 14;

  typedef logic [GhostWidth-1:0] ghost_t;

  // Count up and stop at the top
  function automatic ghost_t ghost_step(ghost_t count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // Multiply by a small count as a sum of shifts, which keeps the solver's terms linear
  function automatic int unsigned scaled(logic [3:0] count, int unsigned step);
    int unsigned sum;
    sum = 0;
    for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
      if (count[bit_index]) sum = sum + (step << bit_index);
    end
    return sum;
  endfunction

  // Map a two-bit choice onto Bare, Sv39 and Sv48
  function automatic atp_mode_t mode_of(logic [1:0] choice);
    case (choice)
      2'd1: return AtpSv39;
      2'd2: return AtpSv48;
      default: return AtpBare;
    endcase
  endfunction

  // Regime of a lookup from the context fields that the L1 keeps
  function automatic regime_e regime_of(l1_ctx_t ctx);
    if (ctx.priv == PRIV_M) return REGIME_BARE;
    if (ctx.root_mode == AtpBare) return ctx.virt ? REGIME_GONLY : REGIME_BARE;
    return ctx.virt ? REGIME_TWO : REGIME_SINGLE;
  endfunction

  // Privilege and SUM of a store, as the leaf's U check reads them
  typedef struct packed {
    priv_e priv;
    logic  sum;
    logic  vs_sum;
  } rights_t;

  function automatic rights_t rights_of(l1_ctx_t ctx);
    return '{priv: ctx.priv, sum: ctx.sum, vs_sum: ctx.vs_sum};
  endfunction

  // The U check of a store against a leaf with the given U bit
  function automatic logic user_allows(rights_t rights, regime_e regime, logic user_page);
    logic sum;
    sum = (regime == REGIME_TWO) ? rights.vs_sum : rights.sum;
    return (rights.priv == PRIV_U) ? user_page : (!user_page || sum);
  endfunction

  // A walk sets D only where the leaf allows the store that started it, so it serves a joining
  // store if, for both values of U, the leaf allows the joining store only where it allows
  // the walked one
  function automatic logic walk_serves(rights_t walked, rights_t joining, regime_e regime);
    logic supervisor_page;
    logic user_page;
    supervisor_page = !user_allows(joining, regime, 1'b0) || user_allows(walked, regime, 1'b0);
    user_page = !user_allows(joining, regime, 1'b1) || user_allows(walked, regime, 1'b1);
    return !(regime inside {REGIME_SINGLE, REGIME_TWO}) || (supervisor_page && user_page);
  endfunction

  // A store answered from this translation faults, is refused, or finds D set in every stage
  // of its regime. The check is the front end's.
  function automatic logic store_ready(vs_perm_t vs_perm, g_perm_t g_perm, fault_e fault,
                                       fault_e store_fault, regime_e regime, rights_t rights);
    logic has_vs;
    logic has_g;
    logic user_ok;
    logic allowed;
    logic clean;
    has_vs = regime inside {REGIME_SINGLE, REGIME_TWO};
    has_g = regime inside {REGIME_TWO, REGIME_GONLY};
    user_ok = user_allows(rights, regime, vs_perm.u);
    allowed = (!has_vs || (user_ok && vs_perm.w && vs_perm.r)) && (!has_g || (g_perm.w && g_perm.r));
    clean = (has_vs && !vs_perm.d) || (has_g && !g_perm.d);
    return fault != FAULT_NONE || store_fault != FAULT_NONE || !allowed || !clean;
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
  logic              miss_valid    [              1];
  miss_req_t         miss          [              1];
  logic              miss_ready    [              1];
  logic              fill_valid    [              1];
  l1_fill_t          fill          [              1];
  logic              fill_pop      [              1];
  logic              inv_ack;
  logic        [1:0] dtlb_hits;
  logic        [1:0] dtlb_misses;
  logic              itlb_hit;
  logic              itlb_miss;

  for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_dtlb
    assign dtlb_req_valid[port] = req_valid_i[port];
    assign dtlb_req[port] = req[port];
  end

  logic link_ready;

  assign itlb_req_valid[0] = req_valid_i[ItlbPortIndex];
  assign itlb_req[0] = req[ItlbPortIndex];
  assign miss_ready[0] = link_ready;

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
      .inv_valid_i     (Invalidations && inv_valid_i),
      .inv_i           (inv_i),
      .inv_ack_o       (inv_ack),
      .epoch_i         (Invalidations ? epoch_i : '0),
      .dtlb_hits_o     (dtlb_hits),
      .dtlb_misses_o   (dtlb_misses),
      .itlb_hit_o      (itlb_hit),
      .itlb_miss_o     (itlb_miss)
  );

  // Restart the phase counts while an operation is on the channel
  logic calm;
  ghost_t calm_age_q;
  logic [Misses-1:0] fresh_q;

  assign calm = !Invalidations || !inv_valid_i;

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
      .ResponseBound(MaxFigures.response)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_i       (req),
      .req_ready_i (req_ready),
      .rsp_valid_i (rsp_valid),
      .rsp_i       (rsp),
      .fill_valid_i(fill_valid),
      .fill_i      (fill),
      .fill_pop_i  (fill_pop),
      .copy_ready_i(dut.copy_ready),
      .inv_valid_i (Invalidations && inv_valid_i),
      .watch_tag_i (WatchTag)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Slice figures, fixed or picked once by the solver
  logic        [  LinkBoundWidth-1:0] link_bound_q;
  logic        [FillLatencyWidth-1:0] fill_latency_q;
  int unsigned                        link_bound;
  int unsigned                        fill_latency;
  figures_t                           figures;

  always_ff @(posedge clk_i) begin
    link_bound_q   <= link_bound_i;
    fill_latency_q <= fill_latency_i;
  end

  assign link_bound = FreeLinkBound ? int'(link_bound_i) : LinkBound;
  assign fill_latency = FreeFillLatency ? int'(fill_latency_i) : FillLatency;
  assign figures = figures_of(link_bound, fill_latency);

  assume_figures_held :
  assume property (@(posedge clk_i)
      !started_q || ((!FreeLinkBound || link_bound_i == link_bound_q) &&
                     (!FreeFillLatency || fill_latency_i == fill_latency_q)));
  assume_figures_range :
  assume property (@(posedge clk_i)
      (!FreeLinkBound || link_bound_i != '0) && (!FreeFillLatency || fill_latency_i != '0));

  // The core holds a refused lookup and reuses the watched tag only after its response
  logic        refused_q      [L1Ports];
  lookup_req_t refused_req_q  [L1Ports];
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
    assign tag_ok  = !req_valid_i[port] || !req_watched_i[port] || !watch_busy || watch_answered;

    assume_req_held :
    assume property (@(posedge clk_i) held_ok);
    assume_watch_free :
    assume property (@(posedge clk_i) tag_ok);
  end

  assume_ports_apart :
  assume property (@(posedge clk_i) ports_apart);

  // Slice side: a receive buffer of two misses, its head popped within LinkBound cycles
  localparam int unsigned LinkDepth = 2;

  logic        [          1:0] link_count_q;
  l1_miss_id_t [LinkDepth-1:0] link_id_q;
  ghost_t                      head_age_q;
  ghost_t                      link_wait_q;
  logic                        link_push;
  logic                        link_pop;
  logic        [          1:0] link_write;

  assign link_ready = link_count_q != 2'(LinkDepth);
  assign link_push  = miss_valid[0] && link_ready;
  assign link_pop   = link_pop_i && link_count_q != '0;
  assign link_write = link_pop ? link_count_q - 1'b1 : link_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_count_q <= '0;
      head_age_q   <= '0;
      link_wait_q  <= '0;
    end else begin
      link_count_q <= link_count_q + 2'(link_push) - 2'(link_pop);
      if (link_pop || link_count_q == '0 || !calm) head_age_q <= '0;
      else head_age_q <= ghost_step(head_age_q);
      link_wait_q <= (calm && miss_valid[0] && !link_ready) ? ghost_step(link_wait_q) : '0;
    end
    if (link_pop) link_id_q[0] <= link_id_q[1];
    if (link_push) link_id_q[link_write[0]] <= miss[0].miss_id;
  end

  assume_link_pop :
  assume property (@(posedge clk_i)
      link_count_q == '0 || int'(head_age_q) < link_bound - 1 || link_pop_i);

  // Slice side: every miss popped from the link is owed one fill, of its own page, by the
  // FillLatency-th cycle in which the fill buffer can take one
  logic     [  Misses-1:0] entry_store;
  regime_e  [  Misses-1:0] entry_regime;
  rights_t  [  Misses-1:0] entry_rights;
  logic     [  Misses-1:0] owed_q;
  logic     [PageBits-1:0] owed_page_q       [Misses];
  ghost_t   [  Misses-1:0] owed_age_q;
  ghost_t   [  Misses-1:0] owed_wait_q;
  logic                    fill_valid_q;
  l1_fill_t                fill_q;
  logic                    fill_next_valid_q;
  l1_fill_t                fill_next_q;
  l1_fill_t                fill_in;
  logic                    fill_free;
  logic                    fill_new;
  logic                    fill_to_head;
  logic                    same_page;
  logic     [PageBits-1:0] fill_page;

  // Take a fill while the link has a credit, as the two-place fill link does, or else only
  // into a receive buffer that is empty or popped in this cycle
  assign fill_free = FillLink ? !(fill_valid_q && fill_next_valid_q) :
      (!fill_valid_q || fill_pop[0]);
  assign fill_new = fill_free && fill_load_i;
  assign fill_to_head = !FillLink || !fill_valid_q || (fill_pop[0] && !fill_next_valid_q);

  always_comb begin
    fill_page = '0;
    for (int unsigned index = 0; index < Misses; index++) begin
      if (fill_waiters_i[index]) fill_page = owed_page_q[index];
    end
    same_page = 1'b1;
    for (int unsigned index = 0; index < Misses; index++) begin
      if (fill_waiters_i[index] && owed_page_q[index] != fill_page) same_page = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= '0;
      fill_valid_q <= 1'b0;
      fill_next_valid_q <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < Misses; index++) begin
        if (fill_new && fill_waiters_i[index]) owed_q[index] <= 1'b0;
      end
      if (link_pop) owed_q[link_id_q[0]] <= 1'b1;
      if (!FillLink) begin
        if (fill_free) fill_valid_q <= fill_load_i;
      end else begin
        if (fill_pop[0]) begin
          fill_valid_q <= fill_next_valid_q;
          fill_next_valid_q <= 1'b0;
        end
        if (fill_new && fill_to_head) fill_valid_q <= 1'b1;
        if (fill_new && !fill_to_head) fill_next_valid_q <= 1'b1;
      end
    end
  end

  ghost_t [Misses-1:0] pushed_age_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Misses; index++) begin
      pushed_age_q[index] <= ghost_step(pushed_age_q[index]);
    end
    if (link_push) pushed_age_q[miss[0].miss_id] <= '0;
    if (!calm) pushed_age_q <= '0;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Misses; index++) begin
      owed_age_q[index] <= ghost_step(owed_age_q[index]);
      if (fill_free && !(fill_new && fill_waiters_i[index])) begin
        owed_wait_q[index] <= ghost_step(owed_wait_q[index]);
      end
    end
    if (link_push) owed_page_q[miss[0].miss_id] <= miss[0].vpn[PageBits-1:0];
    if (link_pop) begin
      owed_age_q[link_id_q[0]]  <= '0;
      owed_wait_q[link_id_q[0]] <= '0;
    end
    if (!calm) begin
      owed_age_q  <= '0;
      owed_wait_q <= '0;
    end
  end

  // Build the fill from its free bits
  always_comb begin
    fill_in = '0;
    fill_in.waiters = fill_waiters_i;
    fill_in.fill.entry.size = fill_size_i;
    fill_in.fill.entry.leaf_size = fill_size_i;
    fill_in.fill.entry.ppn = ppn_t'(fill_ppn_i);
    fill_in.fill.entry.global_page = fill_global_i;
    fill_in.fill.entry.vs_perm = {fill_perms_i[7:4], fill_dirty_i[1]};
    fill_in.fill.entry.g_perm = {fill_perms_i[3:1], fill_dirty_i[0]};
    fill_in.fill.fault.kind = fill_fault_i;
    fill_in.fill.fault.stage = fill_stage_i;
    fill_in.fill.store_fault.kind = fill_store_fault_i;
    fill_in.fill.epoch = Invalidations ? fill_epoch_i : '0;
  end

  always_ff @(posedge clk_i) begin
    if (FillLink && fill_pop[0]) fill_q <= fill_next_q;
    if (fill_new && fill_to_head) fill_q <= fill_in;
    if (fill_new && !fill_to_head) fill_next_q <= fill_in;
  end

  assign fill_valid[0] = fill_valid_q;
  assign fill[0] = fill_q;

  assume_fill_size :
  assume property (@(posedge clk_i) !fill_new || fill_size_i <= SIZE_1G);
  assume_fill_owed :
  assume property (@(posedge clk_i)
      !fill_new || (fill_waiters_i != '0 && (fill_waiters_i & ~owed_q) == '0 && same_page));

  // A fill that names a store miss is ready for the store, in the regime and rights that the
  // miss carried
  logic fill_store_ok;

  always_comb begin
    vs_perm_t vs_perm;
    g_perm_t  g_perm;
    vs_perm = {fill_perms_i[7:4], fill_dirty_i[1]};
    g_perm = {fill_perms_i[3:1], fill_dirty_i[0]};
    fill_store_ok = 1'b1;
    for (int unsigned index = 0; index < Misses; index++) begin
      if (fill_waiters_i[index] && entry_store[index] && !store_ready(
              vs_perm,
              g_perm,
              fill_fault_i,
              fill_store_fault_i,
              entry_regime[index],
              entry_rights[index]
          )) begin
        fill_store_ok = 1'b0;
      end
    end
  end

  assume_fill_store :
  assume property (@(posedge clk_i) !fill_new || fill_store_ok);

  for (genvar index = 0; index < Misses; index++) begin : gen_fill_due
    logic due;
    assign due = owed_q[index] && fill_free && owed_wait_q[index] >= ghost_t'(fill_latency - 1);
    assume_fill_due :
    assume property (@(posedge clk_i) !due || (fill_load_i && fill_waiters_i[index]));
  end

  // Phases of the bound proof
  localparam int unsigned Waits = WaitEntries;
  localparam int unsigned WaitIndexWidth = $clog2(Waits);
  localparam int unsigned StatePark = 1;
  localparam int unsigned StateCand = 2;
  localparam int unsigned StateMiss = 3;
  localparam int unsigned StateCopy = 4;
  localparam int unsigned StatePipe = 5;
  localparam int unsigned StateFill = 6;
  localparam int unsigned EntrySend = 1;

  typedef logic [WaitIndexWidth-1:0] wait_index_t;

  // Gather the miss entries and copies of both TLBs
  logic        [  Waits-1:0][          2:0] wait_state;
  logic        [  Waits-1:0]                wait_tlb;
  logic        [  Waits-1:0]                wait_walk;
  logic        [  Waits-1:0]                wait_store;
  miss_index_t [  Waits-1:0]                wait_miss;
  copy_index_t [  Waits-1:0]                wait_copy;
  logic        [ Misses-1:0][          1:0] entry_state;
  logic        [ Misses-1:0]                entry_walk;
  regime_e     [  Waits-1:0]                wait_regime;
  rights_t     [  Waits-1:0]                wait_rights;
  logic        [ Misses-1:0]                entry_buffered;
  int unsigned                              buffered_count   [Misses];
  logic        [ Misses-1:0]                entry_home;
  logic        [ Misses-1:0]                entry_busy;
  logic        [ Misses-1:0]                entry_allocate;
  logic        [ Misses-1:0]                entry_link;
  logic        [ Misses-1:0]                entry_fill;
  logic        [ Misses-1:0]                entry_next;
  logic        [NumTlbs-1:0][CopySlots-1:0] copy_stale;
  vs_perm_t    [NumTlbs-1:0][CopySlots-1:0] copy_vs_perm;
  g_perm_t     [NumTlbs-1:0][CopySlots-1:0] copy_g_perm;
  fault_e      [NumTlbs-1:0][CopySlots-1:0] copy_fault;
  fault_e      [NumTlbs-1:0][CopySlots-1:0] copy_store_fault;
  regime_e     [NumTlbs-1:0]                cand_regime;
  rights_t     [NumTlbs-1:0]                cand_rights;
  logic        [NumTlbs-1:0][CopySlots-1:0] copy_walked;
  logic        [NumTlbs-1:0]                cand_valid;
  wait_index_t [NumTlbs-1:0]                cand_index;
  logic        [NumTlbs-1:0]                cand_walk;
  logic        [NumTlbs-1:0]                cand_home;
  logic        [NumTlbs-1:0]                cand_store;
  logic        [NumTlbs-1:0]                park_done;
  wait_index_t [L1Ports-1:0]                replay_pointer;
  wait_index_t [NumTlbs-1:0]                park_pointer;
  logic        [L1Ports-1:0]                port_replaying;

  for (genvar waiter = 0; waiter < Waits; waiter++) begin : gen_wait_view
    assign wait_state[waiter] = dut.u_resp.state_q[waiter];
    assign wait_tlb[waiter] = int'(dut.u_resp.waiter_q[waiter].port) >= ItlbPortIndex;
    assign wait_walk[waiter] = dut.u_resp.waiter_q[waiter].walk_required;
    assign wait_store[waiter] = alp_l1_is_store(dut.u_resp.waiter_q[waiter].req.access);
    assign wait_miss[waiter] = dut.u_resp.waiter_q[waiter].miss;
    assign wait_copy[waiter] = dut.u_resp.waiter_q[waiter].copy;
    assign wait_regime[waiter] = regime_of(dut.u_resp.waiter_q[waiter].req.ctx);
    assign wait_rights[waiter] = rights_of(dut.u_resp.waiter_q[waiter].req.ctx);
  end

  for (genvar index = 0; index < L1MissPerTlb; index++) begin : gen_entry_view
    assign entry_state[index] = dut.u_dtlb.u_miss.state_q[index];
    assign entry_walk[index] = dut.u_dtlb.u_miss.key_q[index].walk_required;
    assign entry_allocate[index] = dut.u_dtlb.u_miss.allocate[index];
    assign entry_home[index] = dut.u_dtlb.u_miss.key_q[index].slice == '0;
    assign entry_store[index] = alp_l1_is_store(dut.u_dtlb.u_miss.key_q[index].access);
    assign entry_store[L1MissPerTlb+index] = alp_l1_is_store(dut.u_itlb.u_miss.key_q[index].access);
    assign entry_home[L1MissPerTlb+index] = dut.u_itlb.u_miss.key_q[index].slice == '0;
    assign entry_state[L1MissPerTlb+index] = dut.u_itlb.u_miss.state_q[index];
    assign entry_walk[L1MissPerTlb+index] = dut.u_itlb.u_miss.key_q[index].walk_required;
    assign entry_allocate[L1MissPerTlb+index] = dut.u_itlb.u_miss.allocate[index];
    assign copy_stale[0][index] = dut.u_dtlb.u_miss.copy_stale_q[index];
    assign copy_stale[ItlbIndex][index] = dut.u_itlb.u_miss.copy_stale_q[index];
    assign copy_walked[0][index] = dut.u_dtlb.u_miss.copy_q[index].gpa_valid;
    assign entry_regime[index] = regime_of(dut.u_dtlb.u_miss.key_q[index].ctx);
    assign entry_regime[L1MissPerTlb+index] = regime_of(dut.u_itlb.u_miss.key_q[index].ctx);
    assign entry_rights[index] = rights_of(dut.u_dtlb.u_miss.key_q[index].ctx);
    assign entry_rights[L1MissPerTlb+index] = rights_of(dut.u_itlb.u_miss.key_q[index].ctx);
    assign copy_vs_perm[0][index] = dut.u_dtlb.u_miss.copy_q[index].vs_perm;
    assign copy_vs_perm[ItlbIndex][index] = dut.u_itlb.u_miss.copy_q[index].vs_perm;
    assign copy_g_perm[0][index] = dut.u_dtlb.u_miss.copy_q[index].g_perm;
    assign copy_g_perm[ItlbIndex][index] = dut.u_itlb.u_miss.copy_q[index].g_perm;
    assign copy_fault[0][index] = dut.u_dtlb.u_miss.copy_q[index].fault.kind;
    assign copy_fault[ItlbIndex][index] = dut.u_itlb.u_miss.copy_q[index].fault.kind;
    assign copy_store_fault[0][index] = dut.u_dtlb.u_miss.copy_q[index].store_fault.kind;
    assign copy_store_fault[ItlbIndex][index] = dut.u_itlb.u_miss.copy_q[index].store_fault.kind;
    assign copy_walked[ItlbIndex][index] = dut.u_itlb.u_miss.copy_q[index].gpa_valid;
  end

  for (genvar entry = 0; entry < Misses; entry++) begin : gen_entry_place
    assign entry_busy[entry] = entry_state[entry] != '0;
    assign entry_link[entry] = dut.link_valid_q[0] && dut.link_q[0].miss_id == l1_miss_id_t'(entry);
    assign entry_fill[entry] = fill_valid_q && fill_q.waiters[entry];
    assign entry_next[entry] = fill_next_valid_q && fill_next_q.waiters[entry];
    assign buffered_count[entry] =
        int'(link_count_q != '0 && link_id_q[0] == l1_miss_id_t'(entry)) +
        int'(link_count_q == 2'd2 && link_id_q[1] == l1_miss_id_t'(entry));
    assign entry_buffered[entry] = buffered_count[entry] != 0;
  end

  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_cand_view
    assign cand_valid[tlb]  = dut.u_resp.cand_valid_q[tlb];
    assign cand_index[tlb]  = dut.u_resp.cand_index_q[tlb];
    assign cand_walk[tlb]   = dut.u_resp.cand_key_q[tlb].walk_required;
    assign cand_home[tlb]   = dut.u_resp.cand_key_q[tlb].slice == '0;
    assign cand_store[tlb]  = alp_l1_is_store(dut.u_resp.cand_key_q[tlb].access);
    assign cand_regime[tlb] = regime_of(dut.u_resp.cand_key_q[tlb].ctx);
    assign cand_rights[tlb] = rights_of(dut.u_resp.cand_key_q[tlb].ctx);
    assign park_done[tlb]   = dut.park_done[tlb];
  end

  for (genvar port = 0; port < L1Ports; port++) begin : gen_port_view
    assign port_replaying[port] = dut.u_resp.s2_valid_q[port] && dut.u_resp.s2_replay_q[port];
  end

  assign replay_pointer[0] = dut.u_resp.gen_replay_pick[0].u_replay_arb.pointer_q;
  assign replay_pointer[1] = dut.u_resp.gen_replay_pick[1].u_replay_arb.pointer_q;
  assign replay_pointer[2] = dut.u_resp.gen_replay_pick[2].u_replay_arb.pointer_q;
  assign park_pointer[0]   = dut.u_resp.gen_park_pick[0].u_park_arb.pointer_q;
  assign park_pointer[1]   = dut.u_resp.gen_park_pick[1].u_park_arb.pointer_q;

  // Count the cycles spent in each phase
  ghost_t [Misses-1:0] entry_age_q;
  ghost_t blocked_age_q;
  ghost_t [NumTlbs-1:0] unready_age_q;
  ghost_t [NumTlbs-1:0] cand_age_q;
  ghost_t [Waits-1:0] park_age_q;
  ghost_t [Waits-1:0] miss_age_q;
  ghost_t [Waits-1:0] replay_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_age_q <= '0;
      blocked_age_q <= '0;
      unready_age_q <= '0;
      cand_age_q <= '0;
      park_age_q <= '0;
      miss_age_q <= '0;
      replay_age_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Misses; entry++) begin
        if (entry_allocate[entry]) entry_age_q[entry] <= '0;
        else if (entry_busy[entry]) entry_age_q[entry] <= ghost_step(entry_age_q[entry]);
      end
      blocked_age_q <= (fill_valid_q && !fill_pop[0]) ? ghost_step(blocked_age_q) : '0;
      for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
        unready_age_q[tlb] <= !dut.copy_ready[tlb] ? ghost_step(unready_age_q[tlb]) : '0;
        cand_age_q[tlb] <= (cand_valid[tlb] && !park_done[tlb]) ? ghost_step(cand_age_q[tlb]) : '0;
      end
      for (int unsigned waiter = 0; waiter < Waits; waiter++) begin
        park_age_q[waiter] <= (wait_state[waiter] == StatePark) ? ghost_step(
            park_age_q[waiter]
        ) : '0;
        miss_age_q[waiter] <= (wait_state[waiter] == StateMiss) ? ghost_step(
            miss_age_q[waiter]
        ) : '0;
        replay_age_q[waiter] <= (wait_state[waiter] == StateCopy || wait_state[waiter] == StateFill) ?
          ghost_step(
            replay_age_q[waiter]
        ) : '0;
      end
      if (!calm) begin
        entry_age_q <= '0;
        blocked_age_q <= '0;
        unready_age_q <= '0;
        cand_age_q <= '0;
        park_age_q <= '0;
        miss_age_q <= '0;
      end
    end
  end

  // Count the quiet cycles and mark the miss entries allocated in them
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !calm) begin
      calm_age_q <= '0;
      fresh_q <= '0;
    end else begin
      calm_age_q <= ghost_step(calm_age_q);
      fresh_q <= fresh_q | entry_allocate;
    end
  end

  // Keep the invalidation side idle
  logic epoch_idle;

  always_comb begin
    epoch_idle = !dut.u_epoch.seen_q && !dut.u_epoch.second_q && !dut.u_epoch.sweep_q &&
        !dut.u_epoch.ack_q;
    for (int unsigned index = 0; index <= FvCfg.InvHistory; index++) begin
      if (dut.u_epoch.history_q[index].valid) epoch_idle = 1'b0;
    end
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      for (int unsigned index = 0; index < CopySlots; index++) begin
        if (copy_stale[tlb][index]) epoch_idle = 1'b0;
      end
    end
  end

  helper_epoch_idle :
  assert property (@(posedge clk_i) !rst_ni || Invalidations || epoch_idle);

  // Fill buffer contents: a fill names some miss, and every store miss that it names finds
  // it ready for the store
  function automatic logic fill_holds(l1_fill_t held);
    logic holds;
    holds = held.waiters != '0 && (Invalidations || held.fill.epoch == '0);
    for (int unsigned index = 0; index < Misses; index++) begin
      if (held.waiters[index] && entry_store[index] && !store_ready(
              held.fill.entry.vs_perm,
              held.fill.entry.g_perm,
              held.fill.fault.kind,
              held.fill.store_fault.kind,
              entry_regime[index],
              entry_rights[index]
          )) begin
        holds = 1'b0;
      end
    end
    return holds;
  endfunction

  logic fill_sane;
  logic next_sane;

  assign fill_sane = !fill_valid_q || fill_holds(fill_q);
  assign next_sane = !fill_next_valid_q || fill_holds(fill_next_q);

  helper_fill_sane :
  assert property (@(posedge clk_i) !rst_ni || fill_sane);

  // The second place of the fill link holds the same kind of fill
  helper_next_sane :
  assert property (@(posedge clk_i) !rst_ni || !FillLink || next_sane);

  // The link as a whole: the buffer holds at most two misses and its head leaves in time
  logic link_sane;

  assign link_sane = link_count_q <= 2'(LinkDepth) && int'(head_age_q) < link_bound &&
      int'(link_wait_q) <= figures.stall &&
      (!(dut.link_valid_q[0] && !link_ready) || link_wait_q <= head_age_q) &&
      (link_count_q != '0 || head_age_q == '0);

  helper_link :
  assert property (@(posedge clk_i) !rst_ni || link_sane);

  // Count the cycles in which the fill link has no credit. The link is full only while its
  // head is held, and the cycle of the pop is the last one without a credit.
  ghost_t streak_q;
  ghost_t streak;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !calm || fill_free) streak_q <= '0;
    else streak_q <= ghost_step(streak_q);
  end

  assign streak = FillLink ? streak_q : blocked_age_q;

  helper_link_full :
  assert property (@(posedge clk_i)
      !rst_ni || !FillLink ||
      ((!fill_next_valid_q || fill_valid_q) && (fill_free || streak_q <= blocked_age_q) &&
       int'(streak_q) <= StreakBound));

  // Follow each miss entry from allocation to its fill
  for (genvar entry = 0; entry < Misses; entry++) begin : gen_entry_bound
    logic [2:0] link_distance;
    logic sending;
    int unsigned places;
    int unsigned stall_left;
    logic buffered_in_time;

    assign sending = entry_state[entry] == EntrySend;
    assign link_distance = 3'(entry) - dut.gen_link[0].u_send_arb.pointer_q;
    assign places = int'(sending) + int'(entry_link[entry]) + buffered_count[entry] +
        int'(owed_q[entry]) + int'(entry_fill[entry]) + int'(entry_next[entry]);
    assign stall_left = dut.link_valid_q[0] ? figures.stall - int'(link_wait_q) : 0;
    assign buffered_in_time = !entry_buffered[entry] ||
        (int'(entry_age_q[entry]) <= figures.send + 2 + figures.stall + int'(pushed_age_q[entry]) &&
         (link_id_q[0] == l1_miss_id_t'(entry) ?
          int'(pushed_age_q[entry]) <= int'(head_age_q) + link_bound :
          pushed_age_q[entry] <= head_age_q));

    helper_entry_state :
    assert property (@(posedge clk_i) !rst_ni || entry_state[entry] != 2'd3);
    helper_entry_home :
    assert property (@(posedge clk_i) !rst_ni || !entry_busy[entry] || entry_home[entry]);
    helper_entry_place :
    assert property (@(posedge clk_i) !rst_ni || places == (entry_busy[entry] ? 1 : 0));
    helper_entry_send :
    assert property (@(posedge clk_i) !rst_ni || !sending || int'(entry_age_q[entry]) + scaled(
        4'(link_distance), figures.stall + 1
    ) + stall_left <= figures.send);
    helper_entry_link :
    assert property (@(posedge clk_i)
        !rst_ni || !entry_link[entry] ||
        int'(entry_age_q[entry]) <= figures.send + 1 + int'(link_wait_q));
    helper_entry_buffered :
    assert property (@(posedge clk_i) !rst_ni || buffered_in_time);
    helper_entry_owed :
    assert property (@(posedge clk_i)
        !rst_ni || !owed_q[entry] ||
        (int'(owed_wait_q[entry]) < fill_latency &&
         int'(owed_age_q[entry]) <= int'(owed_wait_q[entry]) * (StreakBound + 1) + int'(streak) &&
         int'(entry_age_q[entry]) <= figures.pop + int'(owed_age_q[entry])));
    helper_entry_fill :
    assert property (@(posedge clk_i)
        !rst_ni || !entry_fill[entry] ||
        int'(entry_age_q[entry]) <= figures.fill + HeadWait + int'(blocked_age_q));
    helper_entry_next :
    assert property (@(posedge clk_i)
        !rst_ni || !entry_next[entry] ||
        int'(entry_age_q[entry]) <= figures.fill + int'(blocked_age_q));
    phase_entry :
    assert property (@(posedge clk_i)
        !rst_ni || !entry_busy[entry] || int'(entry_age_q[entry]) <= figures.entry);
  end

  // A fill waits at most for one copy of its TLB to be released
  logic blocked_by_copy;

  assign blocked_by_copy = blocked_age_q == '0 || (fill_valid_q &&
      ((fill_q.waiters[L1MissPerTlb-1:0] != '0 && unready_age_q[0] >= blocked_age_q) ||
       (fill_q.waiters[Misses-1:L1MissPerTlb] != '0 && unready_age_q[ItlbIndex] >= blocked_age_q)));

  helper_blocked :
  assert property (@(posedge clk_i) !rst_ni || blocked_by_copy);
  phase_blocked :
  assert property (@(posedge clk_i) !rst_ni || int'(blocked_age_q) <= BlockBound);

  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_unready
    logic holder;

    always_comb begin
      holder = 1'b0;
      for (int unsigned waiter = 0; waiter < Waits; waiter++) begin
        if (wait_tlb[waiter] == 1'(tlb) &&
            (wait_state[waiter] == StateCopy || wait_state[waiter] == StatePipe)) begin
          holder = 1'b1;
        end
      end
    end

    helper_unready_holder :
    assert property (@(posedge clk_i)
        !rst_ni || unready_age_q[tlb] == '0 || holder ||
        (Invalidations && unready_age_q[tlb] == 1 && dut.copy_ready[tlb]));
    helper_unready_start :
    assert property (@(posedge clk_i)
        !rst_ni || !Invalidations || dut.copy_ready[tlb] || unready_age_q[tlb] != '0 ||
        blocked_age_q == '0);
    phase_unready :
    assert property (@(posedge clk_i) !rst_ni || int'(unready_age_q[tlb]) <= BlockBound);
  end

  // Count a held fill and the copies in use without restarting at operations. Each held
  // cycle is charged to the copies if a named TLB has none free, and to an operation if not.
  logic                 fill_held;
  logic                 op_start;
  logic   [NumTlbs-1:0] fill_named;
  logic   [NumTlbs-1:0] named_unready;
  ghost_t               held_age_q;
  ghost_t               held_copy_q;
  ghost_t               held_op_q;
  ghost_t               credit_run_q;
  ghost_t [NumTlbs-1:0] unready_run_q;

  assign fill_held = fill_valid_q && !fill_pop[0];
  assign fill_named[0] = fill_q.waiters[L1MissPerTlb-1:0] != '0;
  assign fill_named[ItlbIndex] = fill_q.waiters[Misses-1:L1MissPerTlb] != '0;

  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_named
    assign named_unready[tlb] = fill_valid_q && fill_named[tlb] && !dut.copy_ready[tlb];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_age_q <= '0;
      held_copy_q <= '0;
      held_op_q <= '0;
      credit_run_q <= '0;
      unready_run_q <= '0;
    end else begin
      held_age_q <= fill_held ? ghost_step(held_age_q) : '0;
      if (!fill_held) begin
        held_copy_q <= '0;
        held_op_q   <= '0;
      end else if (named_unready != '0) begin
        held_copy_q <= ghost_step(held_copy_q);
      end else begin
        held_op_q <= ghost_step(held_op_q);
      end
      credit_run_q <= !fill_free ? ghost_step(credit_run_q) : '0;
      for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
        unready_run_q[tlb] <= !dut.copy_ready[tlb] ? ghost_step(unready_run_q[tlb]) : '0;
      end
    end
  end

  // The front end holds a fill back only while a TLB that it names has every copy in use, or
  // in the first two cycles of an operation, and for at most HoldBound cycles. The slice's
  // link then lacks a credit for at most one cycle more.
  fill_held_reason :
  assert property (@(posedge clk_i) !rst_ni || !fill_held || op_start || named_unready != '0);
  fill_held_in_time :
  assert property (@(posedge clk_i) !rst_ni || int'(held_age_q) <= HoldBound);
  fill_credit_in_time :
  assert property (@(posedge clk_i) !rst_ni || !FillLink || int'(credit_run_q) <= CreditStall);

  helper_held_split :
  assert property (@(posedge clk_i)
      !rst_ni || int'(held_age_q) == int'(held_copy_q) + int'(held_op_q));
  helper_held_copy_bound :
  assert property (@(posedge clk_i) !rst_ni || int'(held_copy_q) <= BlockBound);
  helper_held_op_idle :
  assert property (@(posedge clk_i) !rst_ni || Invalidations || held_op_q == '0);
  helper_credit_run :
  assert property (@(posedge clk_i)
      !rst_ni || fill_free || (FillLink ? credit_run_q <= held_age_q : credit_run_q == held_age_q));

  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_held_copy
    logic holder;

    always_comb begin
      holder = 1'b0;
      for (int unsigned waiter = 0; waiter < Waits; waiter++) begin
        if (wait_tlb[waiter] == 1'(tlb) &&
            (wait_state[waiter] == StateCopy || wait_state[waiter] == StatePipe)) begin
          holder = 1'b1;
        end
      end
    end

    helper_held_copy :
    assert property (@(posedge clk_i)
        !rst_ni || !named_unready[tlb] || unready_run_q[tlb] >= held_copy_q);
    helper_held_start :
    assert property (@(posedge clk_i)
        !rst_ni || dut.copy_ready[tlb] || unready_run_q[tlb] != '0 || held_age_q == '0);
    helper_held_op_ready :
    assert property (@(posedge clk_i) !rst_ni || held_op_q == '0 || !named_unready[tlb]);
    helper_run_holder :
    assert property (@(posedge clk_i)
        !rst_ni || unready_run_q[tlb] == '0 || holder ||
        (Invalidations && unready_run_q[tlb] == 1 && dut.copy_ready[tlb]));
    helper_run_same :
    assert property (@(posedge clk_i)
        !rst_ni || Invalidations || unready_run_q[tlb] == unready_age_q[tlb]);
    phase_run :
    assert property (@(posedge clk_i) !rst_ni || int'(unready_run_q[tlb]) <= BlockBound);
  end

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
      .watch_pending_i(u_props.watch_pending_q),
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

  // A candidate holds its waiter's miss, and only the candidate is in that state
  for (genvar tlb = 0; tlb < NumTlbs; tlb++) begin : gen_cand_bound
    logic all_busy;
    logic [Misses-1:0] own_entry;

    always_comb begin
      all_busy = 1'b1;
      for (int unsigned index = 0; index < L1MissPerTlb; index++) begin
        own_entry[tlb*L1MissPerTlb+index] = 1'b1;
        if (!entry_busy[tlb*L1MissPerTlb+index] ||
            entry_age_q[tlb*L1MissPerTlb+index] < cand_age_q[tlb]) begin
          all_busy = 1'b0;
        end
      end
    end

    helper_cand_key :
    assert property (@(posedge clk_i)
        !rst_ni || !cand_valid[tlb] ||
        (cand_walk[tlb] == wait_walk[cand_index[tlb]] &&
         cand_store[tlb] == wait_store[cand_index[tlb]] &&
         cand_regime[tlb] == wait_regime[cand_index[tlb]] &&
         cand_rights[tlb] == wait_rights[cand_index[tlb]] && cand_home[tlb]));
    helper_cand_wait :
    assert property (@(posedge clk_i)
        !rst_ni || !cand_valid[tlb] || cand_age_q[tlb] == '0 || all_busy);
    helper_cand_idle :
    assert property (@(posedge clk_i) !rst_ni || cand_valid[tlb] || cand_age_q[tlb] == '0);
    phase_cand :
    assert property (@(posedge clk_i) !rst_ni || int'(cand_age_q[tlb]) <= figures.entry);
  end

  // Follow every waiter through its states
  for (genvar waiter = 0; waiter < Waits; waiter++) begin : gen_wait_bound
    logic [2:0] state;
    logic [MissIndexWidth:0] entry_index;
    wait_index_t replay_distance;
    wait_index_t park_distance;
    logic [2:0] port;
    int unsigned cand_left;
    int unsigned park_potential;

    assign state = wait_state[waiter];
    assign port = 3'(dut.u_resp.waiter_q[waiter].port);
    assign entry_index = {wait_tlb[waiter], wait_miss[waiter]};
    assign replay_distance = wait_index_t'(waiter) - replay_pointer[port];
    assign park_distance = wait_index_t'(waiter) - park_pointer[wait_tlb[waiter]];
    assign cand_left = cand_valid[wait_tlb[waiter]] ?
        figures.entry - int'(cand_age_q[wait_tlb[waiter]]) : 0;
    assign park_potential = scaled(4'(park_distance), figures.entry + 1) + cand_left;

    helper_wait_state :
    assert property (@(posedge clk_i) !rst_ni || state != 3'd7);
    helper_wait_port :
    assert property (@(posedge clk_i) !rst_ni || state == '0 || int'(port) < L1Ports);
    helper_wait_cand :
    assert property (@(posedge clk_i)
        !rst_ni || state != StateCand ||
        (cand_valid[wait_tlb[waiter]] && cand_index[wait_tlb[waiter]] == wait_index_t'(waiter)));
    helper_wait_miss :
    assert property (@(posedge clk_i)
        !rst_ni || state != StateMiss ||
        (entry_busy[entry_index] && miss_age_q[waiter] <= entry_age_q[entry_index] &&
         (!wait_walk[waiter] || entry_walk[entry_index]) &&
         wait_regime[waiter] == entry_regime[entry_index] &&
         (!wait_store[waiter] || (entry_store[entry_index] && walk_serves(
        entry_rights[entry_index], wait_rights[waiter], wait_regime[waiter]
    )))));
    helper_wait_copy :
    assert property (@(posedge clk_i)
        !rst_ni || !(state == StateCopy || state == StatePipe || state == StateFill) ||
        ((!wait_store[waiter] || store_ready(
        copy_vs_perm[wait_tlb[waiter]][wait_copy[waiter]],
        copy_g_perm[wait_tlb[waiter]][wait_copy[waiter]],
        copy_fault[wait_tlb[waiter]][wait_copy[waiter]],
        copy_store_fault[wait_tlb[waiter]][wait_copy[waiter]],
        wait_regime[waiter],
        wait_rights[waiter]
    )) && (!wait_walk[waiter] || copy_walked[wait_tlb[waiter]][wait_copy[waiter]])));
    helper_wait_fill :
    assert property (@(posedge clk_i)
        !rst_ni || state != StateFill ||
        ((Invalidations || dut.u_resp.accept_q) && replay_age_q[waiter] == '0 &&
         blocked_age_q == '0));
    helper_wait_copy_age :
    assert property (@(posedge clk_i)
        !rst_ni || state != StateCopy || (replay_age_q[waiter] != '0 && port_replaying[port]));
    helper_wait_unready :
    assert property (@(posedge clk_i)
        !rst_ni || unready_age_q[wait_tlb[waiter]] == '0 ||
        (state != StateFill && (state != StateCopy ||
                                replay_age_q[waiter] >= unready_age_q[wait_tlb[waiter]])));
    helper_wait_run :
    assert property (@(posedge clk_i)
        !rst_ni || unready_run_q[wait_tlb[waiter]] == '0 ||
        (state != StateFill && (state != StateCopy ||
                                replay_age_q[waiter] >= unready_run_q[wait_tlb[waiter]])));
    phase_replay :
    assert property (@(posedge clk_i)
        !rst_ni || !(state == StateCopy || state == StateFill) ||
        int'(replay_age_q[waiter]) + int'(replay_distance) <= ReplayBound);
    phase_park :
    assert property (@(posedge clk_i)
        !rst_ni || state != StatePark || int'(park_age_q[waiter]) + park_potential <= figures.park);
  end

  // A replay answers from its own copy
  for (genvar port = 0; port < L1Ports; port++) begin : gen_replay_copy
    logic replaying;
    wait_index_t waiter;
    copy_index_t copy;

    assign replaying = dut.u_resp.s2_valid_q[port] && dut.u_resp.s2_replay_q[port];
    assign waiter = dut.u_resp.s2_waiter_q[port];
    assign copy = dut.u_resp.s2_copy_q[port];

    helper_replay_copy :
    assert property (@(posedge clk_i) !rst_ni || !replaying || copy == wait_copy[waiter]);
  end

  // Time left to the watched response, by where the watched lookup is
  function automatic int unsigned rounds_left(logic walk_required);
    return walk_required ? LastPipe : figures.first_pipe;
  endfunction

  int unsigned watch_left;
  logic watch_found;

  always_comb begin
    watch_left  = 0;
    watch_found = 1'b0;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (rsp_valid[port] && rsp[port].tag == WatchTag) watch_found = 1'b1;
      if (dut.u_resp.s2_valid_q[port] && dut.u_resp.s2_req_q[port].tag == WatchTag) begin
        watch_found = 1'b1;
        if (!dut.u_resp.s2_replay_q[port]) begin
          watch_left = 1 + figures.round + figures.first_pipe;
        end else begin
          watch_left = rounds_left(wait_walk[dut.u_resp.s2_waiter_q[port]]) - 1;
        end
      end
    end
    for (int unsigned waiter = 0; waiter < Waits; waiter++) begin
      logic tlb;
      logic [MissIndexWidth:0] entry;
      int unsigned pipe;
      int unsigned copy_left;
      int unsigned miss_left;
      int unsigned cand_left;
      tlb = wait_tlb[waiter];
      entry = {tlb, wait_miss[waiter]};
      pipe = rounds_left(wait_walk[waiter]);
      copy_left = ReplayBound + 1 + pipe;
      miss_left = figures.entry + 1 + copy_left;
      cand_left = figures.entry + 1 + miss_left;
      if (wait_state[waiter] != '0 && dut.u_resp.waiter_q[waiter].req.tag == WatchTag) begin
        watch_found = 1'b1;
        case (int'(wait_state[waiter]))
          StatePipe: watch_left = pipe;
          StateCopy, StateFill: watch_left = copy_left - int'(replay_age_q[waiter]);
          StateMiss: watch_left = miss_left - int'(entry_age_q[entry]);
          StateCand: watch_left = cand_left - int'(cand_age_q[tlb]);
          default: watch_left = figures.park + 1 + cand_left - int'(park_age_q[waiter]);
        endcase
      end
    end
  end

  helper_watch_left :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.watch_pending_q || Invalidations ||
      (watch_found && int'(u_props.watch_age_q) + watch_left <= figures.response - 1));

  // The watched lookup is answered within the bound that the slice's figures give
  rsp_within_figures :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.watch_pending_q || Invalidations ||
      int'(u_props.watch_age_q) < figures.response);

  // Invalidations on the channel
  if (Invalidations) begin : gen_inv
    localparam int unsigned SweepCycles = (TlbEntries + CoverLanes - 1) / CoverLanes;
    localparam int unsigned AckPhase = SweepCycles + 2;
    localparam int unsigned PhaseLimit = 15;
    localparam int unsigned History = FvCfg.InvHistory + 1;

    // Channel: one operation at a time, held until acknowledged and numbered one past the
    // epoch counter, which steps in the cycle the operation leaves
    logic         valid_q;
    logic         acked_q;
    inv_t         inv_q;
    epoch_t       epoch_q;
    logic   [3:0] phase_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        acked_q <= 1'b0;
        phase_q <= 4'(PhaseLimit);
      end else begin
        valid_q <= inv_valid_i;
        acked_q <= inv_valid_i && (acked_q || inv_ack);
        if (inv_valid_i && !valid_q) phase_q <= 4'd1;
        else if (phase_q != 4'(PhaseLimit)) phase_q <= phase_q + 1'b1;
      end
      inv_q   <= inv_i;
      epoch_q <= epoch_i;
    end

    // First two cycles of the operation on the channel
    assign op_start = (inv_valid_i && !valid_q) || phase_q == 4'd1;

    assume_inv_stable :
    assume property (@(posedge clk_i) !(valid_q && inv_valid_i) || inv_i == inv_q);
    assume_inv_held :
    assume property (@(posedge clk_i) !valid_q || acked_q || inv_valid_i);
    assume_inv_number :
    assume property (@(posedge clk_i) !inv_valid_i || valid_q || inv_i.epoch == epoch_i + 1'b1);
    assume_epoch_step :
    assume property (@(posedge clk_i)
        !started_q || !rst_ni || epoch_i == epoch_q + epoch_t'(valid_q && !inv_valid_i));

    // A fill that answers a miss entry allocated since the last operation carries the
    // epoch counter. Other fills carry any epoch, so the receipt check may refuse them.
    assume_fill_epoch :
    assume property (@(posedge clk_i)
        !calm || !fill_new || (fill_waiters_i & fresh_q) == '0 || fill_epoch_i == epoch_i);

    // The L1 follows the operation from its first cycle to the acknowledgment
    logic timing_ok;

    assign timing_ok = dut.u_epoch.seen_q == valid_q &&
        dut.u_epoch.second_q == (phase_q == 4'd1) &&
        dut.u_epoch.sweep_q == (phase_q >= 4'd2 && int'(phase_q) < AckPhase) &&
        (!dut.u_epoch.sweep_q || int'(dut.u_epoch.group_q) == int'(phase_q) - 2) &&
        dut.u_epoch.ack_q == (int'(phase_q) == AckPhase) && phase_q != '0 &&
        (valid_q ? (int'(phase_q) > AckPhase || !acked_q) :
                   (int'(phase_q) > AckPhase && !acked_q));

    helper_inv_timing :
    assert property (@(posedge clk_i) !rst_ni || !started_q || timing_ok);

    // The history holds the operations newest first, one epoch apart, the newest one
    // numbered by the epoch counter once it has left the channel
    logic history_ok;

    always_comb begin
      epoch_t top;
      top = epoch_i + epoch_t'(valid_q && inv_valid_i);
      history_ok = !dut.u_epoch.history_q[0].valid || dut.u_epoch.history_q[0].op.epoch == top;
      for (int unsigned index = 1; index < History; index++) begin
        epoch_t newer;
        newer = dut.u_epoch.history_q[index-1].op.epoch;
        if (dut.u_epoch.history_q[index].valid && (!dut.u_epoch.history_q[index-1].valid ||
            dut.u_epoch.history_q[index].op.epoch + 1'b1 != newer)) begin
          history_ok = 1'b0;
        end
      end
    end

    helper_inv_history :
    assert property (@(posedge clk_i) !rst_ni || !started_q || history_ok);

    // A fill held with its copies free is held by the first two cycles of an operation
    helper_held_op :
    assert property (@(posedge clk_i)
        !rst_ni || held_op_q == '0 ||
        (fill_valid_q && int'(held_op_q) <= int'(phase_q) && phase_q <= 4'd2));

    // Entries allocated before the channel went quiet count from the same cycle
    for (genvar entry = 0; entry < Misses; entry++) begin : gen_old_entry
      helper_old_entry :
      assert property (@(posedge clk_i)
          !rst_ni || !entry_busy[entry] || fresh_q[entry] || entry_age_q[entry] == calm_age_q);
    end

    helper_fresh_fill :
    assert property (@(posedge clk_i)
        !rst_ni || !calm || !fill_valid_q || (fill_q.waiters & fresh_q & entry_busy) == '0 ||
        fill_q.fill.epoch == epoch_i);
    helper_fresh_next :
    assert property (@(posedge clk_i)
        !rst_ni || !calm || !fill_next_valid_q ||
        (fill_next_q.waiters & fresh_q & entry_busy) == '0 || fill_next_q.fill.epoch == epoch_i);

    // A refused fill and a stale copy come only early in the quiet time
    for (genvar waiter = 0; waiter < Waits; waiter++) begin : gen_quiet_wait
      logic [2:0] state;
      logic stale;

      assign state = wait_state[waiter];
      assign stale = copy_stale[wait_tlb[waiter]][wait_copy[waiter]];

      helper_fill_late :
      assert property (@(posedge clk_i)
          !rst_ni || !calm || state != StateFill || dut.u_resp.accept_q ||
          int'(calm_age_q) <= figures.entry + 1);
      helper_stale_copy :
      assert property (@(posedge clk_i)
          !rst_ni || !stale || !(state == StateCopy || state == StateFill) ||
          replay_age_q[waiter] >= calm_age_q);
      helper_stale_pipe :
      assert property (@(posedge clk_i)
          !rst_ni || !stale || state != StatePipe || int'(calm_age_q) <= ReplayBound + 1);
    end

    // Bound from the later of acceptance and the last operation on the channel
    alp_core_front_inv_props #(
        .QuietBound(MaxFigures.quiet)
    ) u_inv_props (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_valid_i(req_valid_i),
        .req_i      (req),
        .req_ready_i(req_ready),
        .rsp_valid_i(rsp_valid),
        .rsp_i      (rsp),
        .inv_valid_i(inv_valid_i),
        .watch_tag_i(WatchTag)
    );

    // Time left: the quiet time in which old fills and copies may still send the watched
    // lookup round again, then the phases of a lookup that meets none of them
    int unsigned quiet_left;

    assign quiet_left = int'(calm_age_q) < figures.quiet_start ?
        figures.quiet_start - int'(calm_age_q) + figures.response - 1 : watch_left;

    helper_quiet_age :
    assert property (@(posedge clk_i)
        !rst_ni || !u_inv_props.watch_pending_q ||
        int'(u_inv_props.watch_age_q) <= int'(calm_age_q));
    helper_quiet_left :
    assert property (@(posedge clk_i)
        !rst_ni || !u_inv_props.watch_pending_q ||
        (watch_found && int'(u_inv_props.watch_age_q) + quiet_left <= figures.quiet - 1));
    rsp_after_inv_figures :
    assert property (@(posedge clk_i)
        !rst_ni || !u_inv_props.watch_pending_q || int'(u_inv_props.watch_age_q) < figures.quiet);

    // Reach a refused fill and a watched answer after an operation. A replay that reads a
    // stale copy needs three waiters of one port on one fill and lies beyond the cover depth.
    cover_refused_fill :
    cover property (@(posedge clk_i) rst_ni && fill_pop[0] && !dut.fill_accept);
    cover_answer_after_inv :
    cover property (@(posedge clk_i)
        rst_ni && watch_answered && phase_q != 4'(PhaseLimit) && int'(phase_q) > AckPhase);
  end else begin : gen_no_inv
    assign op_start = 1'b0;
  end

  // Reachability of the cases the proofs are about
  logic watch_slow;
  logic watch_merged;

  assign watch_slow   = u_props.watch_pending_q && watch_answered && u_props.watch_age_q >= 8;
  assign watch_merged = fill_new && $countones(fill_waiters_i) >= 2;

  cover_slow_answer :
  cover property (@(posedge clk_i) rst_ni && watch_slow);
  cover_merged_fill :
  cover property (@(posedge clk_i) rst_ni && watch_merged);

  // Reach a second round and a fill sent after the buffer was free
  logic watch_walked;
  logic fill_late;

  always_comb begin
    watch_walked = 1'b0;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (port_replaying[port] && dut.u_resp.s2_req_q[port].tag == WatchTag &&
          dut.u_resp.need_miss[port]) begin
        watch_walked = 1'b1;
      end
    end
    fill_late = 1'b0;
    for (int unsigned index = 0; index < Misses; index++) begin
      if (fill_new && fill_waiters_i[index] && owed_wait_q[index] != '0) fill_late = 1'b1;
    end
  end

  cover_clean_store_fill :
  cover property (@(posedge clk_i)
      rst_ni && fill_new && (fill_waiters_i & entry_store) != '0 && fill_dirty_i == '0 &&
      fill_fault_i == FAULT_NONE && fill_store_fault_i == FAULT_NONE);
  cover_link_stall :
  cover property (@(posedge clk_i) rst_ni && dut.link_valid_q[0] && !link_ready && entry_busy != '0);
  cover_second_round :
  cover property (@(posedge clk_i) rst_ni && watch_walked);
  cover_fill_late :
  cover property (@(posedge clk_i) rst_ni && fill_late);

  // Reach two store entries of one page, one whose walk does not serve the other's store
  logic split_stores;

  always_comb begin
    split_stores = 1'b0;
    for (int unsigned first = 0; first < L1MissPerTlb; first++) begin
      for (int unsigned second = 0; second < L1MissPerTlb; second++) begin
        if (first != second && entry_busy[first] && entry_busy[second] && entry_store[first] &&
            entry_store[second] &&
            dut.u_dtlb.u_miss.key_q[first].vpn == dut.u_dtlb.u_miss.key_q[second].vpn &&
            !walk_serves(
                entry_rights[first], entry_rights[second], entry_regime[first]
            )) begin
          split_stores = 1'b1;
        end
      end
    end
  end

  cover_split_stores :
  cover property (@(posedge clk_i) rst_ni && split_stores);

endmodule
