// =============================================================================
// wz_vote_tb.sv : Voted register and duplicated RAM testbench
// =============================================================================

module wz_vote_tb;

  localparam int unsigned VoteW = 45;
  localparam int unsigned DupDepth = 16;
  localparam int unsigned DupW = 37;
  localparam int unsigned AddrW = $clog2(DupDepth);
  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;

  int unsigned passed;
  int unsigned failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Devices
  // ===========================================================================

  logic             vote_write;
  logic [VoteW-1:0] vote_wdata;
  logic [VoteW-1:0] vote_rdata;
  logic             vote_fixed;

  wz_vote_reg #(
      .WIDTH(VoteW)
  ) u_vote (
      .clk       (clk),
      .rst_n     (rst_n),
      .vote_write(vote_write),
      .vote_wdata(vote_wdata),
      .vote_rdata(vote_rdata),
      .vote_fixed(vote_fixed)
  );

  logic                        dup_write;
  logic [           AddrW-1:0] dup_waddr;
  logic [            DupW-1:0] dup_wdata;
  logic                        dup_read;
  logic [           AddrW-1:0] dup_raddr;
  logic [            DupW-1:0] dup_rdata;
  logic                        dup_ok;
  logic                        dup_fixed;

  wz_ram_dup #(
      .DEPTH(DupDepth),
      .WIDTH(DupW)
  ) u_dup (
      .clk            (clk),
      .ram_write      (dup_write),
      .ram_waddr      (dup_waddr),
      .ram_wdata      (dup_wdata),
      .ram_read       (dup_read),
      .ram_raddr      (dup_raddr),
      .ram_rdata      (dup_rdata),
      .ram_rdata_ok   (dup_ok),
      .ram_rdata_fixed(dup_fixed)
  );

  // ===========================================================================
  // Voted register: any flips confined to one copy are outvoted and scrubbed
  // ===========================================================================

  logic [VoteW-1:0] vote_model;
  int unsigned      vote_flips;
  int unsigned      vote_fixes;

  task automatic vote_cycle();
    logic [VoteW-1:0] mask;
    int unsigned      copy;
    check(!vote_fixed, "vote_fixed still set a cycle after the flip");
    check(vote_rdata == vote_model, $sformatf("vote %h expected %h", vote_rdata, vote_model));
    if ($urandom_range(99) < 20) begin
      mask = '0;
      for (int b = 0; b < VoteW; b++) mask[b] = ($urandom_range(99) < 10);
      if (mask == '0) mask[$urandom_range(VoteW-1)] = 1'b1;
      copy = $urandom_range(2);
      u_vote.inject_error(copy, mask);
      vote_flips++;
      #1;
      check(vote_fixed, "flip in one copy not flagged");
      check(vote_rdata == vote_model, $sformatf("vote %h after a flip in copy %0d, expected %h", vote_rdata, copy,
                                                vote_model));
    end
    vote_write = ($urandom_range(99) < 25);
    vote_wdata = VoteW'({$urandom, $urandom});
  endtask

  always @(posedge clk) begin
    if (vote_write) vote_model <= vote_wdata;
    if (vote_fixed) vote_fixes <= vote_fixes + 1;
  end

  // ===========================================================================
  // Duplicated RAM: a word that fails in one copy is taken from the other
  // ===========================================================================

  logic [DupW-1:0] dup_model   [DupDepth];
  bit              dup_flipped [2]       [DupDepth];
  bit              read_pending;
  int unsigned     read_addr;
  int unsigned     dup_reads_fixed;
  int unsigned     dup_reads_lost;

  task automatic dup_cycle();
    if (read_pending) begin
      bit expect_ok;
      expect_ok = !(dup_flipped[0][read_addr] && dup_flipped[1][read_addr]);
      check(dup_ok == expect_ok, $sformatf("duplicated RAM word %0d ok %b expected %b", read_addr, dup_ok, expect_ok));
      check(dup_fixed == (dup_flipped[0][read_addr] && !dup_flipped[1][read_addr]), $sformatf(
            "duplicated RAM word %0d fixed flag %b", read_addr, dup_fixed));
      if (expect_ok) begin
        check(dup_rdata == dup_model[read_addr], $sformatf(
              "duplicated RAM word %0d read %h expected %h", read_addr, dup_rdata, dup_model[read_addr]));
      end
      if (dup_fixed) dup_reads_fixed++;
      if (!dup_ok) dup_reads_lost++;
    end

    // One flipped bit per copy and word, which parity detects
    if ($urandom_range(99) < 8) begin
      int unsigned copy;
      int unsigned addr;
      copy = $urandom_range(1);
      addr = $urandom_range(DupDepth - 1);
      if (!dup_flipped[copy][addr] && !(dup_write && 32'(dup_waddr) == addr)) begin
        u_dup.inject_error(copy, addr, (DupW + 1)'(1) << $urandom_range(DupW));
        dup_flipped[copy][addr] = 1'b1;
      end
    end

    dup_write = ($urandom_range(99) < 30);
    dup_waddr = AddrW'($urandom_range(DupDepth - 1));
    dup_wdata = DupW'({$urandom, $urandom});
    dup_read  = ($urandom_range(99) < 60);
    dup_raddr = AddrW'($urandom_range(DupDepth - 1));
    if (dup_read && dup_write && dup_raddr == dup_waddr) dup_read = 1'b0;
    read_pending = dup_read;
    read_addr    = 32'(dup_raddr);
  endtask

  always @(posedge clk) begin
    if (dup_write) begin
      dup_model[dup_waddr] <= dup_wdata;
      dup_flipped[0][dup_waddr] <= 1'b0;
      dup_flipped[1][dup_waddr] <= 1'b0;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    passed = 0;
    failed = 0;
    vote_flips = 0;
    vote_fixes = 0;
    dup_reads_fixed = 0;
    dup_reads_lost = 0;
    vote_write = 1'b0;
    vote_wdata = '0;
    vote_model = '0;
    dup_write = 1'b0;
    dup_read = 1'b0;
    dup_waddr = '0;
    dup_raddr = '0;
    dup_wdata = '0;
    read_pending = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check(vote_rdata == '0 && !vote_fixed, "voted register not zero after reset");

    // Every word written once before it is read
    for (int a = 0; a < DupDepth; a++) begin
      dup_write = 1'b1;
      dup_waddr = a[AddrW-1:0];
      dup_wdata = DupW'({$urandom, $urandom});
      @(negedge clk);
    end
    dup_write = 1'b0;
    @(negedge clk);

    repeat (Cycles) begin
      vote_cycle();
      dup_cycle();
      @(negedge clk);
    end
    vote_write = 1'b0;
    dup_write  = 1'b0;
    dup_read   = 1'b0;
    @(negedge clk);

    // The same bit in two copies is outside the fault model and wins the vote
    u_vote.inject_error(0, 1);
    u_vote.inject_error(1, 1);
    #1;
    check(vote_rdata[0] != vote_model[0], "a bit flipped in two copies was expected to win the vote");
    @(negedge clk);

    check(vote_fixes == vote_flips + 1, $sformatf("vote corrections %0d, flips %0d", vote_fixes, vote_flips + 1));
    check(dup_reads_fixed != 0 && dup_reads_lost != 0, $sformatf(
          "duplicated RAM reads fixed %0d, lost %0d", dup_reads_fixed, dup_reads_lost));
    $display("voted register: %0d flips corrected; duplicated RAM: %0d reads fixed, %0d reads with both copies bad",
             vote_fixes, dup_reads_fixed, dup_reads_lost);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "wz_vote_tb failed");
    $finish;
  end

endmodule
