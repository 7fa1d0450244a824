// Shootdown controller cover points
module alp_cover_shootdown
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fence_valid_i[Cfg.NumCores],
    input fence_req_t fence_i[Cfg.NumCores],
    input logic fence_pop_i[Cfg.NumCores],
    input logic cmd_valid_i,
    input logic cmd_ready_i,
    input logic walk_starving_i,
    input logic inv_valid_i
);

  // Fence kinds taken this cycle, one bit each
  typedef enum int {
    SfenceAddrAsid,
    SfenceAsid,
    SfenceAll,
    VvmaAddr,
    VvmaAsid,
    GvmaAddr,
    GvmaVmid,
    GvmaAll,
    Global,
    Local,
    Barrier,
    Kinds
  } kind_e;

  logic [Kinds-1:0] kinds;
  logic waiting;

  always_comb begin
    kinds = '0;
    waiting = 1'b0;
    for (int core = 0; core < Cfg.NumCores; core++) begin
      if (fence_valid_i[core]) waiting = 1'b1;
      if (fence_valid_i[core] && fence_pop_i[core]) begin
        case (fence_i[core].op)
          FENCE_SFENCE_VMA: begin
            if (fence_i[core].addr_valid && fence_i[core].asid_valid) kinds[SfenceAddrAsid] = 1'b1;
            if (!fence_i[core].addr_valid && fence_i[core].asid_valid) kinds[SfenceAsid] = 1'b1;
            if (!fence_i[core].addr_valid && !fence_i[core].asid_valid) kinds[SfenceAll] = 1'b1;
          end
          FENCE_HFENCE_VVMA: begin
            if (fence_i[core].addr_valid) kinds[VvmaAddr] = 1'b1;
            if (!fence_i[core].addr_valid && fence_i[core].asid_valid) kinds[VvmaAsid] = 1'b1;
          end
          FENCE_HFENCE_GVMA: begin
            if (fence_i[core].addr_valid) kinds[GvmaAddr] = 1'b1;
            if (!fence_i[core].addr_valid && fence_i[core].vmid_valid) kinds[GvmaVmid] = 1'b1;
            if (!fence_i[core].addr_valid && !fence_i[core].vmid_valid) kinds[GvmaAll] = 1'b1;
          end
          default: kinds[Barrier] = 1'b1;
        endcase
        if (fence_i[core].op != FENCE_INVAL_IR) begin
          if (fence_i[core].global_op) kinds[Global] = 1'b1;
          else kinds[Local] = 1'b1;
        end
      end
    end
  end

  cp_sfence_address_asid : cover property (@(posedge clk_i) disable iff (!rst_ni)
    kinds[SfenceAddrAsid]);
  cp_sfence_asid : cover property (@(posedge clk_i) disable iff (!rst_ni) kinds[SfenceAsid]);
  cp_sfence_all : cover property (@(posedge clk_i) disable iff (!rst_ni) kinds[SfenceAll]);
  cp_hfence_vvma_address : cover property (@(posedge clk_i) disable iff (!rst_ni)
    kinds[VvmaAddr]);
  cp_hfence_vvma_asid : cover property (@(posedge clk_i) disable iff (!rst_ni) kinds[VvmaAsid]);
  cp_hfence_gvma_address : cover property (@(posedge clk_i) disable iff (!rst_ni)
    kinds[GvmaAddr]);
  cp_hfence_gvma_vmid : cover property (@(posedge clk_i) disable iff (!rst_ni) kinds[GvmaVmid]);
  cp_hfence_gvma_all : cover property (@(posedge clk_i) disable iff (!rst_ni) kinds[GvmaAll]);
  cp_global_operation : cover property (@(posedge clk_i) disable iff (!rst_ni) kinds[Global]);
  cp_local_operation : cover property (@(posedge clk_i) disable iff (!rst_ni) kinds[Local]);
  cp_inval_ir_barrier : cover property (@(posedge clk_i) disable iff (!rst_ni) kinds[Barrier]);
  cp_tag_policy_command : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && cmd_ready_i);
  cp_starvation_hold : cover property (@(posedge clk_i) disable iff (!rst_ni)
    walk_starving_i && waiting && !inv_valid_i);

endmodule

bind alp_shootdown alp_cover_shootdown #(
    .Cfg(Cfg)
) u_cover_shootdown (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fence_valid_i  (fence_valid_i),
    .fence_i        (fence_i),
    .fence_pop_i    (fence_pop_o),
    .cmd_valid_i    (cmd_valid_i),
    .cmd_ready_i    (cmd_ready_o),
    .walk_starving_i(walk_starving_i),
    .inv_valid_i    (inv_valid_o)
);
