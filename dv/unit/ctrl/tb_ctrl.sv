// Control block unit test
module tb;
  import alp_pkg::*;

`ifdef CTRL_TB_CORES
  localparam int unsigned Cores = `CTRL_TB_CORES;
`else
  localparam int unsigned Cores = 8;
`endif
`ifdef CTRL_TB_SLICES
  localparam int unsigned Slices = `CTRL_TB_SLICES;
`else
  localparam int unsigned Slices = 4;
`endif
`ifdef CTRL_TB_WALKERS
  localparam int unsigned Walkers = `CTRL_TB_WALKERS;
`else
  localparam int unsigned Walkers = 16;
`endif
`ifdef CTRL_TB_DTLB
  localparam int unsigned DtlbEntries = `CTRL_TB_DTLB;
`else
  localparam int unsigned DtlbEntries = 48;
`endif

  function automatic alp_cfg_t make_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.NumCores = Cores;
    cfg.NumSlices = Slices;
    cfg.NumWalkers = Walkers;
    cfg.DtlbEntries = DtlbEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = make_cfg();

  // Register map, checked against the software header at the start of every test
  localparam int unsigned RegCount = 13;
  localparam int unsigned RegWindowBytes = 'h1000;
  localparam int unsigned WordCount = RegWindowBytes / 4;
  localparam logic [31:0] IdReset = 32'h414C_0100;
  localparam logic [11:0] IdOffset = 12'h000;
  localparam logic [11:0] ConfigOffset = 12'h004;
  localparam logic [11:0] CtrlOffset = 12'h008;
  localparam logic [11:0] TagBaseLoOffset = 12'h010;
  localparam logic [11:0] TagBaseHiOffset = 12'h014;
  localparam logic [11:0] TagRegionsLoOffset = 12'h018;
  localparam logic [11:0] TagRegionsHiOffset = 12'h01C;
  localparam logic [11:0] CmdBaseLoOffset = 12'h020;
  localparam logic [11:0] CmdBaseHiOffset = 12'h024;
  localparam logic [11:0] CmdPagesLoOffset = 12'h028;
  localparam logic [11:0] CmdPagesHiOffset = 12'h02C;
  localparam logic [11:0] CmdPushOffset = 12'h030;
  localparam logic [11:0] CmdStatusOffset = 12'h034;
  localparam int unsigned IdIndex = 0;
  localparam int unsigned ConfigIndex = 1;
  localparam int unsigned CtrlIndex = 2;
  localparam int unsigned TagBaseLoIndex = 3;
  localparam int unsigned TagBaseHiIndex = 4;
  localparam int unsigned TagRegionsLoIndex = 5;
  localparam int unsigned TagRegionsHiIndex = 6;
  localparam int unsigned CmdBaseLoIndex = 7;
  localparam int unsigned CmdBaseHiIndex = 8;
  localparam int unsigned CmdPagesLoIndex = 9;
  localparam int unsigned CmdPagesHiIndex = 10;
  localparam int unsigned CmdPushIndex = 11;
  localparam int unsigned CmdStatusIndex = 12;

  // Field positions
  localparam int unsigned ConfigCoresShift = 0;
  localparam int unsigned ConfigCoresWidth = 4;
  localparam int unsigned ConfigSlicesShift = 4;
  localparam int unsigned ConfigSlicesWidth = 4;
  localparam int unsigned ConfigWalkersShift = 8;
  localparam int unsigned ConfigWalkersWidth = 5;
  localparam int unsigned ConfigDtlbShift = 16;
  localparam int unsigned ConfigDtlbWidth = 7;
  localparam int unsigned CtrlTagEnableShift = 0;
  localparam int unsigned CtrlSharedIdsShift = 1;
  localparam int unsigned FlagWidth = 1;
  localparam int unsigned TagBaseLoShift = 3;
  localparam int unsigned TagBaseLoWidth = 29;
  localparam int unsigned TagBaseHiWidth = 24;
  localparam int unsigned TagRegionsLoWidth = 32;
  localparam int unsigned TagRegionsHiWidth = 3;
  localparam int unsigned CmdBaseLoShift = 12;
  localparam int unsigned CmdBaseLoWidth = 20;
  localparam int unsigned CmdBaseHiWidth = 24;
  localparam int unsigned CmdPagesLoWidth = 32;
  localparam int unsigned CmdPagesHiWidth = 12;
  localparam int unsigned CmdPushGoShift = 0;
  localparam int unsigned StatusLevelShift = 0;
  localparam int unsigned StatusLevelWidth = 3;
  localparam int unsigned StatusBusyShift = 8;
  localparam int unsigned StatusCompletedShift = 16;
  localparam int unsigned StatusCompletedWidth = 16;

  // Command queue and page space
  localparam int unsigned QueueDepth = 4;
  localparam longint unsigned MaxPage = (64'd1 << 44) - 1;
  localparam longint unsigned GigabytePages = 64'd1 << 18;

  // Test limits
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned PollLimit = 2000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WrapCommands = 65_600;

  typedef logic [11:0] addr_t;
  typedef logic [31:0] word_t;
  typedef logic [3:0] strobe_t;

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO
  } access_t;

  typedef struct {
    addr_t offset;
    string name;
    access_t access;
    word_t mask;
  } reg_info_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    int unsigned     due;
  } command_t;

  // Software header values, compiled in from dv/unit/ctrl/ctrl_header.c
  import "DPI-C" function int alp_header_count();
  import "DPI-C" function string alp_header_name(input int index);
  import "DPI-C" function longint alp_header_value(input int index);

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned errors;
  string       test_name;

  // DUT ports
  apb_req_t    apb_req;
  apb_rsp_t    apb_rsp;
  ctrl_t       ctrl;
  logic        cmd_valid;
  ppn_t        cmd_first;
  ppn_t        cmd_last;
  logic        cmd_ready;
  logic        cmd_done;

  alp_ctrl #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req),
      .apb_rsp_o      (apb_rsp),
      .ctrl_o         (ctrl),
      .cmd_valid_o    (cmd_valid),
      .cmd_hpa_first_o(cmd_first),
      .cmd_hpa_last_o (cmd_last),
      .cmd_ready_i    (cmd_ready),
      .cmd_done_i     (cmd_done)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog expired after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR [%0d] %s: %s", cycle, test_name, message);
    if (errors >= MaxErrors) begin
      $display("FAIL %s: stopped after %0d errors", test_name, errors);
      $fatal(1, "errors");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Register map model

  reg_info_t   reg_info        [RegCount];
  word_t       model_reg       [RegCount];
  command_t    model_queue     [       $];
  command_t    model_flight    [       $];
  int unsigned model_done;
  word_t       config_value;

  // Controller model knobs
  int unsigned ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned max_outstanding;

  // Counts of checked events
  int unsigned reads_checked;
  int unsigned writes_done;
  int unsigned errors_seen;
  int unsigned pushes_taken;
  int unsigned pushes_refused;
  int unsigned commands_done;
  int unsigned saturated_seen;

  // Last completed access, for directed checks
  word_t       last_rdata;
  logic        last_slverr;

  // Mask of a field and the value in it
  function automatic word_t field_mask(int unsigned shift, int unsigned width);
    return word_t'(((64'd1 << width) - 1) << shift);
  endfunction

  function automatic word_t field_get(word_t word, int unsigned shift, int unsigned width);
    return (word & field_mask(shift, width)) >> shift;
  endfunction

  // Header values by name: the testbench's own constants
  function automatic void own_header_values(ref longint unsigned values[string]);
    values["ALP_REG_WINDOW_BYTES"] = RegWindowBytes;
    values["ALP_ID_VALUE"] = IdReset;
    values["ALP_CMD_QUEUE_DEPTH"] = QueueDepth;
    values["ALP_REG_ID"] = IdOffset;
    values["ALP_REG_CONFIG"] = ConfigOffset;
    values["ALP_REG_CTRL"] = CtrlOffset;
    values["ALP_REG_TAG_BASE_LO"] = TagBaseLoOffset;
    values["ALP_REG_TAG_BASE_HI"] = TagBaseHiOffset;
    values["ALP_REG_TAG_REGIONS_LO"] = TagRegionsLoOffset;
    values["ALP_REG_TAG_REGIONS_HI"] = TagRegionsHiOffset;
    values["ALP_REG_CMD_BASE_LO"] = CmdBaseLoOffset;
    values["ALP_REG_CMD_BASE_HI"] = CmdBaseHiOffset;
    values["ALP_REG_CMD_PAGES_LO"] = CmdPagesLoOffset;
    values["ALP_REG_CMD_PAGES_HI"] = CmdPagesHiOffset;
    values["ALP_REG_CMD_PUSH"] = CmdPushOffset;
    values["ALP_REG_CMD_STATUS"] = CmdStatusOffset;
    values["ALP_CONFIG_CORES_SHIFT"] = ConfigCoresShift;
    values["ALP_CONFIG_CORES_WIDTH"] = ConfigCoresWidth;
    values["ALP_CONFIG_SLICES_SHIFT"] = ConfigSlicesShift;
    values["ALP_CONFIG_SLICES_WIDTH"] = ConfigSlicesWidth;
    values["ALP_CONFIG_WALKERS_SHIFT"] = ConfigWalkersShift;
    values["ALP_CONFIG_WALKERS_WIDTH"] = ConfigWalkersWidth;
    values["ALP_CONFIG_DTLB_SHIFT"] = ConfigDtlbShift;
    values["ALP_CONFIG_DTLB_WIDTH"] = ConfigDtlbWidth;
    values["ALP_CTRL_TAG_ENABLE_SHIFT"] = CtrlTagEnableShift;
    values["ALP_CTRL_TAG_ENABLE_WIDTH"] = FlagWidth;
    values["ALP_CTRL_SHARED_IDS_SHIFT"] = CtrlSharedIdsShift;
    values["ALP_CTRL_SHARED_IDS_WIDTH"] = FlagWidth;
    values["ALP_TAG_BASE_LO_ADDR_SHIFT"] = TagBaseLoShift;
    values["ALP_TAG_BASE_LO_ADDR_WIDTH"] = TagBaseLoWidth;
    values["ALP_TAG_BASE_HI_ADDR_SHIFT"] = 0;
    values["ALP_TAG_BASE_HI_ADDR_WIDTH"] = TagBaseHiWidth;
    values["ALP_TAG_REGIONS_LO_COUNT_SHIFT"] = 0;
    values["ALP_TAG_REGIONS_LO_COUNT_WIDTH"] = TagRegionsLoWidth;
    values["ALP_TAG_REGIONS_HI_COUNT_SHIFT"] = 0;
    values["ALP_TAG_REGIONS_HI_COUNT_WIDTH"] = TagRegionsHiWidth;
    values["ALP_CMD_BASE_LO_ADDR_SHIFT"] = CmdBaseLoShift;
    values["ALP_CMD_BASE_LO_ADDR_WIDTH"] = CmdBaseLoWidth;
    values["ALP_CMD_BASE_HI_ADDR_SHIFT"] = 0;
    values["ALP_CMD_BASE_HI_ADDR_WIDTH"] = CmdBaseHiWidth;
    values["ALP_CMD_PAGES_LO_COUNT_SHIFT"] = 0;
    values["ALP_CMD_PAGES_LO_COUNT_WIDTH"] = CmdPagesLoWidth;
    values["ALP_CMD_PAGES_HI_COUNT_SHIFT"] = 0;
    values["ALP_CMD_PAGES_HI_COUNT_WIDTH"] = CmdPagesHiWidth;
    values["ALP_CMD_PUSH_GO_SHIFT"] = CmdPushGoShift;
    values["ALP_CMD_PUSH_GO_WIDTH"] = FlagWidth;
    values["ALP_CMD_STATUS_LEVEL_SHIFT"] = StatusLevelShift;
    values["ALP_CMD_STATUS_LEVEL_WIDTH"] = StatusLevelWidth;
    values["ALP_CMD_STATUS_BUSY_SHIFT"] = StatusBusyShift;
    values["ALP_CMD_STATUS_BUSY_WIDTH"] = FlagWidth;
    values["ALP_CMD_STATUS_COMPLETED_SHIFT"] = StatusCompletedShift;
    values["ALP_CMD_STATUS_COMPLETED_WIDTH"] = StatusCompletedWidth;
  endfunction

  // Compare the software header, compiled in through DPI-C, with the constants above
  // A value on either side that the other lacks fails as well as a different one.
  task automatic check_header();
    longint unsigned own[string];
    int unsigned compared = 0;
    own_header_values(own);
    for (int index = 0; index < alp_header_count(); index++) begin
      string name = alp_header_name(index);
      longint header_value = alp_header_value(index);
      if (!own.exists(name)) begin
        fail($sformatf("header value %s has no testbench constant", name));
      end else begin
        if (longint'(own[name]) != header_value) begin
          fail($sformatf("%s is %0h in the header, %0h in the testbench", name, header_value,
                         own[name]));
        end
        own.delete(name);
        compared++;
      end
    end
    foreach (own[name]) fail($sformatf("testbench constant %s is missing from the header", name));
    $display("  register header: %0d values agree with the testbench", compared);
  endtask

  function automatic reg_info_t make_reg(addr_t offset, string name, access_t access, word_t mask);
    reg_info_t info;
    info.offset = offset;
    info.name   = name;
    info.access = access;
    info.mask   = mask;
    return info;
  endfunction

  function automatic void init_map();
    reg_info[IdIndex] = make_reg(IdOffset, "ID", ACCESS_RO, '0);
    reg_info[ConfigIndex] = make_reg(ConfigOffset, "CONFIG", ACCESS_RO, '0);
    reg_info[CtrlIndex] = make_reg(CtrlOffset, "CTRL", ACCESS_RW, ctrl_mask());
    reg_info[TagBaseLoIndex] = make_reg(TagBaseLoOffset, "TAG_BASE_LO", ACCESS_RW,
                                        field_mask(TagBaseLoShift, TagBaseLoWidth));
    reg_info[TagBaseHiIndex] = make_reg(TagBaseHiOffset, "TAG_BASE_HI", ACCESS_RW,
                                        field_mask(0, TagBaseHiWidth));
    reg_info[TagRegionsLoIndex] = make_reg(TagRegionsLoOffset, "TAG_REGIONS_LO", ACCESS_RW,
                                           field_mask(0, TagRegionsLoWidth));
    reg_info[TagRegionsHiIndex] = make_reg(TagRegionsHiOffset, "TAG_REGIONS_HI", ACCESS_RW,
                                           field_mask(0, TagRegionsHiWidth));
    reg_info[CmdBaseLoIndex] = make_reg(CmdBaseLoOffset, "CMD_BASE_LO", ACCESS_RW,
                                        field_mask(CmdBaseLoShift, CmdBaseLoWidth));
    reg_info[CmdBaseHiIndex] = make_reg(CmdBaseHiOffset, "CMD_BASE_HI", ACCESS_RW,
                                        field_mask(0, CmdBaseHiWidth));
    reg_info[CmdPagesLoIndex] = make_reg(CmdPagesLoOffset, "CMD_PAGES_LO", ACCESS_RW,
                                         field_mask(0, CmdPagesLoWidth));
    reg_info[CmdPagesHiIndex] = make_reg(CmdPagesHiOffset, "CMD_PAGES_HI", ACCESS_RW,
                                         field_mask(0, CmdPagesHiWidth));
    reg_info[CmdPushIndex] = make_reg(CmdPushOffset, "CMD_PUSH", ACCESS_WO,
                                      field_mask(CmdPushGoShift, FlagWidth));
    reg_info[CmdStatusIndex] = make_reg(CmdStatusOffset, "CMD_STATUS", ACCESS_RO, '0);
    config_value = field_mask(ConfigCoresShift, ConfigCoresWidth) & (word_t'(Cores) << ConfigCoresShift) |
        field_mask(ConfigSlicesShift, ConfigSlicesWidth) & (word_t'(Slices) << ConfigSlicesShift) |
        field_mask(ConfigWalkersShift, ConfigWalkersWidth) & (word_t'(Walkers) << ConfigWalkersShift) |
        field_mask(ConfigDtlbShift, ConfigDtlbWidth) & (word_t'(DtlbEntries) << ConfigDtlbShift);
  endfunction

  // Both CTRL flags
  function automatic word_t ctrl_mask();
    return field_mask(CtrlTagEnableShift, FlagWidth) | field_mask(CtrlSharedIdsShift, FlagWidth);
  endfunction

  // Data and strobe of a CMD_PUSH write that queues a command
  function automatic word_t push_word();
    return word_t'(1) << CmdPushGoShift;
  endfunction

  function automatic bit push_requested(word_t data, strobe_t strobe);
    return data[CmdPushGoShift] && strobe[CmdPushGoShift/8];
  endfunction

  // Find the register of an address, -1 when unmapped
  function automatic int find_reg(addr_t addr);
    for (int index = 0; index < RegCount; index++) begin
      if (reg_info[index].offset == (addr & ~addr_t'(3))) return index;
    end
    return -1;
  endfunction

  function automatic word_t strobe_mask(strobe_t strobe);
    word_t mask;
    for (int lane = 0; lane < 4; lane++) mask[lane*8+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  function automatic void model_reset();
    for (int index = 0; index < RegCount; index++) model_reg[index] = '0;
    model_reg[IdIndex] = IdReset;
    model_reg[ConfigIndex] = config_value;
    model_queue.delete();
    model_flight.delete();
    model_done = 0;
  endfunction

  function automatic longint unsigned model_cmd_base();
    return (64'(field_get(model_reg[CmdBaseHiIndex], 0, CmdBaseHiWidth)) << CmdBaseLoWidth) |
        64'(field_get(model_reg[CmdBaseLoIndex], CmdBaseLoShift, CmdBaseLoWidth));
  endfunction

  function automatic longint unsigned model_cmd_pages();
    return (64'(field_get(model_reg[CmdPagesHiIndex], 0, CmdPagesHiWidth)) << CmdPagesLoWidth) |
        64'(model_reg[CmdPagesLoIndex]);
  endfunction

  function automatic word_t model_status();
    logic busy;
    busy = model_queue.size() != 0 || model_flight.size() != 0;
    return (word_t'(model_queue.size()) << StatusLevelShift) | (word_t'(busy) << StatusBusyShift) |
        field_mask(StatusCompletedShift, StatusCompletedWidth) &
        (word_t'(model_done) << StatusCompletedShift);
  endfunction

  function automatic word_t model_read(int index);
    if (index == CmdStatusIndex) return model_status();
    if (index == CmdPushIndex) return '0;
    return model_reg[index];
  endfunction

  // Predict the error of an access
  function automatic logic model_error(logic write, addr_t addr, logic push_bit);
    int index;
    index = find_reg(addr);
    if (index < 0) return 1'b1;
    if (!write) return 1'b0;
    if (reg_info[index].access == ACCESS_RO) return 1'b1;
    if (index == CmdPushIndex && push_bit) begin
      return model_queue.size() == QueueDepth || model_cmd_pages() == 0;
    end
    return 1'b0;
  endfunction

  // Apply an accepted write
  function automatic void model_write(addr_t addr, word_t data, strobe_t strobe);
    int index;
    word_t mask;
    command_t command;
    longint unsigned last;
    index = find_reg(addr);
    if (index == CmdPushIndex) begin
      if (push_requested(data, strobe)) begin
        command.first = model_cmd_base();
        last = command.first + model_cmd_pages() - 1;
        command.last = (last > MaxPage) ? MaxPage : last;
        command.due = 0;
        if (last > MaxPage) saturated_seen++;
        model_queue.push_back(command);
        pushes_taken++;
      end
      return;
    end
    mask = strobe_mask(strobe) & reg_info[index].mask;
    model_reg[index] = (model_reg[index] & ~mask) | (data & mask);
  endfunction

  // Expected settings from the register model
  function automatic ctrl_t model_ctrl();
    ctrl_t expected;
    expected.tag_enable = model_reg[CtrlIndex][CtrlTagEnableShift];
    expected.shared_ids = model_reg[CtrlIndex][CtrlSharedIdsShift];
    expected.tag_base = paddr_t'((64'(field_get(model_reg[TagBaseHiIndex], 0, TagBaseHiWidth)) << 32) |
                                 64'(model_reg[TagBaseLoIndex] & field_mask(TagBaseLoShift, TagBaseLoWidth)));
    expected.tag_regions = $bits(expected.tag_regions)'(
        (64'(field_get(model_reg[TagRegionsHiIndex], 0, TagRegionsHiWidth)) << TagRegionsLoWidth) |
        64'(model_reg[TagRegionsLoIndex]));
    return expected;
  endfunction

  // ---------------------------------------------------------------------------
  // Checker, sampled at the clock edge

  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    if (rst_n) check_cycle();
  end

  task automatic check_cycle();
    int index;
    word_t expected_word;
    logic expected_error;
    logic pop;

    // Check the settings
    if (ctrl !== model_ctrl()) begin
      fail($sformatf("settings %p, expected %p", ctrl, model_ctrl()));
    end

    // Check the command port
    if (cmd_valid !== (model_queue.size() != 0)) begin
      fail($sformatf("command valid %b with %0d queued", cmd_valid, model_queue.size()));
    end else if (cmd_valid) begin
      if (cmd_first !== ppn_t'(model_queue[0].first) || cmd_last !== ppn_t'(model_queue[0].last))
      begin
        fail($sformatf(
             "command %h..%h, expected %h..%h",
             cmd_first,
             cmd_last,
             model_queue[0].first,
             model_queue[0].last
             ));
      end
    end
    pop = cmd_valid && cmd_ready;
    if (cmd_done && model_flight.size() == 0)
      fail("controller model signalled done with nothing in flight");

    // Check an access phase
    if (apb_req.psel && apb_req.penable) begin
      index = find_reg(apb_req.paddr);
      expected_error =
          model_error(apb_req.pwrite, apb_req.paddr, push_requested(apb_req.pwdata, apb_req.pstrb));
      if (apb_rsp.pready !== 1'b1) begin
        fail($sformatf("wait state at %h", apb_req.paddr));
      end else if (apb_rsp.pslverr !== expected_error) begin
        fail($sformatf(
             "%s %h: pslverr %b, expected %b",
             apb_req.pwrite ? "write" : "read",
             apb_req.paddr,
             apb_rsp.pslverr,
             expected_error
             ));
      end else if (!apb_req.pwrite && !expected_error) begin
        expected_word = model_read(index);
        reads_checked++;
        if (apb_rsp.prdata !== expected_word) begin
          fail($sformatf(
               "read %s: %h, expected %h", reg_info[index].name, apb_rsp.prdata, expected_word));
        end
      end
      if (expected_error) begin
        errors_seen++;
        if (index == CmdPushIndex) pushes_refused++;
      end else if (apb_req.pwrite) begin
        writes_done++;
        model_write(apb_req.paddr, apb_req.pwdata, apb_req.pstrb);
      end
    end else if (apb_rsp.pready !== 1'b0) begin
      fail("pready outside an access phase");
    end

    // Move the taken and completed commands
    if (cmd_done && model_flight.size() != 0) begin
      void'(model_flight.pop_front());
      model_done++;
      commands_done++;
    end
    if (pop && model_queue.size() != 0) begin
      model_queue[0].due = cycle + $urandom_range(latency_max, latency_min);
      model_flight.push_back(model_queue.pop_front());
    end
  endtask

  // Check idle outputs in reset, also right after an asynchronous assertion
  always @(clk or negedge rst_n) begin
    if (!rst_n) begin
      #1;
      if (!rst_n && (apb_rsp.pready !== 1'b0 || cmd_valid !== 1'b0)) begin
        fail($sformatf("pready %b, command valid %b in reset", apb_rsp.pready, cmd_valid));
      end
      if (!rst_n && ctrl !== '0) fail("settings not cleared in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Shootdown controller model

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ready <= 1'b0;
      cmd_done  <= 1'b0;
    end else begin
      cmd_ready <= model_flight.size() < max_outstanding && $urandom_range(99, 0) < ready_percent;
      cmd_done  <= model_flight.size() != 0 && model_flight[0].due <= cycle;
    end
  end

  task automatic set_controller(input int unsigned ready, input int unsigned low,
                                input int unsigned high, input int unsigned outstanding);
    ready_percent   = ready;
    latency_min     = low;
    latency_max     = high;
    max_outstanding = outstanding;
  endtask

  // ---------------------------------------------------------------------------
  // APB requester, called at a falling edge

  task automatic apb_idle_bus();
    apb_req = '0;
  endtask

  task automatic apb_access(input logic write, input addr_t addr, input word_t data,
                            input strobe_t strobe);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = write ? data : $urandom;
    apb_req.pstrb   = write ? strobe : '0;
    apb_req.pprot   = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1;
    last_rdata  = apb_rsp.prdata;
    last_slverr = apb_rsp.pslverr;
    @(negedge clk);
    apb_idle_bus();
  endtask

  task automatic apb_write(input addr_t addr, input word_t data);
    apb_access(1'b1, addr, data, 4'hf);
  endtask

  task automatic apb_read(input addr_t addr);
    apb_access(1'b0, addr, '0, '0);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic expect_response(input string what, input logic slverr);
    if (last_slverr !== slverr)
      fail($sformatf("%s: pslverr %b, expected %b", what, last_slverr, slverr));
  endtask

  // Write a command range from page number and page count
  task automatic set_range(input longint unsigned first, input longint unsigned pages);
    apb_write(reg_info[CmdBaseLoIndex].offset, word_t'(first << CmdBaseLoShift));
    apb_write(reg_info[CmdBaseHiIndex].offset, word_t'(first >> CmdBaseLoWidth));
    apb_write(reg_info[CmdPagesLoIndex].offset, word_t'(pages));
    apb_write(reg_info[CmdPagesHiIndex].offset, word_t'(pages >> CmdPagesLoWidth));
  endtask

  task automatic push();
    apb_write(reg_info[CmdPushIndex].offset, push_word());
  endtask

  // Poll CMD_STATUS until nothing is queued or running
  task automatic wait_idle();
    int unsigned polls;
    polls = 0;
    do begin
      apb_read(reg_info[CmdStatusIndex].offset);
      polls++;
      if (polls > PollLimit) begin
        fail("CMD_STATUS stays busy");
        return;
      end
    end while (last_rdata[StatusBusyShift]);
  endtask

  task automatic reset_block(input int unsigned cycles);
    rst_n = 1'b0;
    apb_idle_bus();
    idle(cycles);
    rst_n = 1'b1;
  endtask

  function automatic word_t random_word();
    return $urandom;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_reset_values();
    word_t expected;
    $display("test reset_values: every register after reset, every word of the space");
    reset_block(3);
    for (int index = 0; index < RegCount; index++) begin
      apb_read(reg_info[index].offset);
      case (index)
        IdIndex: expected = IdReset;
        ConfigIndex: expected = config_value;
        default: expected = '0;
      endcase
      if (last_slverr || last_rdata !== expected) begin
        fail($sformatf(
             "%s after reset: %h, error %b, expected %h",
             reg_info[index].name,
             last_rdata,
             last_slverr,
             expected
             ));
      end
    end
    $display("  register reset values checked, CONFIG %h", config_value);

    // Sweep the whole space, reading and then writing every word
    for (int word = 0; word < WordCount; word++) begin
      apb_read(addr_t'(word * 4));
      expect_response("read sweep", find_reg(addr_t'(word * 4)) < 0);
    end
    for (int word = 0; word < WordCount; word++) begin
      if (find_reg(addr_t'(word * 4)) < 0) begin
        apb_write(addr_t'(word * 4), random_word());
        expect_response("unmapped write", 1'b1);
      end
    end
    for (int index = 0; index < RegCount; index++) apb_read(reg_info[index].offset);
    $display("  %0d words swept, unmapped reads and writes refused", WordCount);
  endtask

  task automatic test_read_write();
    int index;
    strobe_t strobe;
    $display("test read_write: random data and byte strobes on every RW register");
    reset_block(2);
    for (int round = 0; round < 600; round++) begin
      index  = $urandom_range(CmdPagesHiIndex, CtrlIndex);
      strobe = 4'($urandom);
      apb_access(1'b1, reg_info[index].offset | addr_t'($urandom_range(3, 0)), random_word(),
                 strobe);
      expect_response("RW write", 1'b0);
      if ($urandom_range(1, 0) == 0) idle($urandom_range(2, 0));
      apb_read(reg_info[index].offset);
      if ($urandom_range(3, 0) == 0) apb_read(reg_info[$urandom_range(RegCount-1, 0)].offset);
      if (round % 150 == 149) $display("  %0d rounds, %0d reads checked", round + 1, reads_checked);
    end
  endtask

  task automatic test_read_only();
    $display("test read_only: writes to ID, CONFIG and CMD_STATUS are refused");
    reset_block(2);
    foreach (reg_info[index]) begin
      if (reg_info[index].access == ACCESS_RW) apb_write(reg_info[index].offset, random_word());
    end
    foreach (reg_info[index]) begin
      if (reg_info[index].access == ACCESS_RO) begin
        for (int round = 0; round < 8; round++) begin
          apb_access(1'b1, reg_info[index].offset, random_word(), 4'($urandom));
          expect_response({"write to ", reg_info[index].name}, 1'b1);
        end
      end
    end

    // Nothing changed, and CMD_PUSH reads as zero
    foreach (reg_info[index]) apb_read(reg_info[index].offset);
    apb_read(reg_info[CmdPushIndex].offset);
    expect_response("read of CMD_PUSH", 1'b0);
    if (last_rdata !== '0) fail($sformatf("CMD_PUSH reads %h", last_rdata));
  endtask

  task automatic test_queue_full();
    $display("test queue_full: four pushes taken, the fifth and empty ranges refused");
    reset_block(2);
    set_controller(0, 1, 1, 1);

    // An empty range is refused even with room
    push();
    expect_response("push of zero pages", 1'b1);
    set_range(64'h123, 16);
    for (int count = 0; count < QueueDepth; count++) begin
      set_range(64'h1000 * 64'(count) + 5, 64'(count) + 1);
      push();
      expect_response("push with room", 1'b0);
    end
    push();
    expect_response("push into a full queue", 1'b1);
    apb_read(reg_info[CmdStatusIndex].offset);
    if (field_get(last_rdata, StatusLevelShift, StatusLevelWidth) != QueueDepth ||
        !last_rdata[StatusBusyShift]) begin
      fail($sformatf("full status %h", last_rdata));
    end

    // Pushes that write no 1 to bit 0 do nothing and are not refused
    apb_write(reg_info[CmdPushIndex].offset, ~push_word());
    expect_response("push register written with bit 0 clear", 1'b0);
    apb_access(1'b1, reg_info[CmdPushIndex].offset, push_word(),
               ~(strobe_t'(1) << (CmdPushGoShift / 8)));
    expect_response("push register without byte 0", 1'b0);
    apb_write(reg_info[CmdPagesLoIndex].offset, '0);
    apb_write(reg_info[CmdPagesHiIndex].offset, '0);
    push();
    expect_response("push of zero pages into a full queue", 1'b1);
    $display("  fifth push and empty ranges refused");

    // Drain with the controller open
    set_controller(100, 1, 6, 1);
    wait_idle();
    apb_read(reg_info[CmdStatusIndex].offset);
    if (last_rdata !== word_t'(QueueDepth) << StatusCompletedShift) begin
      fail($sformatf("drained status %h", last_rdata));
    end
    $display("  drained, %0d commands completed",
             field_get(last_rdata, StatusCompletedShift, StatusCompletedWidth));
  endtask

  task automatic test_range_edges();
    longint unsigned first;
    longint unsigned pages;
    $display("test range_edges: page counts up to the top of the physical space");
    reset_block(2);
    set_controller(70, 1, 8, 2);
    for (int round = 0; round < 40; round++) begin
      case (round % 8)
        0: begin
          first = MaxPage;
          pages = 1;
        end
        1: begin
          first = MaxPage;
          pages = 2;
        end
        2: begin
          first = 0;
          pages = MaxPage;
        end
        3: begin
          first = MaxPage - 9;
          pages = MaxPage;
        end
        4: begin
          first = {$urandom, $urandom} & MaxPage;
          pages = GigabytePages;
        end
        5: begin
          first = MaxPage - GigabytePages + 1;
          pages = GigabytePages;
        end
        6: begin
          first = {$urandom, $urandom} & MaxPage;
          pages = ({$urandom, $urandom} & MaxPage) | 1;
        end
        default: begin
          first = 64'($urandom);
          pages = 64'($urandom_range(8, 1));
        end
      endcase
      set_range(first, pages);
      do push(); while (last_slverr);
    end
    wait_idle();
    if (saturated_seen == 0) fail("no range reached the top of the space");
    $display("  40 ranges, %0d saturated at the top", saturated_seen);
  endtask

  task automatic test_drain_random();
    int unsigned choice;
    $display("test drain_random: pushes, register traffic and a random controller");
    reset_block(2);
    for (int round = 0; round < 1500; round++) begin
      if (round % 300 == 0) begin
        set_controller($urandom_range(100, 10), 1, $urandom_range(30, 1), $urandom_range(3, 1));
      end
      choice = $urandom_range(99, 0);
      if (choice < 30) begin
        apb_write(reg_info[CmdPushIndex].offset, random_word());
      end else if (choice < 45) begin
        apb_read(reg_info[CmdStatusIndex].offset);
      end else if (choice < 70) begin
        apb_access(1'b1, reg_info[$urandom_range(CmdPagesHiIndex, CmdBaseLoIndex)].offset,
                   $urandom_range(3, 0) == 0 ? '0 : random_word() & 32'hFFF0_003F, 4'($urandom));
      end else if (choice < 85) begin
        apb_read(reg_info[$urandom_range(RegCount-1, 0)].offset);
      end else if (choice < 92) begin
        apb_access(1'($urandom), addr_t'($urandom), random_word(), 4'($urandom));
      end else begin
        idle($urandom_range(6, 1));
      end
      if (round % 500 == 499) begin
        $display("  %0d rounds, %0d commands taken, %0d refused", round + 1, pushes_taken,
                 pushes_refused);
      end
    end
    set_controller(100, 1, 4, 2);
    wait_idle();
  endtask

  task automatic test_reset_mid_access();
    $display("test reset_mid_access: reset in the access phase, with commands queued and running");
    reset_block(2);
    foreach (reg_info[index]) begin
      if (reg_info[index].access == ACCESS_RW) apb_write(reg_info[index].offset, random_word());
    end
    set_range(64'h40000, 512);
    set_controller(100, 200, 200, 1);
    for (int count = 0; count < QueueDepth; count++) push();
    idle(3);

    // Reset in the middle of a write access phase
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b1;
    apb_req.paddr   = reg_info[CtrlIndex].offset;
    apb_req.pwdata  = ctrl_mask();
    apb_req.pstrb   = 4'hf;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #2;
    rst_n = 1'b0;
    #1;
    if (apb_rsp.pready !== 1'b0) fail("pready stays high after reset in the access phase");
    apb_idle_bus();
    idle(3);
    rst_n = 1'b1;
    set_controller(100, 1, 4, 1);
    foreach (reg_info[index]) apb_read(reg_info[index].offset);
    if (ctrl !== '0) fail("settings survive the reset");
    $display("  registers and queue cleared, the interrupted write lost");

    // Reset in the setup phase, then a full queue again
    set_range(64'h7, 3);
    set_controller(0, 1, 1, 1);
    for (int count = 0; count < QueueDepth; count++) push();
    apb_req.psel   = 1'b1;
    apb_req.paddr  = reg_info[CmdPushIndex].offset;
    apb_req.pwrite = 1'b1;
    apb_req.pwdata = push_word();
    apb_req.pstrb  = 4'hf;
    #3;
    rst_n = 1'b0;
    apb_idle_bus();
    idle(2);
    rst_n = 1'b1;
    apb_read(reg_info[CmdStatusIndex].offset);
    if (last_rdata !== '0) fail($sformatf("status after reset %h", last_rdata));
  endtask

  task automatic test_first_cycle();
    $display("test first_cycle: an access begins in the first cycle after reset");
    set_controller(100, 1, 2, 1);

    // Release at a falling edge and start the setup phase in that cycle
    rst_n = 1'b0;
    apb_idle_bus();
    idle(2);
    rst_n = 1'b1;
    apb_write(reg_info[CtrlIndex].offset, ctrl_mask());
    expect_response("first write after reset", 1'b0);
    apb_read(reg_info[CtrlIndex].offset);
    if (last_rdata !== ctrl_mask()) fail($sformatf("CTRL after first write %h", last_rdata));

    // Release just before a rising edge, then read at once
    rst_n = 1'b0;
    idle(2);
    #4;
    rst_n = 1'b1;
    @(negedge clk);
    apb_read(reg_info[IdIndex].offset);
    if (last_slverr || last_rdata !== IdReset) fail("first read after reset");
    apb_read(reg_info[CtrlIndex].offset);
    if (last_rdata !== '0) fail("CTRL not cleared");
    $display("  first accesses after reset answered without wait states");
  endtask

  task automatic test_count_wrap();
    $display("test count_wrap: the completed count wraps after 65535");
    reset_block(2);
    set_controller(100, 1, 1, 2);
    set_range(64'h1, 1);
    while (pushes_taken < WrapCommands) begin
      push();
      if (!last_slverr && pushes_taken % 16384 == 0)
        $display("  %0d commands pushed", pushes_taken);
    end
    wait_idle();
    if (model_done != WrapCommands) fail($sformatf("%0d commands completed", model_done));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    string selected;
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b1;
    apb_idle_bus();
    set_controller(100, 1, 4, 1);
    init_map();
    model_reset();

    // Assert reset with an edge, which clears a random start state at once
    #1 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", selected)) selected = "all";
    test_name = {"ctrl_", selected};
    $display("tb_ctrl: %0d cores, %0d slices, %0d walkers, %0d DTLB entries, test %s", Cores,
             Slices, Walkers, DtlbEntries, selected);
    check_header();
    idle(2);

    if (selected == "count_wrap") begin
      test_count_wrap();
    end else begin
      test_reset_values();
      test_read_write();
      test_read_only();
      test_queue_full();
      test_range_edges();
      test_drain_random();
      test_reset_mid_access();
      test_first_cycle();
    end
    idle(4);

    // Every kind of event must have been checked
    $display("checked: %0d reads, %0d writes, %0d refusals", reads_checked, writes_done,
             errors_seen);
    $display("checked: %0d pushes, %0d refused pushes, %0d commands done", pushes_taken,
             pushes_refused, commands_done);
    if (reads_checked == 0 || writes_done == 0 || commands_done == 0) fail("nothing checked");
    if (selected != "count_wrap" && (errors_seen == 0 || pushes_refused == 0))
      fail("no refusal checked");
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "errors");
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // Reset rule of the outputs
  logic outputs_quiet;
  logic outputs_known;

  always_comb begin
    outputs_quiet = {apb_rsp.pready, cmd_valid} === 2'b00;
    outputs_known = !$isunknown({apb_rsp.pready, apb_rsp.pslverr, cmd_valid, ctrl});
  end

  alp_reset_check #(
      .Name("control block")
  ) u_reset_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .quiet_i(outputs_quiet),
      .known_i(outputs_known)
  );

endmodule
