// =============================================================================
// wz_depth_convert.sv : Clamped fixed-point depth to surface format
// =============================================================================

module wz_depth_convert
  import wz_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           conv_valid_in,
    input  logic       [       ZFIX_W-1:0] conv_zfix_in,
    input  wz_format_e                     conv_format_in,
    output logic                           conv_valid_out,
    output logic       [SAMPLE_WORD_W-1:0] conv_word_out
);

  /* verilator lint_off UNUSEDPARAM */  // published for the units that pipeline around it
  localparam int unsigned CONV_LAT = 2;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned FracW = PLANE_FRAC_W;
  localparam int unsigned ErrW = FracW + 3;
  localparam int unsigned MantW = 24;
  localparam int unsigned ExpW = 8;
  localparam int unsigned LeadW = 5;

  // Exponent of v / 2^32 with the leading one at bit k is k - 32 + 127
  localparam logic [ExpW-1:0] ExpBias = 8'd95;

  typedef struct packed {
    wz_format_e       format;
    logic             is_one;
    logic             is_zero;
    logic [15:0]      unorm16_high;
    logic [23:0]      unorm24_high;
    logic [1:0]       unorm16_adjust;
    logic [1:0]       unorm24_adjust;
    logic [LeadW-1:0] lead;
    logic [FracW-1:0] normalized;
  } conv_stage_t;

  // ===========================================================================
  // Stage 1: unorm error terms, leading one, normalize
  // ===========================================================================

  // d = floor((v * (2^n - 1) + 2^31) / 2^32) = (v >> (32 - n)) + floor(e / 2^32) with
  // e = ((v << n) mod 2^32) + 2^31 - v, and floor(e / 2^32) is -1, 0 or +1.
  function automatic logic [1:0] unorm_adjust(input logic [FracW-1:0] value, input int unsigned bits);
    logic signed [ ErrW-1:0] error;
    logic        [FracW-1:0] low_shifted;
    low_shifted = value << bits;
    error = $signed({3'b000, low_shifted}) + $signed(ErrW'(35'h0_8000_0000)) - $signed({3'b000, value});
    if (error[ErrW-1]) begin
      return 2'b11;
    end else if (error[FracW]) begin
      return 2'b01;
    end
    return 2'b00;
  endfunction

  logic        [FracW-1:0] stage1_value;
  logic        [LeadW-1:0] stage1_lead;
  logic                    stage1_found;
  conv_stage_t             stage1_next;
  conv_stage_t             stage1_q;
  logic                    stage1_valid_q;

  assign stage1_value = conv_zfix_in[FracW-1:0];

  always_comb begin
    stage1_lead  = '0;
    stage1_found = 1'b0;
    for (int bit_idx = FracW - 1; bit_idx >= 0; bit_idx--) begin
      if (!stage1_found && stage1_value[bit_idx]) begin
        stage1_lead  = LeadW'(bit_idx);
        stage1_found = 1'b1;
      end
    end
  end

  always_comb begin
    stage1_next                = '0;
    stage1_next.format         = conv_format_in;
    stage1_next.is_one         = conv_zfix_in[FracW];
    stage1_next.is_zero        = !conv_zfix_in[FracW] && !stage1_found;
    stage1_next.unorm16_high   = stage1_value[FracW-1-:16];
    stage1_next.unorm24_high   = stage1_value[FracW-1-:24];
    stage1_next.unorm16_adjust = unorm_adjust(stage1_value, 16);
    stage1_next.unorm24_adjust = unorm_adjust(stage1_value, 24);
    stage1_next.lead           = stage1_lead;
    stage1_next.normalized     = stage1_value << (LeadW'(FracW - 1) - stage1_lead);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= conv_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    if (conv_valid_in) begin
      stage1_q <= stage1_next;
    end
  end

  // ===========================================================================
  // Stage 2: unorm adjust, float round to nearest even
  // ===========================================================================

  logic [        MantW-1:0] stage2_mantissa;
  logic [          MantW:0] stage2_rounded;
  logic                     stage2_round_up;
  logic [         ExpW-1:0] stage2_exponent;
  logic [             15:0] stage2_unorm16;
  logic [             23:0] stage2_unorm24;
  logic [             31:0] stage2_float;
  logic [SAMPLE_WORD_W-1:0] stage2_word;
  logic                     stage2_valid_q;
  logic [SAMPLE_WORD_W-1:0] stage2_word_q;

  assign stage2_unorm16 = stage1_q.unorm16_high + {{14{stage1_q.unorm16_adjust[1]}}, stage1_q.unorm16_adjust};
  assign stage2_unorm24 = stage1_q.unorm24_high + {{22{stage1_q.unorm24_adjust[1]}}, stage1_q.unorm24_adjust};

  // Guard is bit 7 and sticky is bits 6:0 of the normalized value
  assign stage2_mantissa = stage1_q.normalized[FracW-1-:MantW];
  assign stage2_round_up = stage1_q.normalized[7] && ((|stage1_q.normalized[6:0]) || stage2_mantissa[0]);
  assign stage2_rounded = {1'b0, stage2_mantissa} + {{MantW{1'b0}}, stage2_round_up};
  assign stage2_exponent = ExpBias + {3'd0, stage1_q.lead} + {7'd0, stage2_rounded[MantW]};

  always_comb begin
    if (stage2_rounded[MantW]) begin
      stage2_float = {1'b0, stage2_exponent, 23'd0};
    end else begin
      stage2_float = {1'b0, stage2_exponent, stage2_rounded[MantW-2:0]};
    end
  end

  always_comb begin
    unique case (stage1_q.format)
      FMT_D16: begin
        stage2_word = stage1_q.is_one ? 32'h0000_FFFF : {16'd0, stage2_unorm16};
      end
      FMT_D24S8: begin
        stage2_word = stage1_q.is_one ? 32'hFFFF_FF00 : {stage2_unorm24, 8'd0};
      end
      default: begin
        if (stage1_q.is_one) begin
          stage2_word = FLOAT_ONE;
        end else if (stage1_q.is_zero) begin
          stage2_word = '0;
        end else begin
          stage2_word = stage2_float;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      stage2_word_q <= stage2_word;
    end
  end

  assign conv_valid_out = stage2_valid_q;
  assign conv_word_out  = stage2_word_q;

endmodule
