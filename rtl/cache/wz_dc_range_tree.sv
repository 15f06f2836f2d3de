// =============================================================================
// wz_dc_range_tree.sv : Depth minimum and maximum of one line
// =============================================================================

module wz_dc_range_tree
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned PAYLOAD_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                       tree_in_valid,
    input wz_format_e                 tree_in_format,
    input logic       [   LINE_W-1:0] tree_in_line,
    input logic       [PAYLOAD_W-1:0] tree_in_payload,

    output logic                   tree_out_valid,
    output logic [DEPTH_KEY_W-1:0] tree_out_min,
    output logic [DEPTH_KEY_W-1:0] tree_out_max,
    output logic [  PAYLOAD_W-1:0] tree_out_payload
);

  localparam int unsigned Words = LINE_W / SAMPLE_WORD_W;
  localparam int unsigned Quarters = 4;
  localparam int unsigned WordsPerQuarter = Words / Quarters;

  // ===========================================================================
  // Stage 1: sample keys and four partial ranges
  // ===========================================================================

  logic [Words-1:0][DEPTH_KEY_W-1:0] word_min;
  logic [Words-1:0][DEPTH_KEY_W-1:0] word_max;
  logic [Quarters-1:0][DEPTH_KEY_W-1:0] quarter_min;
  logic [Quarters-1:0][DEPTH_KEY_W-1:0] quarter_max;

  always_comb begin
    for (int unsigned w = 0; w < Words; w++) begin
      logic [DEPTH_KEY_W-1:0] low_key;
      logic [DEPTH_KEY_W-1:0] high_key;
      low_key = depth_key(tree_in_format, tree_in_line[w*SAMPLE_WORD_W+:SAMPLE_WORD_W], 1'b0);
      high_key = depth_key(tree_in_format, tree_in_line[w*SAMPLE_WORD_W+:SAMPLE_WORD_W], 1'b1);
      word_min[w] = (high_key < low_key) ? high_key : low_key;
      word_max[w] = (high_key > low_key) ? high_key : low_key;
    end
    for (int unsigned q = 0; q < Quarters; q++) begin
      logic [DEPTH_KEY_W-1:0] min_a;
      logic [DEPTH_KEY_W-1:0] min_b;
      logic [DEPTH_KEY_W-1:0] max_a;
      logic [DEPTH_KEY_W-1:0] max_b;
      min_a = key_min(word_min[q*WordsPerQuarter], word_min[q*WordsPerQuarter+1]);
      min_b = key_min(word_min[q*WordsPerQuarter+2], word_min[q*WordsPerQuarter+3]);
      max_a = key_max(word_max[q*WordsPerQuarter], word_max[q*WordsPerQuarter+1]);
      max_b = key_max(word_max[q*WordsPerQuarter+2], word_max[q*WordsPerQuarter+3]);
      quarter_min[q] = key_min(min_a, min_b);
      quarter_max[q] = key_max(max_a, max_b);
    end
  end

  logic                                  s1_valid_q;
  logic [ Quarters-1:0][DEPTH_KEY_W-1:0] min_s1_q;
  logic [ Quarters-1:0][DEPTH_KEY_W-1:0] max_s1_q;
  logic [PAYLOAD_W-1:0]                  payload_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= tree_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_in_valid) begin
      min_s1_q     <= quarter_min;
      max_s1_q     <= quarter_max;
      payload_s1_q <= tree_in_payload;
    end
  end

  // ===========================================================================
  // Stage 2: line range
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_out_valid <= 1'b0;
    end else begin
      tree_out_valid <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      tree_out_min     <= key_min(key_min(min_s1_q[0], min_s1_q[1]), key_min(min_s1_q[2], min_s1_q[3]));
      tree_out_max     <= key_max(key_max(max_s1_q[0], max_s1_q[1]), key_max(max_s1_q[2], max_s1_q[3]));
      tree_out_payload <= payload_s1_q;
    end
  end

endmodule
