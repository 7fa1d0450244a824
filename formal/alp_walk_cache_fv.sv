// Walk cache proof harness
module alp_walk_cache_fv
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter int unsigned KindIndex = 0,
    parameter int unsigned Entries = 4,
    parameter type wc_key_t = alp_walk_pkg::wc_key_t,
    parameter type wc_data_t = alp_walk_pkg::wc_data_t,
    parameter type inv_t = alp_pkg::inv_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic     shared_ids_i,
    input logic     lookup_valid_i,
    input wc_key_t  lookup_key_i,
    input level_t   probe_level_i,
    input logic     evict_i,
    input logic     install_valid_i,
    input wc_key_t  install_key_i,
    input wc_data_t install_data_i,
    input logic     inv_start_i,
    input inv_t     inv_i
);

  localparam wc_kind_e Kind = wc_kind_e'(KindIndex);

  logic     hit;
  wc_key_t  hit_key;
  wc_data_t hit_data;

  alp_walk_cache #(
      .Cfg    (Cfg),
      .Kind   (Kind),
      .Entries(Entries)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .shared_ids_i   (shared_ids_i),
      .lookup_valid_i (lookup_valid_i),
      .lookup_key_i   (lookup_key_i),
      .probe_level_i  (probe_level_i),
      .hit_o          (hit),
      .hit_key_o      (hit_key),
      .hit_data_o     (hit_data),
      .evict_i        (evict_i),
      .install_valid_i(install_valid_i),
      .install_key_i  (install_key_i),
      .install_data_i (install_data_i),
      .inv_start_i    (inv_start_i),
      .inv_i          (inv_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // The scheduler installs nothing in the first cycle of an operation
  assume_no_install_in_clear :
  assume property (@(posedge clk_i) !(install_valid_i && inv_start_i));

endmodule
