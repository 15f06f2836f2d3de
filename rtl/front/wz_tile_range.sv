// =============================================================================
// wz_tile_range.sv : Conservative tile depth range and HiZ codes
// =============================================================================

module wz_tile_range
  import wz_pkg::*;
#(
    parameter int unsigned SIDE_W = 8
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         range_load_in,
    input  logic signed [ PLANE_A_W-1:0] range_plane_a_in,
    input  logic signed [PLANE_BC_W-1:0] range_plane_b_in,
    input  logic signed [PLANE_BC_W-1:0] range_plane_c_in,
    input  logic                         range_valid_in,
    input  logic        [    ZFIX_W-1:0] range_vertex_min_in,
    input  logic        [    ZFIX_W-1:0] range_vertex_max_in,
    input  wz_format_e                   range_format_in,
    input  logic        [    SIDE_W-1:0] range_side_in,
    output logic                         range_valid_out,
    output logic        [HIZ_CODE_W-1:0] range_lo_out,
    output logic        [HIZ_CODE_W-1:0] range_hi_out,
    output logic        [    SIDE_W-1:0] range_side_out,
    output logic                         range_busy
);

  localparam int unsigned ZW = 44;
  localparam int unsigned CornerShift = 7;
  localparam int unsigned EvalLat = 2;
  localparam int unsigned ConvLat = 2;
  localparam int unsigned RangeLat = EvalLat + ConvLat + 1;

  typedef logic signed [ZW-1:0] zwide_t;

  // ===========================================================================
  // Sideband delay line
  // ===========================================================================

  logic [RangeLat-1:0]             side_valid_q;
  logic [RangeLat-1:0][SIDE_W-1:0] side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[RangeLat-2:0], range_valid_in};
    end
  end

  always_ff @(posedge clk) begin
    if (range_valid_in) begin
      side_q[0] <= range_side_in;
    end
  end

  for (genvar stage = 1; stage < RangeLat; stage++) begin : g_side
    always_ff @(posedge clk) begin
      if (side_valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Corner evaluation
  // ===========================================================================

  // The corners are A, A + 128B, A + 128C and A + 128B + 128C, so the plane minimum
  // takes each step only when it is negative and the maximum only when it is positive.
  // The plane is registered at the port with no add, because an add behind the port's
  // input delay does not fit the cycle, and the three terms are summed in the next stage.
  zwide_t step_b;
  zwide_t step_c;
  zwide_t plane_a_e1;
  zwide_t step_b_e1;
  zwide_t step_c_e1;

  assign step_b = ZW'(range_plane_b_in) <<< CornerShift;
  assign step_c = ZW'(range_plane_c_in) <<< CornerShift;

  always_ff @(posedge clk) begin
    if (range_load_in) begin
      plane_a_e1 <= ZW'(range_plane_a_in);
      step_b_e1  <= step_b;
      step_c_e1  <= step_c;
    end
  end

  // Plane minimum and maximum over the tile
  zwide_t                  plane_min_e2;
  zwide_t                  plane_max_e2;
  logic       [ZFIX_W-1:0] vertex_min_e2;
  logic       [ZFIX_W-1:0] vertex_max_e2;
  wz_format_e              format_e2;

  always_ff @(posedge clk) begin
    if (range_valid_in) begin
      plane_min_e2  <= plane_a_e1 + (step_b_e1[ZW-1] ? step_b_e1 : '0) + (step_c_e1[ZW-1] ? step_c_e1 : '0);
      plane_max_e2  <= plane_a_e1 + (step_b_e1[ZW-1] ? '0 : step_b_e1) + (step_c_e1[ZW-1] ? '0 : step_c_e1);
      vertex_min_e2 <= range_vertex_min_in;
      vertex_max_e2 <= range_vertex_max_in;
      format_e2     <= range_format_in;
    end
  end

  // ===========================================================================
  // Clamp to [0, 1] and intersect with the vertex range
  // ===========================================================================

  function automatic logic [ZFIX_W-1:0] clamp_zfix(input zwide_t value);
    if (value[ZW-1]) begin
      return '0;
    end else if (value[ZW-2:ZFIX_W-1] != '0) begin
      return ZFIX_ONE;
    end else begin
      return value[ZFIX_W-1:0];
    end
  endfunction

  // The clamp is a select on the sum's top bits, so it shares a stage with the compare
  logic       [ZFIX_W-1:0] plane_min_clamped;
  logic       [ZFIX_W-1:0] plane_max_clamped;
  logic       [ZFIX_W-1:0] zfix_lo_e3;
  logic       [ZFIX_W-1:0] zfix_hi_e3;
  wz_format_e              format_e3;

  assign plane_min_clamped = clamp_zfix(plane_min_e2);
  assign plane_max_clamped = clamp_zfix(plane_max_e2);

  always_ff @(posedge clk) begin
    if (side_valid_q[0]) begin
      zfix_lo_e3 <= (plane_min_clamped < vertex_min_e2) ? vertex_min_e2 : plane_min_clamped;
      zfix_hi_e3 <= (plane_max_clamped < vertex_max_e2) ? plane_max_clamped : vertex_max_e2;
      format_e3  <= format_e2;
    end
  end

  // ===========================================================================
  // Surface format conversion
  // ===========================================================================

  logic conv_due;
  /* verilator lint_off UNUSED */  // observed by the checker only
  logic conv_lo_valid;
  logic conv_hi_valid;
  /* verilator lint_on UNUSED */

  assign conv_due = side_valid_q[EvalLat+ConvLat-1];
  logic [SAMPLE_WORD_W-1:0] conv_lo_word;
  logic [SAMPLE_WORD_W-1:0] conv_hi_word;

  wz_depth_convert u_convert_lo (
      .clk           (clk),
      .rst_n         (rst_n),
      .conv_valid_in (side_valid_q[EvalLat-1]),
      .conv_zfix_in  (zfix_lo_e3),
      .conv_format_in(format_e3),
      .conv_valid_out(conv_lo_valid),
      .conv_word_out (conv_lo_word)
  );

  wz_depth_convert u_convert_hi (
      .clk           (clk),
      .rst_n         (rst_n),
      .conv_valid_in (side_valid_q[EvalLat-1]),
      .conv_zfix_in  (zfix_hi_e3),
      .conv_format_in(format_e3),
      .conv_valid_out(conv_hi_valid),
      .conv_word_out (conv_hi_word)
  );

  // Format travels beside the converters
  wz_format_e [ConvLat-1:0] conv_format_q;

  always_ff @(posedge clk) begin
    if (side_valid_q[EvalLat-1]) begin
      conv_format_q[0] <= format_e3;
    end
  end

  for (genvar stage = 1; stage < ConvLat; stage++) begin : g_conv_format
    always_ff @(posedge clk) begin
      if (side_valid_q[EvalLat+stage-1]) begin
        conv_format_q[stage] <= conv_format_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // HiZ codes, floor for the minimum and ceiling for the maximum
  // ===========================================================================

  logic [DEPTH_KEY_W-1:0] lo_key;
  logic [DEPTH_KEY_W-1:0] hi_key;

  assign lo_key = depth_key(conv_format_q[ConvLat-1], conv_lo_word, 1'b0);
  assign hi_key = depth_key(conv_format_q[ConvLat-1], conv_hi_word, 1'b0);

  always_ff @(posedge clk) begin
    if (conv_due) begin
      range_lo_out <= hiz_floor_code(lo_key);
      range_hi_out <= hiz_ceil_code(hi_key);
    end
  end

  assign range_valid_out = side_valid_q[RangeLat-1];
  assign range_side_out  = side_q[RangeLat-1];
  assign range_busy      = |side_valid_q;

endmodule
