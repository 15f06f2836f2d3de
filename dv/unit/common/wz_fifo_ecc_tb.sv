// =============================================================================
// wz_fifo_ecc_tb.sv : Protected RAM FIFO testbench
// =============================================================================

// The scoreboard updates its counts with blocking assignments in clocked blocks
/* verilator lint_off BLKSEQ */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module wz_fifo_ecc_tb;

  localparam int unsigned Width = 150;
  localparam int unsigned KeyW = 40;
  localparam int unsigned Depth = 16;
  localparam int unsigned BodyW = ((Width + 63) / 64) * 64;
  localparam int unsigned Words = 20000;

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
  // Device
  // ===========================================================================

  logic                       in_valid;
  logic                       in_ready;
  logic [          Width-1:0] in_data;
  logic [           KeyW-1:0] in_key;
  logic                       out_valid;
  logic                       out_ready;
  logic [          Width-1:0] out_data;
  logic [           KeyW-1:0] out_key;
  logic                       out_fixed;
  logic                       out_body_lost;
  logic                       out_key_lost;
  logic [$clog2(Depth+1)-1:0] count;

  wz_fifo_ram_ecc #(
      .WIDTH(Width),
      .KEY_W(KeyW),
      .DEPTH(Depth)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fifo_in_valid     (in_valid),
      .fifo_in_ready     (in_ready),
      .fifo_in_data      (in_data),
      .fifo_in_key       (in_key),
      .fifo_out_valid    (out_valid),
      .fifo_out_ready    (out_ready),
      .fifo_out_data     (out_data),
      .fifo_out_key      (out_key),
      .fifo_out_fixed    (out_fixed),
      .fifo_out_body_lost(out_body_lost),
      .fifo_out_key_lost (out_key_lost),
      .fifo_count        (count)
  );

  // ===========================================================================
  // Stimulus and scoreboard
  // ===========================================================================

  typedef enum int unsigned {
    FlipNone,
    FlipBodyOne,
    FlipBodyTwoWords,
    FlipBodyTwo,
    FlipKeyOne,
    FlipKeyTwo,
    FlipBothTwo
  } flip_e;

  logic        [Width-1:0] expect_data    [$];
  logic        [ KeyW-1:0] expect_key     [$];
  int unsigned             sent;
  int unsigned             received;
  int unsigned             seen_fixed;
  int unsigned             seen_body_lost;
  int unsigned             seen_key_lost;
  flip_e                   head_flip;
  bit                      head_flipped;
  int unsigned             held_cycles;

  function automatic logic [Width-1:0] random_data();
    logic [Width-1:0] value;
    for (int i = 0; i < Width; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // A flip lands on a head that has not been offered yet, as in the array's fault model
  task automatic flip_head(input flip_e kind);
    logic [BodyW-1:0] body_mask;
    logic [ KeyW-1:0] key_mask;
    int               bit_a;
    int               bit_b;
    body_mask = '0;
    key_mask  = '0;
    bit_a     = $urandom_range(Width - 1);
    case (kind)
      FlipBodyOne: body_mask[bit_a] = 1'b1;
      FlipBodyTwoWords: begin
        bit_a = $urandom_range(63);
        bit_b = 64 + $urandom_range(Width - 65);
        body_mask[bit_a] = 1'b1;
        body_mask[bit_b] = 1'b1;
      end
      FlipBodyTwo: begin
        bit_a = $urandom_range(62);
        body_mask[bit_a] = 1'b1;
        body_mask[bit_a+1] = 1'b1;
      end
      FlipKeyOne:  key_mask[$urandom_range(KeyW-1)] = 1'b1;
      FlipKeyTwo: begin
        bit_a = $urandom_range(KeyW - 2);
        key_mask[bit_a] = 1'b1;
        key_mask[bit_a+1] = 1'b1;
      end
      FlipBothTwo: begin
        body_mask[0] = 1'b1;
        body_mask[1] = 1'b1;
        key_mask[0]  = 1'b1;
        key_mask[1]  = 1'b1;
      end
      default: begin
      end
    endcase
    u_dut.inject_error(body_mask, key_mask);
  endtask

  initial begin
    rst_n          = 1'b0;
    in_valid       = 1'b0;
    out_ready      = 1'b0;
    in_data        = '0;
    in_key         = '0;
    passed         = 0;
    failed         = 0;
    sent           = 0;
    received       = 0;
    seen_fixed     = 0;
    seen_body_lost = 0;
    seen_key_lost  = 0;
    head_flipped   = 1'b0;
    head_flip      = FlipNone;
    held_cycles    = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    while (received < Words) begin
      @(negedge clk);

      // Push
      in_valid = (sent < Words) && ($urandom_range(3) != 0);
      in_data  = random_data();
      in_key   = KeyW'({$urandom(), $urandom()});

      // Flip a fresh head
      if (u_dut.coded_valid && !head_flipped) begin
        head_flipped = 1'b1;
        head_flip    = flip_e'($urandom_range(7) < 3 ? FlipNone : $urandom_range(1, 6));
        if ($urandom_range(31) == 0) head_flip = FlipBothTwo;
        flip_head(head_flip);
      end
      out_ready = ($urandom_range(3) != 0);

      @(posedge clk);
      #1;
    end
    $display("%0d words, %0d fixed, %0d body lost, %0d key lost", received, seen_fixed, seen_body_lost, seen_key_lost);
    check(seen_fixed > 0 && seen_body_lost > 0 && seen_key_lost > 0, "every outcome seen");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Outcome of each pop against the flip that its head took
  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      expect_data.push_back(in_data);
      expect_key.push_back(in_key);
      sent++;
    end
    if (rst_n && out_valid && out_ready) begin
      logic [Width-1:0] want_data;
      logic [ KeyW-1:0] want_key;
      want_data = expect_data.pop_front();
      want_key  = expect_key.pop_front();
      received++;
      case (head_flip)
        FlipNone: begin
          check(out_data == want_data && out_key == want_key, "clean word changed");
          check(!out_fixed && !out_body_lost && !out_key_lost, "clean word flagged");
        end
        FlipBodyOne, FlipBodyTwoWords, FlipKeyOne: begin
          check(out_data == want_data && out_key == want_key, "single-bit word not corrected");
          check(out_fixed && !out_body_lost && !out_key_lost, "corrected word not flagged alone");
        end
        FlipBodyTwo: begin
          check(out_key == want_key, "key changed beside a lost body");
          check(out_body_lost && !out_key_lost, "lost body not flagged");
        end
        FlipKeyTwo: begin
          check(out_data == want_data, "body changed beside a lost key");
          check(out_key_lost && !out_body_lost, "lost key not flagged");
        end
        default: begin
          check(out_body_lost && out_key_lost, "both losses not flagged");
        end
      endcase
      seen_fixed += int'(out_fixed);
      seen_body_lost += int'(out_body_lost);
      seen_key_lost += int'(out_key_lost);
      head_flipped = 1'b0;
      head_flip    = FlipNone;
    end
  end

  // A flipped head is withheld for exactly one cycle
  always @(posedge clk) begin
    if (rst_n && u_dut.coded_valid && !out_valid) held_cycles++;
    else held_cycles = 0;
    check(held_cycles <= 1, "head withheld for more than one cycle");
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on BLKSEQ */
