// =============================================================================
// wz_secded_tb.sv : SECDED codec and parity testbench
// =============================================================================

module wz_secded_tb #(
    parameter int unsigned DATA_W = 32
);

  localparam int unsigned CheckW = wz_pkg::secded_check_w(DATA_W);
  localparam int unsigned CodeW = DATA_W + CheckW;
  localparam bit Exhaustive = (DATA_W <= 32);
  localparam int unsigned DataTrials = Exhaustive ? 40 : 400;
  localparam int unsigned RandomFlips = 2000;
  localparam int unsigned WatchdogTime = 100_000_000;

  logic        [DATA_W-1:0] enc_data;
  logic        [CheckW-1:0] enc_check;
  logic        [DATA_W-1:0] dec_data;
  logic        [CheckW-1:0] dec_check;
  logic        [DATA_W-1:0] dec_data_fixed;
  logic                     dec_single;
  logic                     dec_double;
  logic                     par_bit;

  int unsigned              passed;
  int unsigned              failed;

  wz_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .enc_data (enc_data),
      .enc_check(enc_check)
  );

  wz_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .dec_data      (dec_data),
      .dec_check     (dec_check),
      .dec_data_fixed(dec_data_fixed),
      .dec_single    (dec_single),
      .dec_double    (dec_double)
  );

  wz_parity #(
      .WIDTH(DATA_W)
  ) u_parity (
      .par_data(enc_data),
      .par_bit (par_bit)
  );

  initial begin
    #(WatchdogTime);
    $fatal(1, "watchdog: no finish after %0d time units", WatchdogTime);
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) begin
        $display("FAIL: %s", what);
      end
    end
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < DATA_W; i += 32) begin
      value = (value << 32) | DATA_W'($urandom());
    end
    return value;
  endfunction

  // Present a code word with some bits flipped to the decoder
  task automatic apply(input logic [CodeW-1:0] codeword, input logic [CodeW-1:0] flips);
    logic [CodeW-1:0] corrupted;
    corrupted = codeword ^ flips;
    dec_data  = corrupted[DATA_W-1:0];
    dec_check = corrupted[CodeW-1:DATA_W];
    #1;
  endtask

  task automatic test_word(input logic [DATA_W-1:0] data);
    logic [CodeW-1:0] codeword;
    logic [CodeW-1:0] flips;
    int unsigned first;
    int unsigned second;

    enc_data = data;
    #1;
    codeword = {enc_check, data};
    check(par_bit == ($countones(data) % 2 == 1), $sformatf("parity of %h", data));

    // Clean word
    apply(codeword, '0);
    check(dec_data_fixed == data && !dec_single && !dec_double, $sformatf("clean %h", data));

    if (Exhaustive) begin
      for (int unsigned i = 0; i < CodeW; i++) begin
        flips = '0;
        flips[i] = 1'b1;
        apply(codeword, flips);
        check(dec_data_fixed == data && dec_single && !dec_double, $sformatf(
              "single bit %0d of %h: fixed %h single %b double %b",
              i,
              data,
              dec_data_fixed,
              dec_single,
              dec_double
              ));
        for (int unsigned j = i + 1; j < CodeW; j++) begin
          flips[j] = 1'b1;
          apply(codeword, flips);
          check(!dec_single && dec_double, $sformatf("double bits %0d %0d of %h", i, j, data));
          flips[j] = 1'b0;
        end
      end
    end else begin
      for (int unsigned n = 0; n < RandomFlips / DataTrials + 1; n++) begin
        first = $urandom_range(CodeW - 1);
        second = (first + 1 + $urandom_range(CodeW - 2)) % CodeW;
        flips = '0;
        flips[first] = 1'b1;
        apply(codeword, flips);
        check(dec_data_fixed == data && dec_single && !dec_double, $sformatf(
              "single bit %0d of %h", first, data));
        flips[second] = 1'b1;
        apply(codeword, flips);
        check(!dec_single && dec_double, $sformatf("double bits %0d %0d of %h", first, second, data));
      end
    end
  endtask

  initial begin
    int unsigned seed;
    seed = 32'h00ec_c0de + DATA_W;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    passed = 0;
    failed = 0;

    test_word('0);
    test_word('1);
    for (int unsigned n = 0; n < DataTrials; n++) begin
      test_word(random_data());
    end

    $display("DATA_W %0d, %0d check bits", DATA_W, CheckW);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "wz_secded_tb failed");
    end
    $finish;
  end

endmodule
