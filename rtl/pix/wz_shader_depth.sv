// =============================================================================
// wz_shader_depth.sv : Shader depth clamp and format conversion
// =============================================================================

module wz_shader_depth
  import wz_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           shd_valid_in,
    input  logic       [      FLOAT_W-1:0] shd_depth_in,
    input  wz_format_e                     shd_format_in,
    input  logic       [      FLOAT_W-1:0] shd_viewport_min,
    input  logic       [      FLOAT_W-1:0] shd_viewport_max,
    output logic                           shd_valid_out,
    output logic       [SAMPLE_WORD_W-1:0] shd_word_out,
    output logic                           shd_clamped_out,
    output logic                           shd_nan_out
);

  /* verilator lint_off UNUSEDPARAM */  // published for the late test pipeline
  localparam int unsigned SHADER_LAT = 4;
  /* verilator lint_on UNUSEDPARAM */

  // Fixed point with the 2^-55 bit as its LSB holds every float32 at or above 2^-32 exactly
  localparam int unsigned FixW = 56;
  localparam int unsigned FixFrac = 55;
  localparam int unsigned ErrW = FixW + 2;
  localparam logic [7:0] MinExponent = 8'd95;

  typedef struct packed {
    wz_format_e         format;
    logic               clamped;
    logic               nan;
    logic [FLOAT_W-1:0] value;
  } stage1_t;

  typedef struct packed {
    wz_format_e         format;
    logic               clamped;
    logic               nan;
    logic [FLOAT_W-1:0] value;
    logic [FixW-1:0]    fixed;
  } stage2_t;

  typedef struct packed {
    wz_format_e         format;
    logic               clamped;
    logic               nan;
    logic [FLOAT_W-1:0] value;
    logic [16:0]        unorm16_high;
    logic [24:0]        unorm24_high;
    logic [1:0]         unorm16_adjust;
    logic [1:0]         unorm24_adjust;
  } stage3_t;

  // ===========================================================================
  // Stage 1: NaN, sign and viewport clamp
  // ===========================================================================

  logic    input_nan;
  logic    input_negative;
  logic [FLOAT_W-1:0] input_value;
  stage1_t stage1_next;
  stage1_t stage1_q;
  logic    stage1_valid_q;

  assign input_nan      = (shd_depth_in[30:23] == 8'hFF) && (shd_depth_in[22:0] != '0);
  assign input_negative = shd_depth_in[31] && (shd_depth_in[30:0] != '0);
  assign input_value    = {1'b0, shd_depth_in[30:0]};

  always_comb begin
    stage1_next = '0;
    stage1_next.format = shd_format_in;
    stage1_next.nan = input_nan;
    stage1_next.clamped = !input_nan && (input_negative || input_value < shd_viewport_min
                                         || input_value > shd_viewport_max);
    if (input_nan || input_negative || input_value < shd_viewport_min) begin
      stage1_next.value = shd_viewport_min;
    end else if (input_value > shd_viewport_max) begin
      stage1_next.value = shd_viewport_max;
    end else begin
      stage1_next.value = input_value;
    end
  end

  // ===========================================================================
  // Stage 2: fixed point
  // ===========================================================================

  stage2_t stage2_next;
  stage2_t stage2_q;
  logic    stage2_valid_q;

  always_comb begin
    logic [7:0] exponent;
    exponent            = stage1_q.value[30:23];
    stage2_next.format  = stage1_q.format;
    stage2_next.clamped = stage1_q.clamped;
    stage2_next.nan     = stage1_q.nan;
    stage2_next.value   = stage1_q.value;
    if (exponent < MinExponent) begin
      stage2_next.fixed = '0;
    end else begin
      stage2_next.fixed = FixW'({1'b1, stage1_q.value[22:0]}) << (exponent - MinExponent);
    end
  end

  // ===========================================================================
  // Stage 3: round half up of f * (2^n - 1), error term
  // ===========================================================================

  function automatic logic [1:0] unorm_adjust(input logic [FixW-1:0] fixed, input int unsigned bits);
    logic signed [ErrW-1:0] error;
    logic        [FixW-1:0] low_shifted;
    low_shifted = (fixed << bits) & ((FixW'(1) << FixFrac) - 1'b1);
    error = $signed({2'b00, low_shifted}) + $signed(ErrW'(1) << (FixFrac - 1)) - $signed({2'b00, fixed});
    if (error[ErrW-1]) begin
      return 2'b11;
    end else if (error[FixFrac]) begin
      return 2'b01;
    end
    return 2'b00;
  endfunction

  stage3_t stage3_next;
  stage3_t stage3_q;
  logic    stage3_valid_q;

  always_comb begin
    stage3_next.format         = stage2_q.format;
    stage3_next.clamped        = stage2_q.clamped;
    stage3_next.nan            = stage2_q.nan;
    stage3_next.value          = stage2_q.value;
    stage3_next.unorm16_high   = stage2_q.fixed[FixFrac-:17];
    stage3_next.unorm24_high   = stage2_q.fixed[FixFrac-:25];
    stage3_next.unorm16_adjust = unorm_adjust(stage2_q.fixed, 16);
    stage3_next.unorm24_adjust = unorm_adjust(stage2_q.fixed, 24);
  end

  // ===========================================================================
  // Stage 4: adjust and select
  // ===========================================================================

  logic [             16:0] stage4_unorm16;
  logic [             24:0] stage4_unorm24;
  logic [SAMPLE_WORD_W-1:0] stage4_word;
  logic                     stage4_valid_q;
  logic [SAMPLE_WORD_W-1:0] stage4_word_q;
  logic                     stage4_clamped_q;
  logic                     stage4_nan_q;

  assign stage4_unorm16 = stage3_q.unorm16_high + {{15{stage3_q.unorm16_adjust[1]}}, stage3_q.unorm16_adjust};
  assign stage4_unorm24 = stage3_q.unorm24_high + {{23{stage3_q.unorm24_adjust[1]}}, stage3_q.unorm24_adjust};

  always_comb begin
    unique case (stage3_q.format)
      FMT_D16:   stage4_word = {16'd0, stage4_unorm16[15:0]};
      FMT_D24S8: stage4_word = {stage4_unorm24[23:0], 8'd0};
      default:   stage4_word = stage3_q.value;
    endcase
  end

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage3_valid_q <= 1'b0;
      stage4_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= shd_valid_in;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
      stage4_valid_q <= stage3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (shd_valid_in) stage1_q <= stage1_next;
    if (stage1_valid_q) stage2_q <= stage2_next;
    if (stage2_valid_q) stage3_q <= stage3_next;
    if (stage3_valid_q) begin
      stage4_word_q    <= stage4_word;
      stage4_clamped_q <= stage3_q.clamped;
      stage4_nan_q     <= stage3_q.nan;
    end
  end

  // The carry bits are zero because a clamped depth never exceeds 1.0
  logic unused_carry;
  assign unused_carry    = stage4_unorm16[16] ^ stage4_unorm24[24];

  assign shd_valid_out   = stage4_valid_q;
  assign shd_word_out    = stage4_word_q;
  assign shd_clamped_out = stage4_clamped_q;
  assign shd_nan_out     = stage4_nan_q;

endmodule
