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

  typedef logic signed [MultW-1:0] mult_t;

  logic        [            1:0] samples_log2_q;
  logic signed [    SLOPE_W-1:0] gx_q;
  logic signed [    SLOPE_W-1:0] gy_q;
  mult_t       [TAB_ENTRIES-1:0] gx_mult_q;
  mult_t       [TAB_ENTRIES-1:0] gy_mult_q;
  eval_t       [TAB_ENTRIES-1:0] sx_part_q;
  eval_t       [TAB_ENTRIES-1:0] sy_part_q;
  logic        [            3:0] stage_q;

  // ===========================================================================
  // Stage control
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (tab_load || !stage_q[3]) begin
      stage_q <= {stage_q[2:0], tab_load};
    end
  end

  assign tab_done = stage_q[3];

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
  // Multiples 0 to 7, one add each
  // ===========================================================================

  function automatic mult_t multiple(input logic signed [SLOPE_W-1:0] slope,
                                     input int unsigned factor);
    mult_t one;
    one = MultW'(slope);
    case (factor)
      0: return '0;
      1: return one;
      2: return one <<< 1;
      3: return (one <<< 1) + one;
      4: return one <<< 2;
      5: return (one <<< 2) + one;
      6: return (one <<< 2) + (one <<< 1);
      default: return (one <<< 3) - one;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      for (int unsigned m = 0; m < TAB_ENTRIES; m++) begin
        gx_mult_q[m] <= multiple(gx_q, m);
        gy_mult_q[m] <= multiple(gy_q, m);
      end
    end
  end

  // ===========================================================================
  // Sample offsets, split into high bit and low three bits
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (stage_q[1]) begin
      for (int unsigned s = 0; s < TAB_ENTRIES; s++) begin
        logic [3:0] sx;
        logic [3:0] sy;
        sx = sample_x(samples_log2_q, 3'(s));
        sy = sample_y(samples_log2_q, 3'(s));
        sx_part_q[s] <= EVAL_W'(gx_mult_q[sx[2:0]]) + (sx[3] ? (EVAL_W'(gx_q) <<< 3) : '0);
        sy_part_q[s] <= EVAL_W'(gy_mult_q[sy[2:0]]) + (sy[3] ? (EVAL_W'(gy_q) <<< 3) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[1]) begin
      for (int unsigned m = 0; m < TAB_ENTRIES; m++) begin
        tab_x[m] <= EVAL_W'(gx_mult_q[m]) <<< 4;
        tab_y[m] <= EVAL_W'(gy_mult_q[m]) <<< 4;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_q[2]) begin
      for (int unsigned s = 0; s < TAB_ENTRIES; s++) begin
        tab_s[s] <= sx_part_q[s] + sy_part_q[s];
      end
    end
  end

endmodule
