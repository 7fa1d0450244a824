// Control registers and command queue
module alp_ctrl
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type apb_req_t = alp_pkg::apb_req_t,
    parameter type apb_rsp_t = alp_pkg::apb_rsp_t,
    parameter type ctrl_t = alp_pkg::ctrl_t
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // APB4 completer
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // Settings to the units
    output ctrl_t ctrl_o,

    // Tag-policy commands to the shootdown controller
    output logic cmd_valid_o,
    output ppn_t cmd_hpa_first_o,
    output ppn_t cmd_hpa_last_o,
    input  logic cmd_ready_i,
    input  logic cmd_done_i
);

  localparam int unsigned DataWidth = ApbDataWidth;
  localparam int unsigned StrobeWidth = ApbDataWidth / 8;
  localparam int unsigned ByteOffsetWidth = $clog2(StrobeWidth);
  localparam int unsigned HighWidth = 2 * DataWidth;
  localparam int unsigned QueueDepth = Cfg.CmdQueueDepth;
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [DataWidth-1:0] word_t;
  typedef logic [QueueLevelWidth-1:0] level_t;

  // Register offsets
  localparam reg_addr_t AddrId = 12'h000;
  localparam reg_addr_t AddrConfig = 12'h004;
  localparam reg_addr_t AddrCtrl = 12'h008;
  localparam reg_addr_t AddrTagBaseLo = 12'h010;
  localparam reg_addr_t AddrTagBaseHi = 12'h014;
  localparam reg_addr_t AddrTagRegionsLo = 12'h018;
  localparam reg_addr_t AddrTagRegionsHi = 12'h01C;
  localparam reg_addr_t AddrCmdBaseLo = 12'h020;
  localparam reg_addr_t AddrCmdBaseHi = 12'h024;
  localparam reg_addr_t AddrCmdPagesLo = 12'h028;
  localparam reg_addr_t AddrCmdPagesHi = 12'h02C;
  localparam reg_addr_t AddrCmdPush = 12'h030;
  localparam reg_addr_t AddrCmdStatus = 12'h034;

  // Identification and configuration fields
  localparam word_t IdValue = 32'h414C_0100;
  localparam int unsigned ConfigCoresLsb = 0;
  localparam int unsigned ConfigCoresWidth = 4;
  localparam int unsigned ConfigSlicesLsb = 4;
  localparam int unsigned ConfigSlicesWidth = 4;
  localparam int unsigned ConfigWalkersLsb = 8;
  localparam int unsigned ConfigWalkersWidth = 5;
  localparam int unsigned ConfigDtlbLsb = 16;
  localparam int unsigned ConfigDtlbWidth = 7;

  // Control and table fields
  localparam int unsigned CtrlTagEnableBit = 0;
  localparam int unsigned CtrlSharedIdsBit = 1;
  localparam int unsigned TagBaseAlignWidth = 3;
  localparam int unsigned TagRegionsWidth = PaWidth - 21;
  localparam int unsigned CmdPushBit = 0;

  // Status fields
  localparam int unsigned StatusLevelLsb = 0;
  localparam int unsigned StatusLevelWidth = 3;
  localparam int unsigned StatusBusyBit = 8;
  localparam int unsigned StatusDoneLsb = 16;
  localparam int unsigned StatusDoneWidth = 16;

  typedef logic [TagRegionsWidth-1:0] tag_regions_t;
  typedef logic [PaWidth-1:TagBaseAlignWidth] tag_base_t;
  typedef logic [StatusDoneWidth-1:0] done_count_t;
  typedef logic [PpnWidth:0] span_t;

  // The last page is added in two halves, the low one a cycle ahead
  localparam int unsigned SpanLowWidth = PpnWidth / 2;
  localparam int unsigned SpanHighWidth = PpnWidth - SpanLowWidth;

  typedef logic signed [SpanLowWidth+1:0] span_low_t;
  typedef logic [SpanHighWidth:0] span_high_t;

  typedef struct packed {
    ppn_t first;
    ppn_t last;
  } command_t;

  localparam level_t QueueFull = level_t'(QueueDepth);

  // Stop offering commands once this many are running, so the count cannot wrap
  localparam level_t InFlightLimit = level_t'(QueueDepth);

  if (QueueDepth < 1 || QueueDepth >= (1 << StatusLevelWidth)) begin : gen_depth_illegal
    $fatal(1, "alp_ctrl: command queue depth does not fit the status level field");
  end

  // Place a value in a register field
  function automatic word_t field(int unsigned value, int unsigned lsb, int unsigned width);
    word_t mask;
    mask = word_t'((64'd1 << width) - 64'd1);
    return (word_t'(value) & mask) << lsb;
  endfunction

  // Pack the configuration word
  function automatic word_t config_word();
    word_t value;
    value = field(Cfg.NumCores, ConfigCoresLsb, ConfigCoresWidth);
    value |= field(Cfg.NumSlices, ConfigSlicesLsb, ConfigSlicesWidth);
    value |= field(Cfg.NumWalkers, ConfigWalkersLsb, ConfigWalkersWidth);
    value |= field(Cfg.DtlbEntries, ConfigDtlbLsb, ConfigDtlbWidth);
    return value;
  endfunction

  localparam word_t ConfigValue = config_word();

  // Registers
  logic                         open_q;
  logic                         tag_enable_q;
  logic                         shared_ids_q;
  tag_base_t                    tag_base_q;
  tag_regions_t                 tag_regions_q;
  ppn_t                         cmd_base_q;
  ppn_t                         cmd_pages_q;
  level_t                       level_q;
  level_t                       in_flight_q;
  done_count_t                  done_count_q;
  command_t                     slot_q            [QueueDepth];

  // Access decode
  reg_addr_t                    word_addr;
  logic                         access;
  logic                         write_access;
  word_t                        strobe_mask;
  word_t                        read_view;
  word_t                        write_word;
  logic                         mapped;
  logic                         writable;
  logic                         push_request;
  logic                         push_refused;
  logic                         error;
  logic                         write_enable;

  // Wide register images
  logic         [HighWidth-1:0] tag_base_image;
  logic         [HighWidth-1:0] tag_regions_image;
  logic         [HighWidth-1:0] cmd_base_image;
  logic         [HighWidth-1:0] cmd_pages_image;
  word_t                        status_view;

  // Queue
  logic                         push;
  logic                         pop;
  level_t                       write_index;
  span_low_t                    span_low;
  span_low_t                    span_low_q;
  span_high_t                   span_carry;
  span_high_t                   span_high;
  command_t                     new_command;

  // Open the port once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign access = open_q && apb_req_i.psel && apb_req_i.penable;
  assign write_access = access && apb_req_i.pwrite;
  assign word_addr = {apb_req_i.paddr[ApbAddrWidth-1:ByteOffsetWidth], ByteOffsetWidth'(0)};

  // Protection and the byte offset select nothing
  logic unused_request;

  assign unused_request = ^{apb_req_i.pprot, apb_req_i.paddr[ByteOffsetWidth-1:0]};

  // Expand the byte strobes
  always_comb begin
    for (int unsigned lane = 0; lane < StrobeWidth; lane++) begin
      strobe_mask[lane*8+:8] = {8{apb_req_i.pstrb[lane]}};
    end
  end

  // Form the register images
  assign tag_base_image = HighWidth'({tag_base_q, TagBaseAlignWidth'(0)});
  assign tag_regions_image = HighWidth'(tag_regions_q);
  assign cmd_base_image = HighWidth'({cmd_base_q, PageOffsetWidth'(0)});
  assign cmd_pages_image = HighWidth'(cmd_pages_q);

  assign status_view =
      (word_t'(level_q) << StatusLevelLsb) |
      (word_t'(level_q != '0 || in_flight_q != '0) << StatusBusyBit) |
      (word_t'(done_count_q) << StatusDoneLsb);

  // Select the addressed register
  always_comb begin
    read_view = '0;
    mapped    = 1'b1;
    writable  = 1'b0;
    case (word_addr)
      AddrId: read_view = IdValue;
      AddrConfig: read_view = ConfigValue;
      AddrCtrl: begin
        read_view[CtrlTagEnableBit] = tag_enable_q;
        read_view[CtrlSharedIdsBit] = shared_ids_q;
        writable = 1'b1;
      end
      AddrTagBaseLo: begin
        read_view = tag_base_image[DataWidth-1:0];
        writable  = 1'b1;
      end
      AddrTagBaseHi: begin
        read_view = tag_base_image[HighWidth-1:DataWidth];
        writable  = 1'b1;
      end
      AddrTagRegionsLo: begin
        read_view = tag_regions_image[DataWidth-1:0];
        writable  = 1'b1;
      end
      AddrTagRegionsHi: begin
        read_view = tag_regions_image[HighWidth-1:DataWidth];
        writable  = 1'b1;
      end
      AddrCmdBaseLo: begin
        read_view = cmd_base_image[DataWidth-1:0];
        writable  = 1'b1;
      end
      AddrCmdBaseHi: begin
        read_view = cmd_base_image[HighWidth-1:DataWidth];
        writable  = 1'b1;
      end
      AddrCmdPagesLo: begin
        read_view = cmd_pages_image[DataWidth-1:0];
        writable  = 1'b1;
      end
      AddrCmdPagesHi: begin
        read_view = cmd_pages_image[HighWidth-1:DataWidth];
        writable  = 1'b1;
      end
      AddrCmdPush: writable = 1'b1;
      AddrCmdStatus: read_view = status_view;
      default: mapped = 1'b0;
    endcase
  end

  // Merge the written bytes into the register
  assign write_word = (read_view & ~strobe_mask) | (apb_req_i.pwdata & strobe_mask);

  // Refuse a push into a full queue or of an empty range. The push bit reads
  // as zero, so the push is decoded from the written byte alone.
  assign push_request = word_addr == AddrCmdPush && strobe_mask[CmdPushBit] &&
      apb_req_i.pwdata[CmdPushBit];
  assign push_refused = level_q == QueueFull || cmd_pages_q == '0;

  assign error = !mapped || (apb_req_i.pwrite && (!writable || (push_request && push_refused)));
  assign write_enable = write_access && !error;

  // Answer in the access phase without wait states
  assign apb_rsp_o.pready = access;
  assign apb_rsp_o.pslverr = access && error;
  assign apb_rsp_o.prdata = (access && !apb_req_i.pwrite && mapped) ? read_view : '0;

  // Update the writable registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_enable_q  <= 1'b0;
      shared_ids_q  <= 1'b0;
      tag_base_q    <= '0;
      tag_regions_q <= '0;
      cmd_base_q    <= '0;
      cmd_pages_q   <= '0;
    end else if (write_enable) begin
      case (word_addr)
        AddrCtrl: begin
          tag_enable_q <= write_word[CtrlTagEnableBit];
          shared_ids_q <= write_word[CtrlSharedIdsBit];
        end
        AddrTagBaseLo:
        tag_base_q[DataWidth-1:TagBaseAlignWidth] <= write_word[DataWidth-1:TagBaseAlignWidth];
        AddrTagBaseHi: tag_base_q[PaWidth-1:DataWidth] <= write_word[PaWidth-DataWidth-1:0];
        AddrTagRegionsLo: tag_regions_q[DataWidth-1:0] <= write_word;
        AddrTagRegionsHi:
        tag_regions_q[TagRegionsWidth-1:DataWidth] <= write_word[TagRegionsWidth-DataWidth-1:0];
        AddrCmdBaseLo:
        cmd_base_q[DataWidth-PageOffsetWidth-1:0] <= write_word[DataWidth-1:PageOffsetWidth];
        AddrCmdBaseHi:
        cmd_base_q[PpnWidth-1:DataWidth-PageOffsetWidth] <= write_word[PaWidth-DataWidth-1:0];
        AddrCmdPagesLo: cmd_pages_q[DataWidth-1:0] <= write_word;
        AddrCmdPagesHi: cmd_pages_q[PpnWidth-1:DataWidth] <= write_word[PpnWidth-DataWidth-1:0];
        default: ;
      endcase
    end
  end

  // Drive the settings from the registers
  assign ctrl_o.tag_enable = tag_enable_q;
  assign ctrl_o.tag_base = {tag_base_q, TagBaseAlignWidth'(0)};
  assign ctrl_o.tag_regions = tag_regions_q;
  assign ctrl_o.shared_ids = shared_ids_q;

  // Add the low halves less one, and keep the signed carry for the next cycle
  assign span_low = span_low_t'({2'b00, cmd_base_q[SpanLowWidth-1:0]}) +
      span_low_t'({2'b00, cmd_pages_q[SpanLowWidth-1:0]}) - span_low_t'(1);

  // Register the low half. A push comes no earlier than the second cycle after
  // the last write to the base or page count, because every APB access has a
  // setup cycle, so the register is current whenever a push reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_low_q <= '0;
    end else begin
      span_low_q <= span_low;
    end
  end

  // Add the high halves with the carry of the low half, which is -1, 0 or 1
  assign span_carry = span_high_t'(signed'(span_low_q[SpanLowWidth+1:SpanLowWidth]));
  assign span_high = {1'b0, cmd_base_q[PpnWidth-1:SpanLowWidth]} +
      {1'b0, cmd_pages_q[PpnWidth-1:SpanLowWidth]} + span_carry;

  // Saturate the last page at the top of the physical space
  assign new_command.first = cmd_base_q;
  assign new_command.last =
      span_high[SpanHighWidth] ? '1 : {span_high[SpanHighWidth-1:0], span_low_q[SpanLowWidth-1:0]};

  assign push = write_enable && push_request;
  assign pop = cmd_valid_o && cmd_ready_i;

  // Count queued, in-flight and completed commands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q      <= '0;
      in_flight_q  <= '0;
      done_count_q <= '0;
    end else begin
      if (push != pop) begin
        level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
      end
      if (pop != cmd_done_i) begin
        in_flight_q <= pop ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
      end
      if (cmd_done_i) begin
        done_count_q <= done_count_q + 1'b1;
      end
    end
  end

  assign write_index = pop ? level_q - 1'b1 : level_q;

  // Shift towards the head, write behind the last entry
  for (genvar slot = 0; slot < QueueDepth; slot++) begin : gen_slot
    if (slot + 1 < int'(QueueDepth)) begin : gen_shift
      always_ff @(posedge clk_i) begin
        if (push && write_index == level_t'(slot)) begin
          slot_q[slot] <= new_command;
        end else if (pop) begin
          slot_q[slot] <= slot_q[slot+1];
        end
      end
    end else begin : gen_last
      always_ff @(posedge clk_i) begin
        if (push && write_index == level_t'(slot)) begin
          slot_q[slot] <= new_command;
        end
      end
    end
  end

  assign cmd_valid_o = level_q != '0 && in_flight_q != InFlightLimit;
  assign cmd_hpa_first_o = slot_q[0].first;
  assign cmd_hpa_last_o = slot_q[0].last;

`ifndef SYNTHESIS
  logic setup_phase;
  logic access_phase;
  logic [ApbAddrWidth+StrobeWidth+$bits(apb_req_i.pprot):0] held_request;
  word_t written_data;

  assign setup_phase  = apb_req_i.psel && !apb_req_i.penable;
  assign access_phase = apb_req_i.psel && apb_req_i.penable;
  assign held_request = {apb_req_i.pwrite, apb_req_i.paddr, apb_req_i.pstrb, apb_req_i.pprot};
  assign written_data = apb_req_i.pwrite ? apb_req_i.pwdata : '0;

  // APB phases
  alp_ctrl_apb_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);

  alp_ctrl_apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_phase |=> access_phase);

  alp_ctrl_apb_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_phase |-> $past(
      setup_phase || (access_phase && !apb_rsp_o.pready)
  ));

  alp_ctrl_apb_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_phase |-> $stable(
      held_request
  ) && $stable(
      written_data
  ));

  alp_ctrl_apb_read_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && !apb_req_i.pwrite |-> apb_req_i.pstrb == '0);

  alp_ctrl_apb_select_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(apb_req_i.psel));

  alp_ctrl_apb_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.psel |-> !$isunknown(
      {apb_req_i.penable, held_request}
  ));

  // APB response
  alp_ctrl_apb_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |-> access_phase);

  alp_ctrl_apb_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready);

  // Skip the first edge in reset, which may only now clear a random start state
  alp_ctrl_apb_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !apb_rsp_o.pready && !cmd_valid_o);

  // Command queue
  alp_ctrl_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> level_q != QueueFull);

  alp_ctrl_queue_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> level_q != '0);

  alp_ctrl_queue_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_q <= QueueFull && in_flight_q <= InFlightLimit);

  alp_ctrl_done_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_done_i |-> in_flight_q != '0);

  alp_ctrl_command_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      {cmd_hpa_first_o, cmd_hpa_last_o}
  ));

  span_t span;

  assign span = {1'b0, cmd_base_q} + {1'b0, cmd_pages_q} - span_t'(1);

  alp_ctrl_last_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> new_command.last == (span[PpnWidth] ? '1 : span[PpnWidth-1:0]));

  alp_ctrl_command_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_o |-> cmd_hpa_last_o >= cmd_hpa_first_o);

  alp_ctrl_handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({cmd_ready_i, cmd_done_i}));
`endif

endmodule
