// RAM wrapper unit test
module tb;

`ifdef RAM_TB_WIDTH
  localparam int unsigned Width = `RAM_TB_WIDTH;
`else
  localparam int unsigned Width = 125;
`endif
`ifdef RAM_TB_DIRECT
  localparam bit RegisterOutput = 1'b0;
`else
  localparam bit RegisterOutput = 1'b1;
`endif
  localparam int unsigned Depth = 128;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int RandomCycles = 20_000;

  typedef logic [Width-1:0] word_t;
  typedef logic [AddrWidth-1:0] addr_t;

  logic  clk;
  logic  rst_n;
  logic  req;
  logic  we;
  addr_t addr;
  word_t wdata;
  logic  macro_rvalid;
  word_t macro_rdata;
  logic  flop_rvalid;
  word_t flop_rdata;

  // Macro form, as synthesized, and the flop form beside it
  alp_ram_sp #(
      .Depth         (Depth),
      .Width         (Width),
      .RegisterOutput(RegisterOutput)
  ) u_macro (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .req_i   (req),
      .we_i    (we),
      .addr_i  (addr),
      .wdata_i (wdata),
      .rvalid_o(macro_rvalid),
      .rdata_o (macro_rdata)
  );

  alp_ram_sp #(
      .Depth         (Depth),
      .Width         (Width),
      .FlopArray     (1'b1),
      .RegisterOutput(RegisterOutput)
  ) u_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .req_i   (req),
      .we_i    (we),
      .addr_i  (addr),
      .wdata_i (wdata),
      .rvalid_o(flop_rvalid),
      .rdata_o (flop_rdata)
  );

  // Reference contents and the reads in flight
  word_t shadow[Depth];
  bit read_at[$];
  word_t expect_at[$];
  word_t last_read;
  bit seen_read;
  int errors;
  int reads;
  int writes;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic word_t random_word();
    word_t value;
    for (int unsigned chunk = 0; chunk < Width; chunk += 32) begin
      value = (value << 32) | word_t'($urandom());
    end
    return value;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Compare both forms against each other and the reference every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      bit was_read;
      word_t expected;
      was_read = read_at.pop_front();
      expected = expect_at.pop_front();
      if (macro_rvalid !== flop_rvalid) fail("read valid differs between the forms");
      if (macro_rvalid !== was_read) fail("read valid out of step with the reads");
      if (was_read) begin
        last_read = expected;
        seen_read = 1'b1;
      end
      // Without the output register only the cycle after a read is compared
      if (seen_read && (RegisterOutput || was_read)) begin
        if (macro_rdata !== flop_rdata) begin
          fail($sformatf("read data differs: macro %h, flops %h", macro_rdata, flop_rdata));
        end
        if (macro_rdata !== last_read) begin
          fail($sformatf("read data %h, expected %h", macro_rdata, last_read));
        end
      end
      read_at.push_back(req && !we);
      expect_at.push_back(req && !we ? shadow[addr] : '0);
      if (req && we) shadow[addr] = wdata;
    end
  end

  // Drive one access from the falling edge
  task automatic drive(bit valid, bit write, addr_t where, word_t data);
    @(negedge clk);
    req = valid;
    we = write;
    addr = where;
    wdata = data;
    if (valid && write) writes++;
    if (valid && !write) reads++;
  endtask

  initial begin
    int mode;
    errors = 0;
    reads = 0;
    writes = 0;
    cycle = 0;
    seen_read = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (RegisterOutput) begin
      read_at   = '{0, 0};
      expect_at = '{0, 0};
    end else begin
      read_at   = '{0};
      expect_at = '{0};
    end
    $display("ram_sp: %0d x %0d, macro form against flop form, %s output", Depth, Width,
             RegisterOutput ? "registered" : "direct");

    $display("ram_sp: write every word");
    for (int unsigned index = 0; index < Depth; index++) begin
      drive(1'b1, 1'b1, addr_t'(index), random_word());
    end

    $display("ram_sp: read every word back to back");
    for (int unsigned index = 0; index < Depth; index++) begin
      drive(1'b1, 1'b0, addr_t'(index), random_word());
    end

    $display("ram_sp: %0d cycles of random reads, writes and idle cycles", RandomCycles);
    for (int step = 0; step < RandomCycles; step++) begin
      mode = $urandom_range(9);
      if (mode < 5) drive(1'b1, 1'b0, addr_t'($urandom_range(Depth - 1)), random_word());
      else if (mode < 8) drive(1'b1, 1'b1, addr_t'($urandom_range(Depth - 1)), random_word());
      else drive(1'b0, $urandom_range(1) != 0, addr_t'($urandom_range(Depth - 1)), random_word());
    end

    $display("ram_sp: write then read one word in consecutive cycles");
    for (int step = 0; step < 64; step++) begin
      addr_t where;
      where = addr_t'($urandom_range(Depth - 1));
      drive(1'b1, 1'b1, where, random_word());
      drive(1'b1, 1'b0, where, random_word());
    end

    drive(1'b0, 1'b0, '0, '0);
    repeat (4) @(negedge clk);
    if (reads < RandomCycles / 3) fail($sformatf("only %0d reads made", reads));
    // Keep the failure report in its own branch, because $finish can let the block run on
    if (errors == 0) begin
      $display("PASS: ram_sp %0d x %0d, %0d reads and %0d writes compared", Depth, Width, reads,
               writes);
      $finish;
    end else begin
      $display("FAIL: ram_sp, %0d errors", errors);
      $fatal(1, "errors");
    end
  end

  // Reset rule of the outputs
  logic outputs_quiet;
  logic outputs_known;

  assign outputs_quiet = {macro_rvalid, flop_rvalid} === 2'b00;
  assign outputs_known = !$isunknown({macro_rvalid, flop_rvalid});

  alp_reset_check #(
      .Name("RAM wrapper")
  ) u_reset_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .quiet_i(outputs_quiet),
      .known_i(outputs_known)
  );

endmodule
