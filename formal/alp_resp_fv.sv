// Fault and response unit proof harness
module alp_resp_fv
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter type l1_miss_key_t = alp_l1_pkg::l1_miss_key_t,
    parameter type l1_answer_t = alp_l1_pkg::l1_answer_t,
    // The invariant connections below name four waiting entries
    localparam int unsigned WaitEntries = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic starve_hold_i,

    // Core lookups, the watched one marked
    input logic        req_valid_i[L1Ports],
    input lookup_req_t req_i      [L1Ports],
    input logic        req_watched_i[L1Ports],

    // Both TLBs, free in every cycle
    input l1_answer_t                    answer_i       [L1Ports],
    input logic                          merge_hit_i    [L1Ports],
    input logic                          merge_leaving_i[L1Ports],
    input miss_index_t                   merge_index_i  [L1Ports],
    input logic                          park_done_i    [NumTlbs],
    input logic                          park_leaving_i [NumTlbs],
    input miss_index_t                   park_index_i   [NumTlbs],
    input logic                          fill_pop_i,
    input logic       [L1MissPerTlb-1:0] fill_mask_i    [NumTlbs],
    input logic                          fill_accept_i,
    input copy_index_t                   fill_copy_i    [NumTlbs]
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.RespWaitEntries = WaitEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();

  // Tags are only carried, so a watched tag of zero and one other tag stand for all values
  localparam req_tag_t WatchTag = '0;

  lookup_req_t req[L1Ports];

  always_comb begin
    for (int unsigned port = 0; port < L1Ports; port++) begin
      req[port] = req_i[port];
      req[port].tag = req_tag_t'(!req_watched_i[port]);
    end
  end

  logic         req_ready    [L1Ports];
  logic         rsp_valid    [L1Ports];
  lookup_rsp_t  rsp          [L1Ports];
  logic         lookup_valid [L1Ports];
  logic         replay       [L1Ports];
  copy_index_t  copy         [L1Ports];
  logic         merge_valid  [L1Ports];
  l1_miss_key_t merge_key    [L1Ports];
  logic         park_valid   [NumTlbs];
  l1_miss_key_t park_key     [NumTlbs];
  logic [CopySlots-1:0] copy_busy [NumTlbs];
  logic         hit          [L1Ports];
  logic         miss         [L1Ports];
  logic         starving;

  alp_resp #(
      .Cfg(FvCfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .lookup_valid_o (lookup_valid),
      .replay_o       (replay),
      .copy_o         (copy),
      .answer_i       (answer_i),
      .merge_valid_o  (merge_valid),
      .merge_key_o    (merge_key),
      .merge_hit_i    (merge_hit_i),
      .merge_leaving_i(merge_leaving_i),
      .merge_index_i  (merge_index_i),
      .park_valid_o   (park_valid),
      .park_key_o     (park_key),
      .park_done_i    (park_done_i),
      .park_leaving_i (park_leaving_i),
      .park_index_i   (park_index_i),
      .fill_pop_i     (fill_pop_i),
      .fill_mask_i    (fill_mask_i),
      .fill_accept_i  (fill_accept_i),
      .fill_copy_i    (fill_copy_i),
      .copy_busy_o    (copy_busy),
      .hit_o          (hit),
      .miss_o         (miss),
      .starving_o     (starving),
      .starve_hold_i  (starve_hold_i)
  );

  alp_core_front_props #(
      .Cfg(FvCfg)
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

  // Invariants over the unit's own state, for the induction
  alp_resp_inv #(
      .lookup_req_t(alp_l1_pkg::l1_req_t),
      .Waits       (WaitEntries)
  ) u_inv (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .watch_tag_i    (WatchTag),
      .watch_pending_i(u_props.watch_pending_q),
      .state_i        ('{dut.state_q[0], dut.state_q[1], dut.state_q[2], dut.state_q[3]}),
      .waiter_req_i   ('{dut.waiter_q[0].req, dut.waiter_q[1].req, dut.waiter_q[2].req,
                         dut.waiter_q[3].req}),
      .waiter_port_i  ('{dut.waiter_q[0].port, dut.waiter_q[1].port, dut.waiter_q[2].port,
                         dut.waiter_q[3].port}),
      .s2_valid_i     (dut.s2_valid_q),
      .s2_replay_i    (dut.s2_replay_q),
      .s2_waiter_i    (dut.s2_waiter_q),
      .s2_req_i       (dut.s2_req_q),
      .rsp_valid_i    (rsp_valid),
      .rsp_i          (rsp),
      .cand_valid_i   (dut.cand_valid_q),
      .cand_index_i   (dut.cand_index_q)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // The core reuses the watched tag only after its response, and never on two ports at once
  logic watch_busy;
  logic watch_answered;
  int unsigned watch_offers;

  assign watch_busy = u_props.watch_pending_q;

  always_comb begin
    watch_answered = 1'b0;
    watch_offers = 0;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (rsp_valid[port] && rsp[port].tag == WatchTag) watch_answered = 1'b1;
      if (req_valid_i[port] && req_watched_i[port]) watch_offers++;
    end
  end

  assume_watch_free :
  assume property (@(posedge clk_i) watch_offers == 0 || !watch_busy || watch_answered);
  assume_watch_once :
  assume property (@(posedge clk_i) watch_offers <= 1);

endmodule
