// =============================================================================
// wz_ram_tb.sv : RAM wrapper behavioral model testbench
// =============================================================================

module wz_ram_tb;

  localparam int unsigned SpDepth = 200;
  localparam int unsigned SpWidth = 72;
  localparam int unsigned TpDepth = 64;
  localparam int unsigned TpWidth = 40;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 50000;

  logic                              clk;
  int unsigned                       cycle;
  int unsigned                       passed;
  int unsigned                       failed;

  // Single-port instance
  logic                              sp_en;
  logic                              sp_write;
  logic        [$clog2(SpDepth)-1:0] sp_addr;
  logic        [        SpWidth-1:0] sp_wdata;
  logic        [        SpWidth-1:0] sp_rdata;

  // Two-port instance
  logic                              tp_write;
  logic        [$clog2(TpDepth)-1:0] tp_waddr;
  logic        [        TpWidth-1:0] tp_wdata;
  logic                              tp_read;
  logic        [$clog2(TpDepth)-1:0] tp_raddr;
  logic        [        TpWidth-1:0] tp_rdata;

  // Reference contents
  logic        [        SpWidth-1:0] sp_model [SpDepth];
  logic        [        TpWidth-1:0] tp_model [TpDepth];

  wz_ram_sp #(
      .DEPTH(SpDepth),
      .WIDTH(SpWidth)
  ) u_sp (
      .clk      (clk),
      .ram_en   (sp_en),
      .ram_write(sp_write),
      .ram_addr (sp_addr),
      .ram_wdata(sp_wdata),
      .ram_rdata(sp_rdata)
  );

  wz_ram_1r1w #(
      .DEPTH(TpDepth),
      .WIDTH(TpWidth)
  ) u_tp (
      .clk      (clk),
      .ram_write(tp_write),
      .ram_waddr(tp_waddr),
      .ram_wdata(tp_wdata),
      .ram_read (tp_read),
      .ram_raddr(tp_raddr),
      .ram_rdata(tp_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  function automatic logic [SpWidth-1:0] random_sp_word();
    return SpWidth'({$urandom(), $urandom(), $urandom()});
  endfunction

  function automatic logic [TpWidth-1:0] random_tp_word();
    return TpWidth'({$urandom(), $urandom()});
  endfunction

  // Single-port random traffic
  task automatic run_sp();
    logic [SpWidth-1:0] expected;
    logic [SpWidth-1:0] mask;
    bit read_seen;
    bit read_now;
    int unsigned addr;
    int unsigned choice;

    for (int unsigned i = 0; i < SpDepth; i++) begin
      sp_model[i] = random_sp_word();
      u_sp.poke(i, sp_model[i]);
    end
    read_seen = 1'b0;
    expected  = '0;

    for (int unsigned n = 0; n < Cycles; n++) begin
      @(negedge clk);
      if (read_seen) begin
        check(sp_rdata === expected, $sformatf("sp rdata %h expected %h", sp_rdata, expected));
      end

      // Backdoor access between cycles
      choice = $urandom_range(99);
      addr   = $urandom_range(SpDepth - 1);
      if (choice < 2) begin
        mask = '0;
        mask[$urandom_range(SpWidth-1)] = 1'b1;
        mask[$urandom_range(SpWidth-1)] = 1'b1;
        u_sp.inject_error(addr, mask);
        sp_model[addr] ^= mask;
      end else if (choice < 4) begin
        check(u_sp.peek(addr) === sp_model[addr], "sp peek");
      end else if (choice < 5) begin
        sp_model[addr] = random_sp_word();
        u_sp.poke(addr, sp_model[addr]);
      end

      sp_en    = ($urandom_range(99) < 80);
      sp_write = 1'($urandom_range(1));
      sp_addr  = $clog2(SpDepth)'($urandom_range(SpDepth - 1));
      sp_wdata = random_sp_word();
      read_now = sp_en && !sp_write;
      if (read_now) begin
        expected  = sp_model[sp_addr];
        read_seen = 1'b1;
      end
      if (sp_en && sp_write) begin
        sp_model[sp_addr] = sp_wdata;
      end
    end
    @(negedge clk);
    sp_en = 1'b0;
  endtask

  // Two-port random traffic, with same-address collisions
  task automatic run_tp();
    logic [TpWidth-1:0] expected;
    logic [TpWidth-1:0] mask;
    bit read_seen;
    int unsigned addr;
    int unsigned choice;

    for (int unsigned i = 0; i < TpDepth; i++) begin
      tp_model[i] = random_tp_word();
      u_tp.poke(i, tp_model[i]);
    end
    read_seen = 1'b0;
    expected  = '0;

    for (int unsigned n = 0; n < Cycles; n++) begin
      @(negedge clk);
      if (read_seen) begin
        check(tp_rdata === expected, $sformatf("tp rdata %h expected %h", tp_rdata, expected));
      end

      choice = $urandom_range(99);
      addr   = $urandom_range(TpDepth - 1);
      if (choice < 2) begin
        mask = '0;
        mask[$urandom_range(TpWidth-1)] = 1'b1;
        u_tp.inject_error(addr, mask);
        tp_model[addr] ^= mask;
      end else if (choice < 4) begin
        check(u_tp.peek(addr) === tp_model[addr], "tp peek");
      end

      tp_write = ($urandom_range(99) < 60);
      tp_read  = ($urandom_range(99) < 60);
      tp_waddr = $clog2(TpDepth)'($urandom_range(TpDepth - 1));
      tp_raddr = ($urandom_range(99) < 25) ? tp_waddr : $clog2(TpDepth)'($urandom_range(TpDepth - 1));
      tp_wdata = random_tp_word();

      // Old data on a same-address read and write
      if (tp_read) begin
        expected  = tp_model[tp_raddr];
        read_seen = 1'b1;
      end
      if (tp_write) begin
        tp_model[tp_waddr] = tp_wdata;
      end
    end
    @(negedge clk);
    tp_write = 1'b0;
    tp_read  = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    seed = 32'h5eed_0a11;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle    = 0;
    passed   = 0;
    failed   = 0;
    sp_en    = 1'b0;
    sp_write = 1'b0;
    sp_addr  = '0;
    sp_wdata = '0;
    tp_write = 1'b0;
    tp_read  = 1'b0;
    tp_waddr = '0;
    tp_raddr = '0;
    tp_wdata = '0;

    fork
      run_sp();
      run_tp();
    join

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "wz_ram_tb failed");
    end
    $finish;
  end

endmodule
