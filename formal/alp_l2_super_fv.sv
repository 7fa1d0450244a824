// Superpage array proof harness
module alp_l2_super_fv
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type entry_t = alp_pkg::entry_t,
    parameter int unsigned SuperEntries = 4,
    localparam int unsigned SlotWidth = $clog2(SuperEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic                        shared_ids_i,
    input lookup_key_t                 s1_key_i,
    input logic                        s1_any_asid_i,
    input logic         [SuperEntries-1:0] s2_match_i,
    input logic         [SuperEntries-1:0] s3_clear_i,
    input logic                        s3_fill_i,
    input logic         [   SlotWidth-1:0] s3_fill_slot_i,
    input entry_t                      s3_fill_entry_i,
    input guest_region_t               s3_fill_guest_region_i,
    input logic                        s3_touch_i,
    input logic         [   SlotWidth-1:0] s3_touch_slot_i,
    input logic                        flash_i,
    input inv_t                        inv_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.L2Sets = 4;
    cfg.SuperEntries = SuperEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();

  logic [SuperEntries-1:0] s1_match;
  logic                    s2_hit;
  logic [   SlotWidth-1:0] s2_slot;
  entry_t                  s2_entry;
  logic [SuperEntries-1:0] valid;
  logic [   SlotWidth-1:0] victim;

  alp_l2_super #(
      .Cfg(FvCfg)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .shared_ids_i        (shared_ids_i),
      .s1_key_i            (s1_key_i),
      .s1_any_asid_i       (s1_any_asid_i),
      .s1_match_o          (s1_match),
      .s2_match_i          (s2_match_i),
      .s2_hit_o            (s2_hit),
      .s2_slot_o           (s2_slot),
      .s2_entry_o          (s2_entry),
      .valid_o             (valid),
      .victim_o            (victim),
      .s3_clear_i          (s3_clear_i),
      .s3_fill_i           (s3_fill_i),
      .s3_fill_slot_i      (s3_fill_slot_i),
      .s3_fill_entry_i     (s3_fill_entry_i),
      .s3_fill_guest_region_i(s3_fill_guest_region_i),
      .s3_touch_i          (s3_touch_i),
      .s3_touch_slot_i     (s3_touch_slot_i),
      .flash_i             (flash_i),
      .inv_i               (inv_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Superpage fills keep their entry within its leaf
  assume_fill_sizes :
  assume property (@(posedge clk_i) !s3_fill_i ||
      (s3_fill_entry_i.size inside {SIZE_2M, SIZE_1G} &&
       s3_fill_entry_i.leaf_size >= s3_fill_entry_i.size &&
       s3_fill_entry_i.leaf_size <= SIZE_512G));

endmodule
