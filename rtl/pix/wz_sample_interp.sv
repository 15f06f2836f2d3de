// =============================================================================
// wz_sample_interp.sv : Sample depth interpolation, 32 samples per clock
// =============================================================================

module wz_sample_interp
  import wz_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    early_interp_valid,
    input  logic     [LANES-1:0]                                    early_interp_lane_valid,
    input  wz_quad_t [LANES-1:0]                                    early_interp_quad,
    output logic                                                    interp_early_valid,
    output logic     [LANES-1:0]                                    interp_early_lane_valid,
    output logic     [LANES-1:0][QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] interp_early_depth
);

  /* verilator lint_off UNUSEDPARAM */  // published for the early test pipeline
  localparam int unsigned INTERP_LAT = 5;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned EvalLat = 3;
  localparam int unsigned ConvLat = 2;
  localparam int unsigned Converters = SAMPLES_PER_CLK;
  localparam int unsigned HalfConverters = Converters / 2;
  localparam int unsigned LaneSamples = 4;

  if (MSAA_MAX > MAX_SAMPLES) begin : g_bad_msaa
    $error("wz_sample_interp: MSAA_MAX above the supported sample count");
  end

  typedef struct packed {
    logic [LANES-1:0]       lane_valid;
    logic [1:0]             samples_log2;
    wz_format_e [LANES-1:0] format;
  } side_t;

  // ===========================================================================
  // Plane evaluation, one instance per lane
  // ===========================================================================

  logic [LANES-1:0]                             eval_valid_out;
  logic [LANES-1:0][QUAD_COV_W-1:0][ZFIX_W-1:0] eval_zfix;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_eval
    wz_plane_eval u_plane_eval (
        .clk              (clk),
        .rst_n            (rst_n),
        .eval_valid_in    (early_interp_valid && early_interp_lane_valid[lane]),
        .eval_plane_a     (early_interp_quad[lane].plane_a),
        .eval_plane_b     (early_interp_quad[lane].plane_b),
        .eval_plane_c     (early_interp_quad[lane].plane_c),
        .eval_quad_idx    (early_interp_quad[lane].quad_idx),
        .eval_samples_log2(early_interp_quad[lane].samples_log2),
        .eval_valid_out   (eval_valid_out[lane]),
        .eval_zfix_out    (eval_zfix[lane])
    );
  end

  // ===========================================================================
  // Sideband alongside the evaluation and the conversion
  // ===========================================================================

  side_t                     side_in;
  side_t [EvalLat+ConvLat:1] side_q;
  logic  [EvalLat+ConvLat:1] side_valid_q;

  always_comb begin
    side_in              = '0;
    side_in.lane_valid   = early_interp_lane_valid;
    side_in.samples_log2 = early_interp_quad[0].samples_log2;
    for (int lane = 0; lane < LANES; lane++) begin
      side_in.format[lane] = early_interp_quad[lane].format;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[EvalLat+ConvLat-1:1], early_interp_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (early_interp_valid) begin
      side_q[1] <= side_in;
    end
    for (int stage = 2; stage <= EvalLat + ConvLat; stage++) begin
      if (side_valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Conversion, 32 converters shared by the lanes
  // ===========================================================================

  // At 8x lane 0 fills every converter, else each lane takes half
  logic                                           pack_eight;
  logic       [Converters-1:0][       ZFIX_W-1:0] conv_zfix;
  wz_format_e [Converters-1:0]                    conv_format;
  logic       [Converters-1:0]                    conv_valid_out;
  logic       [Converters-1:0][SAMPLE_WORD_W-1:0] conv_word;

  assign pack_eight = (side_q[EvalLat].samples_log2 == 2'd3);

  always_comb begin
    for (int slot = 0; slot < Converters; slot++) begin
      if (pack_eight) begin
        conv_zfix[slot]   = eval_zfix[0][slot];
        conv_format[slot] = side_q[EvalLat].format[0];
      end else begin
        conv_zfix[slot] = eval_zfix[slot/HalfConverters][(slot%HalfConverters)/LaneSamples*MAX_SAMPLES
                                                          + slot%LaneSamples];
        conv_format[slot] = side_q[EvalLat].format[slot/HalfConverters];
      end
    end
  end

  for (genvar slot = 0; slot < Converters; slot++) begin : g_conv
    wz_depth_convert u_depth_convert (
        .clk           (clk),
        .rst_n         (rst_n),
        .conv_valid_in (side_valid_q[EvalLat]),
        .conv_zfix_in  (conv_zfix[slot]),
        .conv_format_in(conv_format[slot]),
        .conv_valid_out(conv_valid_out[slot]),
        .conv_word_out (conv_word[slot])
    );
  end

  // ===========================================================================
  // Unpack to [pixel*8 + sample] per lane
  // ===========================================================================

  side_t side_out;
  logic  unpack_eight;

  assign side_out     = side_q[EvalLat+ConvLat];
  assign unpack_eight = (side_out.samples_log2 == 2'd3);

  always_comb begin
    interp_early_depth = '0;
    for (int pixel = 0; pixel < QUAD_PIXELS; pixel++) begin
      for (int sample = 0; sample < MAX_SAMPLES; sample ++) begin
        if (unpack_eight) begin
          interp_early_depth[0][pixel*MAX_SAMPLES+sample] = conv_word[pixel*MAX_SAMPLES+sample];
        end else if (sample < LaneSamples) begin
          for (int lane = 0; lane < LANES; lane++) begin
            interp_early_depth[lane][pixel*MAX_SAMPLES+sample] =
                conv_word[lane*HalfConverters+pixel*LaneSamples+sample];
          end
        end
      end
    end
  end

  assign interp_early_valid      = side_valid_q[EvalLat+ConvLat];
  assign interp_early_lane_valid = side_valid_q[EvalLat+ConvLat] ? side_out.lane_valid : '0;

  // Evaluation and conversion valids are implied by the sideband
  logic unused_valids;
  assign unused_valids = ^{eval_valid_out, conv_valid_out, side_out.format};

endmodule
