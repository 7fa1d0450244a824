// Tag cache proof harness
module alp_tag_cache_fv
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter int unsigned CacheEntries = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input tag_key_t  compare_key_i,
    input logic      write_i,
    input tag_word_t write_word_i,
    input logic      clear_i,
    input ppn_t      clear_first_i,
    input ppn_t      clear_last_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.TagCacheEntries = CacheEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();

  logic      hit;
  tag_word_t hit_word;

  alp_tag_cache #(
      .Cfg(FvCfg)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .compare_key_i(compare_key_i),
      .hit_o        (hit),
      .hit_word_o   (hit_word),
      .write_i      (write_i),
      .write_word_i (write_word_i),
      .clear_i      (clear_i),
      .clear_first_i(clear_first_i),
      .clear_last_i (clear_last_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // The engine writes nothing in the cycle of a clear
  assume_no_write_in_clear :
  assume property (@(posedge clk_i) !(write_i && clear_i));

endmodule
