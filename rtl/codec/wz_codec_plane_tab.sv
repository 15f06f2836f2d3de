// =============================================================================
// wz_codec_plane_tab.sv : Plane slope tables for sample evaluation
// =============================================================================

module wz_codec_plane_tab
  import wz_pkg::*;
  import wz_codec_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      tab_load,
    input  logic        [        1:0] tab_samples_log2,
    input  logic signed [SLOPE_W-1:0] tab_gx,
    input  logic signed [SLOPE_W-1:0] tab_gy,
    output table_t                    tab_x,
    output table_t                    tab_y,
    output table_t                    tab_s,
    output logic                      tab_done
);

  localparam int unsigned MultW = SLOPE_W + 3;
  localparam int unsigned MultLowW = MultW / 2;
  localparam int unsigned MultHighW = MultW - MultLowW;
  localparam int unsigned Stages = 6;

  typedef logic signed [MultW-1:0] mult_t;

  // Two addends of one split add, the low half summed in the first stage
  typedef struct packed {
    logic [HALF_W-1:0]        low;
    logic                     carry;
    logic [EVAL_W-HALF_W-1:0] a_high;
    logic [EVAL_W-HALF_W-1:0] b_high;
  } split_t;

  typedef struct packed {
    logic [MultLowW-1:0]  low;
    logic                 carry;
    logic [MultHighW-1:0] a_high;
    logic [MultHighW-1:0] b_high;
  } mult_split_t;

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
    return {part.a_high + part.b_high + (EVAL_W - HALF_W)'(part.carry), part.low};
  endfunction

  logic        [            1:0] samples_log2_q;
  logic signed [    SLOPE_W-1:0] gx_q;
  logic signed [    SLOPE_W-1:0] gy_q;
  mult_split_t [TAB_ENTRIES-1:0] gx_part_q;
  mult_split_t [TAB_ENTRIES-1:0] gy_part_q;
  mult_t       [TAB_ENTRIES-1:0] gx_mult_q;
  mult_t       [TAB_ENTRIES-1:0] gy_mult_q;
  split_t      [TAB_ENTRIES-1:0] sx_split_q;
  split_t      [TAB_ENTRIES-1:0] sy_split_q;
  eval_t       [TAB_ENTRIES-1:0] sx_part_q;
  eval_t       [TAB_ENTRIES-1:0] sy_part_q;
  split_t      [TAB_ENTRIES-1:0] s_split_q;
  logic        [       Stages:0] stage_q;

  // ===========================================================================
  // Stage control
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (tab_load || !stage_q[Stages]) begin
      stage_q <= {stage_q[Stages-1:0], tab_load};
    end
  end

  assign tab_done = stage_q[Stages];

  // ===========================================================================
  // Slopes
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (tab_load) begin
      samples_log2_q <= tab_samples_log2;
      gx_q           <= tab_gx;
      gy_q           <= tab_gy;
    end
  end

  // ===========================================================================
  // Multiples 0 to 7, one add each in two halves
  // ===========================================================================

  // Multiple m as two shifted addends
  function automatic mult_split_t multiple_low(input logic signed [SLOPE_W-1:0] slope,
                                               input int unsigned factor);
    mult_t one;
    mult_t a;
    mult_t b;
    logic carry_in;
    mult_split_t result;
    logic [MultLowW:0] low;
    one = MultW'(slope);
    carry_in = 1'b0;
    case (factor)
      0: {a, b} = {mult_t'(0), mult_t'(0)};
      1: {a, b} = {one, mult_t'(0)};
      2: {a, b} = {one <<< 1, mult_t'(0)};
      3: {a, b} = {one <<< 1, one};
      4: {a, b} = {one <<< 2, mult_t'(0)};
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

  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      for (int unsigned m = 0; m < TAB_ENTRIES; m++) begin
        gx_part_q[m] <= multiple_low(gx_q, m);
        gy_part_q[m] <= multiple_low(gy_q, m);
      end
    end
    if (stage_q[1]) begin
      for (int unsigned m = 0; m < TAB_ENTRIES; m++) begin
        gx_mult_q[m] <= multiple_high(gx_part_q[m]);
        gy_mult_q[m] <= multiple_high(gy_part_q[m]);
      end
    end
  end

  // ===========================================================================
  // Sample offsets, split into high bit and low three bits
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (stage_q[2]) begin
      for (int unsigned s = 0; s < TAB_ENTRIES; s++) begin
        logic [3:0] sx;
        logic [3:0] sy;
        sx = sample_pos_x(samples_log2_q, 3'(s));
        sy = sample_pos_y(samples_log2_q, 3'(s));
        sx_split_q[s] <= split_low(EVAL_W'(gx_mult_q[sx[2:0]]), sx[3] ? (EVAL_W'(gx_q) <<< 3) : '0);
        sy_split_q[s] <= split_low(EVAL_W'(gy_mult_q[sy[2:0]]), sy[3] ? (EVAL_W'(gy_q) <<< 3) : '0);
      end
      for (int unsigned m = 0; m < TAB_ENTRIES; m++) begin
        tab_x[m] <= EVAL_W'(gx_mult_q[m]) <<< 4;
        tab_y[m] <= EVAL_W'(gy_mult_q[m]) <<< 4;
      end
    end
    if (stage_q[3]) begin
      for (int unsigned s = 0; s < TAB_ENTRIES; s++) begin
        sx_part_q[s] <= split_high(sx_split_q[s]);
        sy_part_q[s] <= split_high(sy_split_q[s]);
      end
    end
  end

  // ===========================================================================
  // Sample term
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (stage_q[4]) begin
      for (int unsigned s = 0; s < TAB_ENTRIES; s++) begin
        s_split_q[s] <= split_low(sx_part_q[s], sy_part_q[s]);
      end
    end
    if (stage_q[5]) begin
      for (int unsigned s = 0; s < TAB_ENTRIES; s++) begin
        tab_s[s] <= split_high(s_split_q[s]);
      end
    end
  end

endmodule
