// Response unit invariants for induction
module alp_resp_inv
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter int unsigned Waits = 4,
    localparam int unsigned WaitIndexWidth = $clog2(Waits)
) (
    input logic clk_i,
    input logic rst_ni,

    // Watched tag and whether it is outstanding
    input req_tag_t watch_tag_i,
    input logic     watch_pending_i,

    // Waiting requests
    input logic        [2:0] state_i      [Waits],
    input lookup_req_t       waiter_req_i [Waits],
    input port_id_t          waiter_port_i[Waits],

    // Stage 2 and the response registers
    input logic                      s2_valid_i [L1Ports],
    input logic                      s2_replay_i[L1Ports],
    input logic [WaitIndexWidth-1:0] s2_waiter_i[L1Ports],
    input lookup_req_t               s2_req_i   [L1Ports],
    input logic                      rsp_valid_i[L1Ports],
    input lookup_rsp_t               rsp_i      [L1Ports],

    // Park candidates
    input logic                      cand_valid_i[NumTlbs],
    input logic [WaitIndexWidth-1:0] cand_index_i[NumTlbs]
);

  // Waiter states as the unit numbers them
  localparam int unsigned StateFree = 0;
  localparam int unsigned StateCand = 2;
  localparam int unsigned StatePipe = 5;

  int unsigned holders;
  int unsigned free_count;
  int unsigned fresh_count;
  logic        replays_apart;
  logic        replays_match;
  logic        pipes_held;
  logic        cands_ok;

  always_comb begin
    holders = 0;
    free_count = 0;
    fresh_count = 0;
    replays_apart = 1'b1;
    replays_match = 1'b1;
    pipes_held = 1'b1;
    cands_ok = 1'b1;

    // Count the places that hold the watched request
    for (int unsigned index = 0; index < Waits; index++) begin
      if (int'(state_i[index]) == StateFree) free_count++;
      else if (waiter_req_i[index].tag == watch_tag_i) holders++;
    end
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (s2_valid_i[port] && !s2_replay_i[port]) begin
        fresh_count++;
        if (s2_req_i[port].tag == watch_tag_i) holders++;
      end
      if (rsp_valid_i[port] && rsp_i[port].tag == watch_tag_i) holders++;
    end

    // A replay in stage 2 owns its waiter alone and carries its request
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (s2_valid_i[port] && s2_replay_i[port]) begin
        if (int'(state_i[s2_waiter_i[port]]) != StatePipe) replays_match = 1'b0;
        if (s2_req_i[port] != waiter_req_i[s2_waiter_i[port]]) replays_match = 1'b0;
        if (waiter_port_i[s2_waiter_i[port]] != port_id_t'(port)) replays_match = 1'b0;
        for (int unsigned other = port + 1; other < L1Ports; other++) begin
          if (s2_valid_i[other] && s2_replay_i[other] && s2_waiter_i[other] == s2_waiter_i[port]) begin
            replays_apart = 1'b0;
          end
        end
      end
    end

    // Every waiter in the pipe has its replay in stage 2
    for (int unsigned index = 0; index < Waits; index++) begin
      if (int'(state_i[index]) == StatePipe) begin
        logic found;
        found = 1'b0;
        for (int unsigned port = 0; port < L1Ports; port++) begin
          if (s2_valid_i[port] && s2_replay_i[port] && s2_waiter_i[port] == WaitIndexWidth'(index)) begin
            found = 1'b1;
          end
        end
        if (!found) pipes_held = 1'b0;
      end
    end

    // A park candidate points at its waiting entry
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      if (cand_valid_i[tlb]) begin
        if (int'(state_i[cand_index_i[tlb]]) != StateCand) cands_ok = 1'b0;
        if ((int'(waiter_port_i[cand_index_i[tlb]]) >= ItlbPortIndex) != (tlb == ItlbIndex)) begin
          cands_ok = 1'b0;
        end
      end
    end
  end

  watch_held_once :
  assert property (@(posedge clk_i) !rst_ni || holders == (watch_pending_i ? 1 : 0));
  room_for_fresh :
  assert property (@(posedge clk_i) !rst_ni || free_count >= fresh_count);
  replay_owns_waiter :
  assert property (@(posedge clk_i) !rst_ni || (replays_apart && replays_match));
  pipe_has_replay :
  assert property (@(posedge clk_i) !rst_ni || pipes_held);
  candidate_waits :
  assert property (@(posedge clk_i) !rst_ni || cands_ok);

endmodule
