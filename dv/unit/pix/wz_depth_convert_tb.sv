// =============================================================================
// wz_depth_convert_tb.sv : Depth conversion against the format model
// =============================================================================

module wz_depth_convert_tb;
  import wz_pkg::*;

  localparam int unsigned ConvLat = 2;
  localparam int unsigned MaxVectors = 20000;

  logic                           clk;
  logic                           rst_n;
  logic                           conv_valid_in;
  logic       [       ZFIX_W-1:0] conv_zfix_in;
  wz_format_e                     conv_format_in;
  logic                           conv_valid_out;
  logic       [SAMPLE_WORD_W-1:0] conv_word_out;

  wz_depth_convert dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .conv_valid_in (conv_valid_in),
      .conv_zfix_in  (conv_zfix_in),
      .conv_format_in(conv_format_in),
      .conv_valid_out(conv_valid_out),
      .conv_word_out (conv_word_out)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  wz_pix_watchdog u_watchdog (.clk(clk));

  // Vectors from the model
  logic [ 1:0] vec_format  [MaxVectors];
  logic [32:0] vec_zfix    [MaxVectors];
  logic [31:0] vec_word    [MaxVectors];
  int          vec_count;

  // Expected words in flight
  logic [31:0] expect_word [         $];
  logic        expect_valid[         $];
  int          errors;
  int          checked;

  // Exact unorm rounding, written from the format definition
  function automatic logic [31:0] unorm_model(input logic [32:0] zfix, input int unsigned bits);
    logic [63:0] product;
    product = 64'(zfix) * ((64'd1 << bits) - 64'd1) + 64'h8000_0000;
    return 32'(product >> 32);
  endfunction

  task automatic load_vectors(input string path);
    int file;
    int fields;
    logic [31:0] fmt;
    logic [63:0] zfix;
    logic [31:0] word;
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    vec_count = 0;
    while (!$feof(
        file
    ) && vec_count < MaxVectors) begin
      fields = $fscanf(file, "%h %h %h\n", fmt, zfix, word);
      if (fields == 3) begin
        vec_format[vec_count] = fmt[1:0];
        vec_zfix[vec_count]   = zfix[32:0];
        vec_word[vec_count]   = word;
        vec_count++;
      end else if (fields > 0) begin
        $fatal(1, "unparsed vector line %0d", vec_count);
      end
    end
    $fclose(file);
    if (vec_count < 100) begin
      $fatal(1, "too few vectors: %0d", vec_count);
    end
  endtask

  // Output check
  always @(posedge clk) begin
    if (rst_n) begin
      if (expect_valid.size() >= ConvLat) begin
        logic        want_valid;
        logic [31:0] want_word;
        want_valid = expect_valid.pop_front();
        want_word  = expect_word.pop_front();
        if (conv_valid_out !== want_valid) begin
          $error("valid out %b, expected %b", conv_valid_out, want_valid);
          errors++;
        end else if (want_valid) begin
          checked++;
          if (conv_word_out !== want_word) begin
            $error("word %h, expected %h", conv_word_out, want_word);
            errors++;
          end
        end
      end
      expect_valid.push_back(conv_valid_in);
      expect_word.push_back(conv_valid_in ? vec_word[drive_index] : 32'h0);
    end
  end

  int drive_index;

  initial begin
    string path;
    int unsigned seed;
    errors = 0;
    checked = 0;
    drive_index = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "+vectors=<dir>/conv.hex is required");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);

    // Independent check of the vectors for the unorm formats
    for (int index = 0; index < vec_count; index++) begin
      if (vec_format[index] == FMT_D16 && vec_word[index] != unorm_model(vec_zfix[index], 16)) begin
        $error("model disagreement D16 at %0d", index);
        errors++;
      end
      if (vec_format[index] == FMT_D24S8 && vec_word[index] != {unorm_model(
              vec_zfix[index], 24
          ) [23:0], 8'h00}) begin
        $error("model disagreement D24 at %0d", index);
        errors++;
      end
    end

    rst_n          = 1'b0;
    conv_valid_in  = 1'b0;
    conv_zfix_in   = '0;
    conv_format_in = FMT_D16;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Full rate, then random gaps, then a reset in mid-traffic
    for (int pass = 0; pass < 2; pass++) begin
      for (drive_index = 0; drive_index < vec_count;) begin
        @(negedge clk);
        if (pass == 0 || $urandom_range(0, 3) != 0) begin
          conv_valid_in  = 1'b1;
          conv_zfix_in   = vec_zfix[drive_index];
          conv_format_in = wz_format_e'(vec_format[drive_index]);
        end else begin
          conv_valid_in = 1'b0;
          conv_zfix_in  = 33'($urandom());
        end
        @(posedge clk);
        #0.1;
        if (conv_valid_in) drive_index++;
        if (pass == 1 && drive_index == vec_count / 2 && conv_valid_in) begin
          rst_n = 1'b0;
          conv_valid_in = 1'b0;
          expect_valid.delete();
          expect_word.delete();
          @(posedge clk);
          #0.1;
          if (conv_valid_out !== 1'b0) begin
            $error("valid out during reset");
            errors++;
          end
          rst_n = 1'b1;
        end
      end
    end
    @(negedge clk);
    conv_valid_in = 1'b0;
    repeat (ConvLat + 2) @(posedge clk);

    if (checked < vec_count) begin
      $error("only %0d words checked", checked);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "wz_depth_convert_tb FAILED: %0d errors", errors);
    end
    $display("wz_depth_convert_tb PASSED: %0d words checked", checked);
    $finish;
  end

endmodule
