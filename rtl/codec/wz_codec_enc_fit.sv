// =============================================================================
// wz_codec_enc_fit.sv : Encoder plane fit, base and lane offsets
// =============================================================================

module wz_codec_enc_fit
  import wz_pkg::*;
  import wz_codec_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rec_valid,
    output logic              rec_ready,
    input  wz_codec_enc_rec_t rec,
    output logic              set_valid,
    input  logic              set_ready,
    output wz_codec_enc_set_t set,
    output logic              fit_idle
);

  localparam int unsigned Stages = 5;
  localparam int unsigned MultW = SLOPE_W + 3;
  localparam int unsigned MultLowW = MultW / 2;
  localparam int unsigned MultHighW = MultW - MultLowW;
  localparam int unsigned HighW = EVAL_W - HALF_W;

  typedef logic [31:0] value_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [MultW-1:0] mult_t;

  // Multiples 3, 5, 6 and 7 need an add, taken in two halves
  typedef struct packed {
    logic [MultLowW-1:0]  low;
    logic                 carry;
    logic [MultHighW-1:0] a_high;
    logic [MultHighW-1:0] b_high;
  } mult_split_t;

  typedef struct packed {
    logic [HALF_W-1:0] low;
    logic              carry;
    logic [HighW-1:0]  a_high;
    logic [HighW-1:0]  b_high;
  } split_t;

  typedef struct packed {
    wz_codec_enc_tile_t   tile;
    logic                 skip;
    logic [STENCIL_W-1:0] stencil;
  } fit_tag_t;

  function automatic mult_split_t multiple_low(input slope_t slope, input int unsigned factor);
    mult_t one;
    mult_t a;
    mult_t b;
    logic carry_in;
    logic [MultLowW:0] low;
    mult_split_t result;
    one = MultW'(slope);
    carry_in = 1'b0;
    case (factor)
      3: {a, b} = {one <<< 1, one};
      5: {a, b} = {one <<< 2, one};
      6: {a, b} = {one <<< 2, one <<< 1};
      default: begin
        // Eight times less one: the negation's +1 is the carry into the low half
        {a, b}   = {one <<< 3, ~one};
        carry_in = 1'b1;
      end
    endcase
    low = (MultLowW + 1)'(a[MultLowW-1:0]) + (MultLowW + 1)'(b[MultLowW-1:0]) + (MultLowW + 1)'(carry_in);
    result.low = low[MultLowW-1:0];
    result.carry = low[MultLowW];
    result.a_high = a[MultW-1:MultLowW];
    result.b_high = b[MultW-1:MultLowW];
    return result;
  endfunction

  function automatic mult_t multiple_high(input mult_split_t part);
    return {part.a_high + part.b_high + MultHighW'(part.carry), part.low};
  endfunction

  // Slope times 0 to 7, from the slope and the four multiples that need an add
  function automatic eval_t multiple(input slope_t slope, input mult_t [3:0] odd, input logic [2:0] factor);
    mult_t one;
    one = MultW'(slope);
    case (factor)
      3'd0: return '0;
      3'd1: return EVAL_W'(one);
      3'd2: return EVAL_W'(one <<< 1);
      3'd3: return EVAL_W'(odd[0]);
      3'd4: return EVAL_W'(one <<< 2);
      3'd5: return EVAL_W'(odd[1]);
      3'd6: return EVAL_W'(odd[2]);
      default: return EVAL_W'(odd[3]);
    endcase
  endfunction

  function automatic split_t split_low(input eval_t a, input eval_t b);
    split_t result;
    logic [HALF_W:0] low;
    low           = (HALF_W + 1)'(a[HALF_W-1:0]) + (HALF_W + 1)'(b[HALF_W-1:0]);
    result.low    = low[HALF_W-1:0];
    result.carry  = low[HALF_W];
    result.a_high = a[EVAL_W-1:HALF_W];
    result.b_high = b[EVAL_W-1:HALF_W];
    return result;
  endfunction

  function automatic eval_t split_high(input split_t part);
    return {part.a_high + part.b_high + HighW'(part.carry), part.low};
  endfunction

  // Plane term of an offset of cx sixteenths in x and cy in y, reduced to two words. The
  // whole-pixel parts (bits 6:4) take a multiple shifted by four, the sample part (bits 3:0)
  // a multiple and the slope times eight.
  function automatic logic [2*EVAL_W-1:0] offset_terms(input slope_t gx, input mult_t [3:0] x_odd, input slope_t gy,
                                                       input mult_t [3:0] y_odd, input logic [6:0] cx,
                                                       input logic [6:0] cy);
    eval_t s0;
    eval_t c0;
    eval_t s1;
    eval_t c1;
    eval_t s2;
    eval_t c2;
    eval_t s3;
    eval_t c3;
    {s0, c0} =
        carry_save(multiple(gx, x_odd, cx[6:4]) <<< 4, multiple(gx, x_odd, cx[2:0]), cx[3] ? EVAL_W'(gx) <<< 3 : '0);
    {s1, c1} =
        carry_save(multiple(gy, y_odd, cy[6:4]) <<< 4, multiple(gy, y_odd, cy[2:0]), cy[3] ? EVAL_W'(gy) <<< 3 : '0);
    {s2, c2} = carry_save(s0, c0, s1);
    {s3, c3} = carry_save(s2, c2, c1);
    return {s3, c3};
  endfunction

  // ===========================================================================
  // Stage control
  // ===========================================================================

  // The whole pipeline holds while its result waits
  logic [Stages:1] valid_q;
  logic            advance;

  assign advance   = !valid_q[Stages] || set_ready;
  assign rec_ready = advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-1:1], rec_valid};
    end
  end

  fit_tag_t [Stages:1] tag_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      tag_q[1].tile    <= rec.tile;
      tag_q[1].skip    <= !rec.tile.compress_en || !rec.uniform;
      tag_q[1].stencil <= rec.stencil;
      for (int unsigned stage = 2; stage <= Stages; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Slopes, multiples, offsets
  // ===========================================================================

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    localparam logic [5:0] RefPixel = point_pixel(wz_codec_plane_e'(plane), 2'd0);
    localparam logic [5:0] XPixel = point_pixel(wz_codec_plane_e'(plane), 2'd1);
    localparam logic [5:0] YPixel = point_pixel(wz_codec_plane_e'(plane), 2'd2);

    value_t                         ref_value;
    slope_t                         x_diff;
    slope_t                         y_diff;
    value_t      [      Stages-1:1] ref_q;
    slope_t      [        Stages:1] gx_q;
    slope_t      [        Stages:1] gy_q;
    mult_split_t [             3:0] x_part_q;
    mult_split_t [             3:0] y_part_q;
    mult_t       [             3:0] x_odd_q;
    mult_t       [             3:0] y_odd_q;
    split_t                         base_split_next;
    split_t                         base_split_q;
    split_t      [SAMPLE_LANES-1:0] lane_split_q;
    eval_t                          base_q;
    eval_t       [SAMPLE_LANES-1:0] lane_off_q;

    // The partner to the right or below is the minuend
    assign ref_value = rec.points[3*plane];
    assign x_diff = (morton_x(
        XPixel
    ) > morton_x(
        RefPixel
    )) ? SLOPE_W'(rec.points[3*plane+1]) - SLOPE_W'(ref_value) : SLOPE_W'(ref_value) - SLOPE_W'(rec.points[3*plane+1]);
    assign y_diff = (morton_y(
        YPixel
    ) > morton_y(
        RefPixel
    )) ? SLOPE_W'(rec.points[3*plane+2]) - SLOPE_W'(ref_value) : SLOPE_W'(ref_value) - SLOPE_W'(rec.points[3*plane+2]);

    always_ff @(posedge clk) begin
      if (advance) begin
        ref_q[1] <= ref_value;
        gx_q[1]  <= (plane == PLANE_WIDE) ? x_diff : x_diff <<< 1;
        gy_q[1]  <= (plane == PLANE_WIDE) ? y_diff : y_diff <<< 1;
        for (int unsigned stage = 2; stage <= Stages; stage++) begin
          gx_q[stage] <= gx_q[stage-1];
          gy_q[stage] <= gy_q[stage-1];
        end
        for (int unsigned stage = 2; stage < Stages; stage++) begin
          ref_q[stage] <= ref_q[stage-1];
        end
      end
    end

    // Stages 2 and 3: the multiples that need an add
    always_ff @(posedge clk) begin
      if (advance) begin
        x_part_q[0] <= multiple_low(gx_q[1], 3);
        x_part_q[1] <= multiple_low(gx_q[1], 5);
        x_part_q[2] <= multiple_low(gx_q[1], 6);
        x_part_q[3] <= multiple_low(gx_q[1], 7);
        y_part_q[0] <= multiple_low(gy_q[1], 3);
        y_part_q[1] <= multiple_low(gy_q[1], 5);
        y_part_q[2] <= multiple_low(gy_q[1], 6);
        y_part_q[3] <= multiple_low(gy_q[1], 7);
        for (int unsigned m = 0; m < 4; m++) begin
          x_odd_q[m] <= multiple_high(x_part_q[m]);
          y_odd_q[m] <= multiple_high(y_part_q[m]);
        end
      end
    end

    // Stage 4: carry-save sums and the low half of each add. The base puts the reference
    // sample at 64 * value + 32 before the floor. The plane term is subtracted as two
    // inverted words, whose +2 rides in bit 1 of the first word.
    always_comb begin
      eval_t ref_save;
      eval_t ref_carry;
      eval_t base_save;
      eval_t base_carry;
      logic [1:0] samples_log2;
      samples_log2 = tag_q[3].tile.samples_log2;
      {ref_save, ref_carry} = offset_terms(
        gx_q[3],
        x_odd_q,
        gy_q[3],
        y_odd_q,
        {
          morton_x(RefPixel), sample_pos_x(samples_log2, 3'd0)
        },
        {
          morton_y(RefPixel), sample_pos_y(samples_log2, 3'd0)
        }
      );
      {base_save, base_carry} = carry_save((EVAL_W'(ref_q[3]) <<< FRAC_W) | EVAL_W'(34), ~ref_save, ~ref_carry);
      base_split_next = split_low(base_save, base_carry);
    end

    for (genvar lane = 0; lane < SAMPLE_LANES; lane++) begin : g_lane
      logic  [3:0] lane_index;
      logic  [5:0] pixel_low;
      logic  [2:0] slot;
      eval_t       save;
      eval_t       carry;

      // Pixel bits below the beat's first pixel, and the sample slot
      assign lane_index = 4'(lane);
      assign pixel_low = is_d16(
          tag_q[3].tile.format
      ) ? 6'(lane_index >> tag_q[3].tile.samples_log2) : 6'(lane_index[2:0] >> tag_q[3].tile.samples_log2);
      assign slot = sample_slot(lane_index[2:0], tag_q[3].tile.samples_log2);
      assign {save, carry} = offset_terms(
          gx_q[3],
          x_odd_q,
          gy_q[3],
          y_odd_q,
          {
            morton_x(pixel_low), sample_pos_x(tag_q[3].tile.samples_log2, slot)
          },
          {
            morton_y(pixel_low), sample_pos_y(tag_q[3].tile.samples_log2, slot)
          }
      );

      always_ff @(posedge clk) begin
        if (advance) begin
          lane_split_q[lane] <= split_low(save, carry);
          lane_off_q[lane]   <= split_high(lane_split_q[lane]);
        end
      end
    end

    // Stage 5: high halves
    always_ff @(posedge clk) begin
      if (advance) begin
        base_split_q <= base_split_next;
        base_q       <= split_high(base_split_q);
      end
    end

    assign set.gx[plane]       = gx_q[Stages];
    assign set.gy[plane]       = gy_q[Stages];
    assign set.base[plane]     = base_q;
    assign set.lane_off[plane] = lane_off_q;
  end

  assign set.tile    = tag_q[Stages].tile;
  assign set.skip    = tag_q[Stages].skip;
  assign set.stencil = tag_q[Stages].stencil;
  assign set_valid   = valid_q[Stages];
  assign fit_idle    = valid_q == '0;

endmodule
