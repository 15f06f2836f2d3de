// =============================================================================
// wz_clocking_tb.sv : Reset synchronizer and clock gate testbench
// =============================================================================

module wz_clocking_tb;

  localparam int unsigned Trials = 400;
  localparam int unsigned WatchdogCycles = 100000;

  logic clk;
  logic rst_n_async;
  logic rst_n_sync;
  logic reset_done;
  logic gate_enable;
  logic gate_test_enable;
  logic clk_gated;

  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  wz_sync_reset u_sync_reset (
      .clk        (clk),
      .rst_n_async (rst_n_async),
      .rst_n_sync  (rst_n_sync),
      .reset_done(reset_done)
  );

  wz_clock_gate u_clock_gate (
      .clk             (clk),
      .gate_enable     (gate_enable),
      .gate_test_enable(gate_test_enable),
      .clk_gated       (clk_gated)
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

  // Assert at a random point, release at a random point, count edges to release
  task automatic reset_trial();
    int unsigned edges;
    @(posedge clk);
    #($urandom_range(1, 9));
    rst_n_async = 1'b0;
    #0.1;
    check(rst_n_sync == 1'b0, "reset output not asserted at once");
    check(reset_done == 1'b0, "reset-done flag not cleared at once");
    repeat ($urandom_range(1, 4)) @(posedge clk);
    #($urandom_range(1, 9));
    rst_n_async = 1'b1;
    edges = 0;
    while (rst_n_sync == 1'b0 && edges < 10) begin
      @(posedge clk);
      #1;
      edges++;
      check(reset_done == rst_n_sync, "reset-done flag apart from the reset output");
    end
    check(edges == 3, $sformatf("reset released after %0d edges", edges));
    repeat ($urandom_range(0, 3)) @(posedge clk);
    check(rst_n_sync == 1'b1, "reset output dropped without input");
  endtask

  // Enable is taken while the clock is low; changes while high must not reach the output
  task automatic gate_trial();
    bit expected;
    @(negedge clk);
    #($urandom_range(1, 3));
    gate_enable      = 1'($urandom_range(1));
    gate_test_enable = ($urandom_range(99) < 20);
    expected         = gate_enable | gate_test_enable;
    #1;
    check(clk_gated == 1'b0, "gated clock high while clock low");
    @(posedge clk);
    #1;
    check(clk_gated == expected, $sformatf("gated clock %b expected %b", clk_gated, expected));
    gate_enable      = ~gate_enable;
    gate_test_enable = 1'($urandom_range(1));
    #2;
    check(clk_gated == expected, "enable change passed through while clock high");
  endtask

  initial begin
    int unsigned seed;
    seed = 32'hc10c_0001;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle            = 0;
    passed           = 0;
    failed           = 0;
    rst_n_async      = 1'b0;
    gate_enable      = 1'b0;
    gate_test_enable = 1'b0;
    repeat (3) @(posedge clk);
    rst_n_async = 1'b1;
    repeat (3) @(posedge clk);

    for (int unsigned n = 0; n < Trials; n++) begin
      reset_trial();
      gate_trial();
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "wz_clocking_tb failed");
    end
    $finish;
  end

endmodule
