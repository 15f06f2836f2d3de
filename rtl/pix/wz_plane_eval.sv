// =============================================================================
// wz_plane_eval.sv : Exact plane evaluation at standard sample positions
// =============================================================================

module wz_plane_eval
  import wz_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     eval_valid_in,
    input  logic signed [ PLANE_A_W-1:0]             eval_plane_a,
    input  logic signed [PLANE_BC_W-1:0]             eval_plane_b,
    input  logic signed [PLANE_BC_W-1:0]             eval_plane_c,
    input  logic        [QUAD_IDX_W-1:0]             eval_quad_idx,
    input  logic        [           1:0]             eval_samples_log2,
    output logic                                     eval_valid_out,
    output logic        [QUAD_COV_W-1:0][ZFIX_W-1:0] eval_zfix_out
);

  /* verilator lint_off UNUSEDPARAM */  // published for the units that pipeline around it
  localparam int unsigned PLANE_EVAL_LAT = 3;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned SumW = 44;
  localparam int unsigned OffsetW = 4;
  localparam int unsigned SampleW = PLANE_BC_W + 6;

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [SampleW-1:0] sample_sum_t;

  // Slope times a two-bit position field at a given weight, one add
  function automatic sample_sum_t pair(input logic signed [PLANE_BC_W-1:0] slope, input logic [1:0] field,
                                       input int unsigned shift);
    sample_sum_t low;
    sample_sum_t high;
    low  = field[0] ? (sample_sum_t'(slope) <<< shift) : '0;
    high = field[1] ? (sample_sum_t'(slope) <<< (shift + 1)) : '0;
    return low + high;
  endfunction

  // The 15 terms of a sample value are summed in three stages of one 44-bit
  // carry-propagate add each.

  // ===========================================================================
  // Stage 1: pairs of shifted slopes
  // ===========================================================================

  logic [1:0] quad_x;
  logic [1:0] quad_y;

  assign quad_x = {eval_quad_idx[2], eval_quad_idx[0]};
  assign quad_y = {eval_quad_idx[3], eval_quad_idx[1]};

  logic [MAX_SAMPLES-1:0][OffsetW-1:0] position_x;
  logic [MAX_SAMPLES-1:0][OffsetW-1:0] position_y;

  // Positions past the sample count are zero
  always_comb begin
    for (int sample = 0; sample < MAX_SAMPLES; sample ++) begin
      position_x[sample] = '0;
      position_y[sample] = '0;
      if (sample < (1 << eval_samples_log2)) begin
        position_x[sample] = sample_pos_x(eval_samples_log2, 3'(sample));
        position_y[sample] = sample_pos_y(eval_samples_log2, 3'(sample));
      end
    end
  end

  logic                               stage1_valid_q;
  sum_t                               stage1_a_column_q;
  sum_t                               stage1_column_row_q;
  sum_t                               stage1_row_q;
  sum_t        [QUAD_PIXELS-1:1]      stage1_pixel_offset_q;
  sample_sum_t [MAX_SAMPLES-1:0][1:0] stage1_sample_x_q;
  sample_sum_t [MAX_SAMPLES-1:0][1:0] stage1_sample_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= eval_valid_in;
    end
  end

  // Pixel base A + 16*B*x + 16*C*y, x and y the pixel's column and row in the tile
  always_ff @(posedge clk) begin
    if (eval_valid_in) begin
      stage1_a_column_q <= sum_t'(eval_plane_a) + (quad_x[0] ? (sum_t'(eval_plane_b) <<< 5) : '0);
      stage1_column_row_q <= (quad_x[1] ? (sum_t'(eval_plane_b) <<< 6) : '0)
                           + (quad_y[0] ? (sum_t'(eval_plane_c) <<< 5) : '0);
      stage1_row_q <= quad_y[1] ? (sum_t'(eval_plane_c) <<< 6) : '0;
      stage1_pixel_offset_q[1] <= sum_t'(eval_plane_b) <<< 4;
      stage1_pixel_offset_q[2] <= sum_t'(eval_plane_c) <<< 4;
      stage1_pixel_offset_q[3] <= (sum_t'(eval_plane_b) <<< 4) + (sum_t'(eval_plane_c) <<< 4);
      for (int sample = 0; sample < MAX_SAMPLES; sample ++) begin
        for (int half = 0; half < 2; half++) begin
          stage1_sample_x_q[sample][half] <= pair(eval_plane_b, position_x[sample][2*half+:2], 2 * half);
          stage1_sample_y_q[sample][half] <= pair(eval_plane_c, position_y[sample][2*half+:2], 2 * half);
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: pixel base values and sample offsets
  // ===========================================================================

  // Each value is the sum of four terms, reduced by two carry-save layers ahead of
  // one carry-propagate add, so the stage still holds a single add.
  function automatic sum_t sum4(input sum_t first, input sum_t second, input sum_t third, input sum_t fourth);
    sum_t partial;
    sum_t carry;
    sum_t total;
    sum_t total_carry;
    partial     = first ^ second ^ third;
    carry       = ((first & second) | (first & third) | (second & third)) <<< 1;
    total       = partial ^ carry ^ fourth;
    total_carry = ((partial & carry) | (partial & fourth) | (carry & fourth)) <<< 1;
    return total + total_carry;
  endfunction

  function automatic sample_sum_t sample_sum4(input sample_sum_t first, input sample_sum_t second,
                                              input sample_sum_t third, input sample_sum_t fourth);
    sample_sum_t partial;
    sample_sum_t carry;
    sample_sum_t total;
    sample_sum_t total_carry;
    partial     = first ^ second ^ third;
    carry       = ((first & second) | (first & third) | (second & third)) <<< 1;
    total       = partial ^ carry ^ fourth;
    total_carry = ((partial & carry) | (partial & fourth) | (carry & fourth)) <<< 1;
    return total + total_carry;
  endfunction

  logic                          stage2_valid_q;
  sum_t        [QUAD_PIXELS-1:0] stage2_pixel_q;
  sample_sum_t [MAX_SAMPLES-1:0] stage2_sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      stage2_pixel_q[0] <= sum4(stage1_a_column_q, stage1_column_row_q, stage1_row_q, '0);
      for (int pixel = 1; pixel < QUAD_PIXELS; pixel++) begin
        stage2_pixel_q[pixel] <=
            sum4(stage1_a_column_q, stage1_column_row_q, stage1_row_q, stage1_pixel_offset_q[pixel]);
      end
      for (int sample = 0; sample < MAX_SAMPLES; sample ++) begin
        stage2_sample_q[sample] <= sample_sum4(
            stage1_sample_x_q[sample][0],
            stage1_sample_x_q[sample][1],
            stage1_sample_y_q[sample][0],
            stage1_sample_y_q[sample][1]
        );
      end
    end
  end

  // ===========================================================================
  // Stage 3: sample values, clamped to [0, 1]
  // ===========================================================================

  logic                              stage3_valid_q;
  logic [QUAD_COV_W-1:0][ZFIX_W-1:0] stage3_zfix_q;
  logic [QUAD_COV_W-1:0][ZFIX_W-1:0] stage3_zfix_next;

  always_comb begin
    for (int pixel = 0; pixel < QUAD_PIXELS; pixel++) begin
      for (int sample = 0; sample < MAX_SAMPLES; sample ++) begin
        sum_t value;
        value = stage2_pixel_q[pixel] + sum_t'(stage2_sample_q[sample]);
        if (value[SumW-1]) begin
          stage3_zfix_next[pixel*MAX_SAMPLES+sample] = '0;
        end else if ((|value[SumW-2:ZFIX_W-1]) && (|value[ZFIX_W-2:0] || |value[SumW-2:ZFIX_W])) begin
          stage3_zfix_next[pixel*MAX_SAMPLES+sample] = ZFIX_ONE;
        end else begin
          stage3_zfix_next[pixel*MAX_SAMPLES+sample] = value[ZFIX_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid_q <= 1'b0;
    end else begin
      stage3_valid_q <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage2_valid_q) begin
      stage3_zfix_q <= stage3_zfix_next;
    end
  end

  assign eval_valid_out = stage3_valid_q;
  assign eval_zfix_out  = stage3_zfix_q;

endmodule
