// =============================================================================
// wz_depth_convert_tb.sv : Depth format conversion testbench
// =============================================================================

module wz_depth_convert_tb;
  import wz_pkg::*;

  localparam int unsigned ConvLat = 2;
  localparam int unsigned RandomValues = 200000;
  localparam longint ZOne = 64'h1_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  logic                           conv_valid_in;
  logic       [       ZFIX_W-1:0] conv_zfix_in;
  wz_format_e                     conv_format_in;
  logic                           conv_valid_out;
  logic       [SAMPLE_WORD_W-1:0] conv_word_out;

  wz_depth_convert u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .conv_valid_in (conv_valid_in),
      .conv_zfix_in  (conv_zfix_in),
      .conv_format_in(conv_format_in),
      .conv_valid_out(conv_valid_out),
      .conv_word_out (conv_word_out)
  );

  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;

  // Reference conversion: integer formats by the defining formula, float through double
  function automatic longint unsigned to_word(input longint unsigned v, input wz_format_e format);
    logic [63:0] bits;
    longint unsigned keep;
    longint unsigned rest;
    longint unsigned exp32;
    case (format)
      FMT_D16:   return (v * 65535 + 64'h8000_0000) >> 32;
      FMT_D24S8: return ((v * 64'hFF_FFFF + 64'h8000_0000) >> 32) << 8;
      default: begin
        if (v == 0) return 0;
        bits  = $realtobits(real'(v) / 4294967296.0);
        exp32 = longint'(bits[62:52]) - 1023 + 127;
        keep  = bits[51:29];
        rest  = bits[28:0];
        if (rest > (64'd1 << 28) || (rest == (64'd1 << 28) && keep[0])) return ((exp32 << 23) | keep) + 1;
        return (exp32 << 23) | keep;
      end
    endcase
  endfunction

  typedef struct {
    longint unsigned v;
    wz_format_e      format;
  } input_t;

  input_t inputs[$];
  input_t pipe  [$];

  function automatic longint unsigned random_value();
    int kind;
    longint unsigned v;
    kind = $urandom_range(0, 9);
    v = {$urandom(), $urandom()} % (ZOne + 1);
    case (kind)
      0: return v >> $urandom_range(0, 32);
      1: return ZOne - $urandom_range(0, 300);
      2: return $urandom_range(0, 300);
      // Float ties: the dropped bits are exactly one half
      3: begin
        int shift;
        shift = $urandom_range(0, 8);
        v = (64'h8000_0000 | (longint'($urandom()) & 64'h7FFF_FF00) | 64'h80) >> shift;
        return v;
      end
      // Integer formats: values next to a rounding step
      4:
      return (((longint'($urandom_range(
          0, 65535
      )) << 32) + 64'h8000_0000) / 65535) + $urandom_range(
          0, 2
      ) - 1;
      5:
      return (((longint'($urandom_range(
          0, 24'hFFFFFF
      )) << 32) + 64'h8000_0000) / 64'hFF_FFFF) + $urandom_range(
          0, 2
      ) - 1;
      default: return v;
    endcase
  endfunction

  initial begin
    longint unsigned expected;
    input_t item;
    int unsigned start_errors;
    conv_valid_in  = 1'b0;
    conv_zfix_in   = '0;
    conv_format_in = FMT_D16;
    void'($urandom(11));

    // Corner values in every format, then random values
    for (int format = 0; format < 3; format++) begin
      longint unsigned corners[$] = '{
          0,
          1,
          2,
          64'h7FFF,
          64'h8000,
          64'h8000_0000,
          64'h8000_0080,
          64'h8000_0180,
          64'h0100_0001,
          64'h0100_0003,
          64'hFFFF_FF7F,
          64'hFFFF_FF80,
          64'hFFFF_FFFF,
          ZOne
      };
      foreach (corners[i]) inputs.push_back('{corners[i], wz_format_e'(format)});
    end
    for (int i = 0; i < RandomValues; i++) begin
      inputs.push_back('{random_value(), wz_format_e'($urandom_range(0, 2))});
    end

    start_errors = errors;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    while (inputs.size() != 0 || pipe.size() != 0) begin
      @(negedge clk);
      if (conv_valid_out) begin
        checks++;
        if (pipe.size() == 0) begin
          errors++;
          $display("error: output with no input");
        end else begin
          item = pipe.pop_front();
          expected = to_word(item.v, item.format);
          if (conv_word_out != 32'(expected)) begin
            errors++;
            if (errors < 20) begin
              $display("error: format %0d value %h: got %h expected %h", item.format, item.v, conv_word_out,
                       expected);
            end
          end
        end
      end
      @(posedge clk);
      #1;
      // Random gaps, so the valid pipeline is exercised too
      conv_valid_in = 1'b0;
      if (inputs.size() != 0 && $urandom_range(0, 3) != 0) begin
        item = inputs.pop_front();
        conv_valid_in = 1'b1;
        conv_zfix_in = ZFIX_W'(item.v);
        conv_format_in = item.format;
        pipe.push_back(item);
      end
      if (pipe.size() > ConvLat + 1) begin
        errors++;
        $display("error: converter latency above %0d", ConvLat);
        break;
      end
    end
    if (errors == start_errors && checks > RandomValues) begin
      tests_passed++;
      $display("PASS: convert_formats");
    end else begin
      tests_failed++;
      $display("FAIL: convert_formats");
    end
    $display("info: %0d conversions checked", checks);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "wz_depth_convert_tb failed");
    $finish;
  end

endmodule
