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

  typedef logic signed [SumW-1:0] sum_t;

  // Standard positions, [samples_log2][sample], in 1/16 pixel
  localparam logic [3:0][MAX_SAMPLES-1:0][OffsetW-1:0] SampleX = '{
      '{4'd15, 4'd11, 4'd1, 4'd3, 4'd5, 4'd13, 4'd7, 4'd9},
      '{4'd0, 4'd0, 4'd0, 4'd0, 4'd10, 4'd2, 4'd14, 4'd6},
      '{4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd4, 4'd12},
      '{4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd8}
  };
  localparam logic [3:0][MAX_SAMPLES-1:0][OffsetW-1:0] SampleY = '{
      '{4'd1, 4'd15, 4'd7, 4'd13, 4'd3, 4'd9, 4'd11, 4'd5},
      '{4'd0, 4'd0, 4'd0, 4'd0, 4'd14, 4'd10, 4'd6, 4'd2},
      '{4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd4, 4'd12},
      '{4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd0, 4'd8}
  };

  // Product of a plane slope and a small unsigned position, as a sum of shifted slopes
  function automatic sum_t scaled(input logic signed [PLANE_BC_W-1:0] slope, input logic [6:0] position);
    sum_t total;
    total = '0;
    for (int bit_idx = 0; bit_idx < 7; bit_idx++) begin
      if (position[bit_idx]) begin
        total = total + (sum_t'(slope) <<< bit_idx);
      end
    end
    return total;
  endfunction

  // ===========================================================================
  // Stage 1: pixel column and row terms, sample offset terms
  // ===========================================================================

  logic [1:0] quad_x;
  logic [1:0] quad_y;

  assign quad_x = {eval_quad_idx[2], eval_quad_idx[0]};
  assign quad_y = {eval_quad_idx[3], eval_quad_idx[1]};

  logic                   stage1_valid_q;
  sum_t                   stage1_a_q;
  sum_t [            1:0] stage1_column_q;
  sum_t [            1:0] stage1_row_q;
  sum_t [MAX_SAMPLES-1:0] stage1_sample_x_q;
  sum_t [MAX_SAMPLES-1:0] stage1_sample_y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= eval_valid_in;
    end
  end

  always_ff @(posedge clk) begin
    if (eval_valid_in) begin
      stage1_a_q <= sum_t'(eval_plane_a);
      for (int column = 0; column < 2; column++) begin
        stage1_column_q[column] <= scaled(eval_plane_b, {quad_x, column[0], 4'd0});
        stage1_row_q[column]    <= scaled(eval_plane_c, {quad_y, column[0], 4'd0});
      end
      for (int sample = 0; sample < MAX_SAMPLES; sample ++) begin
        stage1_sample_x_q[sample] <= scaled(eval_plane_b, {3'd0, SampleX[eval_samples_log2][sample]});
        stage1_sample_y_q[sample] <= scaled(eval_plane_c, {3'd0, SampleY[eval_samples_log2][sample]});
      end
    end
  end

  // ===========================================================================
  // Stage 2: pixel base values and sample offsets
  // ===========================================================================

  logic                   stage2_valid_q;
  sum_t [QUAD_PIXELS-1:0] stage2_pixel_q;
  sum_t [MAX_SAMPLES-1:0] stage2_sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid_q) begin
      for (int pixel = 0; pixel < QUAD_PIXELS; pixel++) begin
        stage2_pixel_q[pixel] <= stage1_a_q + stage1_column_q[pixel%2] + stage1_row_q[pixel/2];
      end
      for (int sample = 0; sample < MAX_SAMPLES; sample ++) begin
        stage2_sample_q[sample] <= stage1_sample_x_q[sample] + stage1_sample_y_q[sample];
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
        value = stage2_pixel_q[pixel] + stage2_sample_q[sample];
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
