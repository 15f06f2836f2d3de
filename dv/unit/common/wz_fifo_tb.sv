// =============================================================================
// wz_fifo_tb.sv : FIFO testbench for flop and RAM storage
// =============================================================================

module wz_fifo_tb #(
    parameter bit          USE_RAM = 1'b0,
    parameter int unsigned DEPTH   = 5
);

  localparam int unsigned Width = 24;
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned PhaseCycles = 3000;
  localparam int unsigned WatchdogCycles = 100000;

  logic                     clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checker samples the reset in disable iff
  logic                     rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                     fifo_in_valid;
  logic                     fifo_in_ready;
  logic        [ Width-1:0] fifo_in_data;
  logic                     fifo_out_valid;
  logic                     fifo_out_ready;
  logic        [ Width-1:0] fifo_out_data;
  logic        [CountW-1:0] fifo_count;

  int unsigned              cycle;
  int unsigned              passed;
  int unsigned              failed;
  int unsigned              waiting;
  logic        [ Width-1:0] model          [$];

  if (USE_RAM) begin : g_ram
    wz_fifo_ram #(
        .WIDTH(Width),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .fifo_in_valid (fifo_in_valid),
        .fifo_in_ready (fifo_in_ready),
        .fifo_in_data  (fifo_in_data),
        .fifo_out_valid(fifo_out_valid),
        .fifo_out_ready(fifo_out_ready),
        .fifo_out_data (fifo_out_data),
        .fifo_count    (fifo_count)
    );
  end else begin : g_flop
    wz_fifo #(
        .WIDTH(Width),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk           (clk),
        .rst_n         (rst_n),
        .fifo_in_valid (fifo_in_valid),
        .fifo_in_ready (fifo_in_ready),
        .fifo_in_data  (fifo_in_data),
        .fifo_out_valid(fifo_out_valid),
        .fifo_out_ready(fifo_out_ready),
        .fifo_out_data (fifo_out_data),
        .fifo_count    (fifo_count)
    );
  end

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

  // One cycle: check state, drive, then account for the handshakes at the next edge
  task automatic step(input int unsigned push_percent, input int unsigned pop_percent);
    @(negedge clk);
    check(fifo_count == CountW'(model.size()), $sformatf("count %0d model %0d", fifo_count, model.size()));
    check(fifo_in_ready == (rst_n && model.size() < DEPTH), $sformatf(
          "ready %b with %0d words", fifo_in_ready, model.size()));
    check(!fifo_out_valid || model.size() != 0, "valid while empty");
    if (USE_RAM) begin
      // The RAM path may take up to three cycles to show its head
      waiting = (model.size() != 0 && !fifo_out_valid) ? waiting + 1 : 0;
      check(waiting <= 3, "head not shown within three cycles");
    end else begin
      check(fifo_out_valid == (model.size() != 0), "valid does not match occupancy");
    end

    fifo_in_valid  = ($urandom_range(99) < push_percent);
    fifo_in_data   = Width'($urandom());
    fifo_out_ready = ($urandom_range(99) < pop_percent);
    #1;
    if (fifo_out_valid && fifo_out_ready) begin
      check(fifo_out_data == model[0], $sformatf("data %h expected %h", fifo_out_data, model[0]));
      void'(model.pop_front());
    end
    if (fifo_in_valid && fifo_in_ready) begin
      model.push_back(fifo_in_data);
    end
  endtask

  // Both sides always active; every cycle after the start must move a word
  task automatic stream(input int unsigned cycles);
    int unsigned pops;
    pops = 0;
    repeat (4) step(100, 100);
    for (int unsigned n = 0; n < cycles; n++) begin
      step(100, 100);
      pops += (fifo_out_valid && fifo_out_ready) ? 1 : 0;
    end
    check(pops == cycles, $sformatf("streamed %0d words in %0d cycles", pops, cycles));
  endtask

  // Reset in mid-cycle, traffic offered during and right after it
  task automatic reset_midtraffic();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    model.delete();
    #1;
    check(!fifo_in_ready && !fifo_out_valid, "handshake signals during reset");
    repeat (3) begin
      @(negedge clk);
      fifo_in_valid  = 1'b1;
      fifo_out_ready = 1'b1;
      check(!fifo_in_ready && !fifo_out_valid && fifo_count == '0, "state during reset");
    end
    rst_n = 1'b1;
    #1;
    if (fifo_in_valid && fifo_in_ready) begin
      model.push_back(fifo_in_data);
    end
  endtask

  initial begin
    int unsigned seed;
    seed = 32'hf1f0_0000 + DEPTH + (USE_RAM ? 32'h100 : 32'h0);
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle          = 0;
    passed         = 0;
    failed         = 0;
    waiting        = 0;
    rst_n          = 1'b0;
    fifo_in_valid  = 1'b0;
    fifo_in_data   = '0;
    fifo_out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Balanced, filling, draining
    repeat (PhaseCycles) step(50, 50);
    repeat (PhaseCycles) step(90, 20);
    repeat (PhaseCycles) step(20, 90);
    stream(200);
    repeat (PhaseCycles) step(70, 70);

    // Full then streaming from full
    repeat (DEPTH * 3) step(100, 0);
    check(model.size() == DEPTH, "did not fill");
    repeat (PhaseCycles / 4) step(100, 100);

    // Resets under traffic
    for (int unsigned n = 0; n < 20; n++) begin
      repeat ($urandom_range(40)) step(60, 40);
      reset_midtraffic();
    end
    repeat (PhaseCycles) step(60, 60);

    // Drain
    repeat (DEPTH + 8) step(0, 100);
    check(model.size() == 0 && !fifo_out_valid, "did not drain");

    $display("%s DEPTH %0d", USE_RAM ? "wz_fifo_ram" : "wz_fifo", DEPTH);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "wz_fifo_tb failed");
    end
    $finish;
  end

endmodule
