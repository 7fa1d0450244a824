// L2 slice fill properties
module alp_l2_slice_props
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter int unsigned FillBound = 4096,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned CoreWidth = NumCores > 1 ? $clog2(NumCores) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Request-link buffers and fill links
    input logic      req_valid_i [NumCores],
    input miss_req_t req_i       [NumCores],
    input logic      req_pop_i   [NumCores],
    input logic      fill_valid_i[NumCores],
    input l1_fill_t  fill_i      [NumCores],
    input logic      fill_ready_i[NumCores],

    // Miss followed by the proofs, any value held from reset
    input logic [CoreWidth-1:0] watch_core_i,
    input l1_miss_id_t          watch_miss_i
);

  localparam int unsigned AgeWidth = $clog2(FillBound + 1);

  typedef logic [AgeWidth-1:0] age_t;

  logic taken [NumCores];
  logic filled[NumCores];

  for (genvar core = 0; core < NumCores; core++) begin : gen_links
    assign taken[core]  = req_valid_i[core] && req_pop_i[core];
    assign filled[core] = fill_valid_i[core] && fill_ready_i[core];
  end

`ifdef FORMAL
  // Follow the watched miss from its pop to its fill
  logic watch_taken;
  logic watch_filled;
  logic watch_pending_q;
  age_t watch_age_q;

  always_comb begin
    watch_taken  = 1'b0;
    watch_filled = 1'b0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (CoreWidth'(core) == watch_core_i) begin
        watch_taken  = taken[core] && req_i[core].miss_id == watch_miss_i;
        watch_filled = filled[core] && fill_i[core].waiters[watch_miss_i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_pending_q <= 1'b0;
      watch_age_q <= '0;
    end else begin
      if (watch_pending_q && watch_age_q != age_t'(FillBound)) watch_age_q <= watch_age_q + 1'b1;
      if (watch_filled) watch_pending_q <= 1'b0;
      if (watch_taken) begin
        watch_pending_q <= 1'b1;
        watch_age_q <= '0;
      end
    end
  end

  // One-expression forms for the property checker
  fill_expected :
  assert property (@(posedge clk_i) !rst_ni || !watch_filled || watch_pending_q);
  fill_in_time :
  assert property (@(posedge clk_i)
      !rst_ni || !watch_pending_q || watch_age_q < age_t'(FillBound));
`else
  logic unused_watch;
  assign unused_watch = ^{watch_core_i, watch_miss_i};

  for (genvar core = 0; core < NumCores; core++) begin : gen_checks
    // Misses popped and not yet filled
    l1_miss_mask_t owed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q <= '0;
      end else begin
        owed_q <= (owed_q & ~(filled[core] ? fill_i[core].waiters : '0)) |
            (taken[core] ? l1_miss_mask_t'(1) << req_i[core].miss_id : '0);
      end
    end

    // A fill names only misses that are owed one
    alp_l2_slice_fill_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        filled[core] |-> (fill_i[core].waiters & ~owed_q) == '0);

    // Every popped miss is filled within the bound
    property filled_in_time;
      l1_miss_id_t miss;
      (taken[core], miss = req_i[core].miss_id) |-> ##[1:FillBound]
          filled[core] && fill_i[core].waiters[miss];
    endproperty
    alp_l2_slice_fill_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) filled_in_time);
  end
`endif

endmodule
