// Slice miss entry proof harness
module alp_l2_miss_fv
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter bit CheckTime = 1'b0,
    parameter int unsigned WalkRefusal = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic                                shared_ids_i,
    input logic                                s4_valid_i,
    input logic                                s4_core_i,
    input l1_miss_id_t                         s4_miss_id_i,
    input access_e                             s4_access_i,
    input logic           [               7:0] s4_match_i,
    input logic                                s4_same_as_last_i,
    input logic                                s4_retry_i,
    input logic           [ParkCountWidth-1:0] retries_in_flight_i,
    input logic                                park_pop_i,
    input logic                                close_i,
    input slice_miss_id_t                      close_index_i,
    input logic                                rewalk_i,
    input slice_miss_id_t                      rewalk_index_i,
    input logic                                free_i,
    input slice_miss_id_t                      free_index_i,
    input logic                                walk_ready_i
);

  localparam alp_cfg_t FvCfg = alp_fv_pkg::proof_cfg(Cfg, 2);
  localparam int unsigned Entries = FvCfg.SliceMissEntries;
  localparam int unsigned IndexWidth = SliceMissIdWidth;
  localparam int unsigned RefusedWidth = $clog2(WalkRefusal + 3);

  if (Entries != (1 << IndexWidth)) begin : gen_shape_check
    $error("alp_l2_miss_fv expects every miss index to name an entry");
  end

  // Misses carry only the fields that steer the entries
  miss_req_t s4_req;

  always_comb begin
    s4_req = '0;
    s4_req.core = core_id_t'(s4_core_i);
    s4_req.miss_id = s4_miss_id_i;
    s4_req.access = s4_access_i;
  end

  logic          [       Entries-1:0] s3_match;
  logic                               park_valid;
  miss_req_t                          park_req;
  logic          [ParkCountWidth-1:0] park_count;
  logic                               entry_valid[Entries];
  lookup_key_t                        entry_key  [Entries];
  l1_miss_mask_t                      waiters    [Entries] [FvCfg.NumCores];
  logic                               walk_valid;
  walk_req_t                          walk;

  alp_l2_miss #(
      .Cfg(FvCfg)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .shared_ids_i       (shared_ids_i),
      .s3_key_i           ('0),
      .s3_store_i         (1'b0),
      .s3_class_i         ('0),
      .s3_match_o         (s3_match),
      .s4_valid_i         (s4_valid_i),
      .s4_req_i           (s4_req),
      .s4_match_i         (s4_match_i[Entries-1:0]),
      .s4_same_as_last_i  (s4_same_as_last_i),
      .s4_retry_i         (s4_retry_i),
      .retries_in_flight_i(retries_in_flight_i),
      .park_valid_o       (park_valid),
      .park_req_o         (park_req),
      .park_pop_i         (park_pop_i),
      .park_count_o       (park_count),
      .entry_valid_o      (entry_valid),
      .entry_key_o        (entry_key),
      .waiters_o          (waiters),
      .close_i            (close_i),
      .close_index_i      (close_index_i),
      .rewalk_i           (rewalk_i),
      .rewalk_index_i     (rewalk_index_i),
      .free_i             (free_i),
      .free_index_i       (free_index_i),
      .walk_valid_o       (walk_valid),
      .walk_o             (walk),
      .walk_ready_i       (walk_ready_i),
      .epoch_i            ('0)
  );

  alp_l2_miss_props #(
      .Entries    (Entries),
      .IndexWidth (IndexWidth),
      .CheckTime  (CheckTime),
      .WalkRefusal(WalkRefusal)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pending_i      (dut.pending_q),
      .load_pending_i (dut.load_pending),
      .pending_index_i(dut.pending_index)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Keep the slice's rules on merges, closes, frees and re-walks
  logic merge_ok;
  logic entry_ops_ok;

  assign merge_ok = (s4_match_i[Entries-1:0] & ~(dut.valid_q & dut.open_q)) == '0 &&
      (!(s4_same_as_last_i && dut.last_alloc_q) || dut.valid_q[dut.last_index_q]) &&
      !(dut.merge && free_i && dut.merge_index == free_index_i);
  assign entry_ops_ok =
      (!close_i || (dut.valid_q[close_index_i] && dut.open_q[close_index_i])) &&
      (!free_i || (dut.valid_q[free_index_i] && !dut.open_q[free_index_i] &&
      !dut.pending_q[free_index_i])) &&
      (!rewalk_i || (dut.valid_q[rewalk_index_i] && dut.open_q[rewalk_index_i] &&
      !dut.pending_q[rewalk_index_i]));

  assume_merge :
  assume property (@(posedge clk_i) !rst_ni || merge_ok);
  assume_entry_ops :
  assume property (@(posedge clk_i) !rst_ni || entry_ops_ok);

  // Keep the slice's rules on retries and the parked ring
  assume_retries_reserved :
  assume property (@(posedge clk_i) !rst_ni || 32'(dut.free_count) >= 32'(retries_in_flight_i));
  assume_retry_placed :
  assume property (@(posedge clk_i) !rst_ni || !(s4_valid_i && s4_retry_i) || !dut.park);
  assume_park_bounded :
  assume property (@(posedge clk_i)
      !rst_ni || (32'(dut.park_count_q) + 32'(dut.park) <= ParkEntries &&
      !(park_pop_i && dut.park_count_q == '0)));

  // Refuse a walk request for at most WalkRefusal + 1 cycles in a row, counted as the slice
  // proofs count them
  logic [RefusedWidth-1:0] refused_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !walk_valid || walk_ready_i) refused_q <= '0;
    else refused_q <= refused_q + 1'b1;
  end

  if (CheckTime) begin : gen_refusal
    assume_walk_ready :
    assume property (@(posedge clk_i) !rst_ni || walk_ready_i || 32'(refused_q) <= WalkRefusal);
  end

  // Each load of another entry moves the pointer closer to a pending entry. Each cycle of its wait
  // is a refused cycle or a load, and the cycles still to come are at most the refusals left to
  // the walk register and WalkRefusal + 2 for each entry between the pointer and it.
  logic pointer_ok;
  logic wait_ok;

  always_comb begin
    pointer_ok = 1'b1;
    wait_ok = 32'(refused_q) <= WalkRefusal + 1 && (refused_q == '0 || walk_valid);
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      logic [IndexWidth-1:0] ahead;
      int unsigned refusals_left;
      ahead = IndexWidth'(entry) - dut.walk_index_q - 1'b1;
      refusals_left = walk_valid ? WalkRefusal + 1 - 32'(refused_q) : 0;
      if (!dut.pending_q[entry]) begin
        if (u_props.passed_q[entry] != '0 || u_props.waited_q[entry] != '0) pointer_ok = 1'b0;
      end else begin
        if (32'(u_props.passed_q[entry]) + 32'(ahead) > Entries - 1) pointer_ok = 1'b0;
        if (walk_valid && dut.walk_index_q == IndexWidth'(entry) && refused_q == '0) begin
          wait_ok = 1'b0;
        end
        if (32'(u_props.waited_q[entry]) + refusals_left + (WalkRefusal + 2) * 32'(ahead) >
            Entries * (WalkRefusal + 2) - 2) begin
          wait_ok = 1'b0;
        end
      end
    end
  end

  helper_pointer :
  assert property (@(posedge clk_i) !rst_ni || pointer_ok);

  if (CheckTime) begin : gen_wait_helper
    helper_wait :
    assert property (@(posedge clk_i) !rst_ni || wait_ok);
  end

endmodule
