// =============================================================================
// wz_late_test.sv : Late depth, stencil and bounds test at retirement
// =============================================================================

module wz_late_test
  import wz_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input logic                             clk,
    input logic                             rst_n,
    input wz_draw_state_t [DRAW_STATES-1:0] front_all_draw_state,
    input wz_surface_t    [   SURFACES-1:0] front_all_surface,

    // Requests and results, in ring order
    input  logic            [LANES-1:0] order_late_req_valid,
    output logic                        late_order_req_ready,
    input  wz_late_req_t    [LANES-1:0] order_late_req,
    output logic            [LANES-1:0] late_order_result_valid,
    output wz_late_result_t [LANES-1:0] late_order_result,
    output logic            [LANES-1:0] late_order_hz_dec_valid,
    output wz_hazard_req_t  [LANES-1:0] late_order_hz_dec,

    // Depth cache lines
    output logic            [LANES-1:0]                    late_cache_rd_valid,
    output wz_line_rd_req_t [LANES-1:0]                    late_cache_rd_req,
    input  logic            [LANES-1:0]                    cache_late_rd_ready,
    input  logic            [LANES-1:0]                    cache_late_rd_rsp_valid,
    input  wz_line_rd_rsp_t [LANES-1:0]                    cache_late_rd_rsp,
    output logic            [LANES-1:0]                    late_cache_wr_valid,
    output wz_line_wr_req_t [LANES-1:0]                    late_cache_wr_req,
    input  logic            [LANES-1:0]                    cache_late_wr_ready,
    output logic            [LANES-1:0]                    late_cache_unpin_valid,
    output logic            [LANES-1:0][CACHE_ENTRY_W-1:0] late_cache_unpin_entry,

    // Counters
    output logic [7:0] late_ctrl_clamped,
    output logic [7:0] late_ctrl_nan,
    output logic       late_ctrl_idle
);

  localparam int unsigned TestLat = 5;
  localparam int unsigned EvalLat = 3;
  localparam int unsigned ShaderLat = 4;
  localparam int unsigned FreeW = 4;

  localparam logic [1:0] UnpinNever = 2'd0;
  localparam logic [1:0] UnpinAlways = 2'd1;

  if (MSAA_MAX > MAX_SAMPLES) begin : g_bad_msaa
    $error("wz_late_test: MSAA_MAX above the supported sample count");
  end

  typedef logic [QUAD_PIXELS-1:0][FLOAT_W-1:0] pixel_depth_t;

  /* verilator lint_off UNUSEDSIGNAL */  // request, draw-state and surface records are read in part
  // ===========================================================================
  // Requests as quads
  // ===========================================================================

  wz_quad_t [LANES-1:0]      in_quad;
  logic     [LANES-1:0]      in_lines;
  logic     [LANES-1:0]      in_lock;
  logic     [LANES-1:0]      in_update;
  logic     [LANES-1:0][1:0] in_unpin;

  function automatic logic tile_needed(input wz_draw_state_t state);
    return state.depth_test_en || state.stencil_en || state.bounds_en;
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wz_early_result_t                  early;
      wz_draw_state_t                    state;
      wz_surface_t                       surface;
      wz_stencil_face_t                  face;
      logic             [QUAD_COV_W-1:0] kept;
      early   = order_late_req[lane].quad;
      state   = front_all_draw_state[early.draw_idx];
      surface = front_all_surface[early.surface];
      face    = early.back_facing ? state.back : state.front;
      for (int pixel = 0; pixel < QUAD_PIXELS; pixel++) begin
        kept[pixel*MAX_SAMPLES+:MAX_SAMPLES] = {MAX_SAMPLES{!order_late_req[lane].discard[pixel]}};
      end
      in_quad[lane] = '0;
      in_quad[lane].tag = early.tag;
      in_quad[lane].cache_entry = early.cache_entry;
      in_quad[lane].tile_x = early.tile_x;
      in_quad[lane].tile_y = early.tile_y;
      in_quad[lane].quad_idx = early.quad_idx;
      in_quad[lane].surface = early.surface;
      in_quad[lane].draw_idx = early.draw_idx;
      in_quad[lane].format = surface.format;
      in_quad[lane].samples_log2 = surface.samples_log2;
      in_quad[lane].test_mode = early.test_mode;
      in_quad[lane].back_facing = early.back_facing;
      in_quad[lane].needs_tile = tile_needed(state);
      in_quad[lane].poisoned = early.poisoned;
      in_quad[lane].slot = early.slot;
      in_quad[lane].coverage = early.coverage & kept;
      in_quad[lane].plane_a = early.plane_a;
      in_quad[lane].plane_b = early.plane_b;
      in_quad[lane].plane_c = early.plane_c;
      // aborted requests read and write no line
      in_lines[lane] = tile_needed(state) && !early.poisoned && !order_late_req[lane].aborted;
      in_lock[lane]              = !order_late_req[lane].aborted
                                && ((state.depth_test_en && state.depth_write_en)
                                    || (state.stencil_en && surface.format != FMT_D16 && face.write_mask != '0));
      in_unpin[lane] = (tile_needed(state) && early.pinned) ? UnpinAlways : UnpinNever;
      in_update[lane] = !order_late_req[lane].aborted;
    end
  end

  // Shader depth waits beside the quad while its lines are read
  logic                                      in_valid;
  logic                                      in_ready;
  logic                                      in_accept;
  pixel_depth_t [LANES-1:0]                  held_depth_q;
  logic         [LANES-1:0][QUAD_PIXELS-1:0] held_counted_q;
  pixel_depth_t [LANES-1:0]                  in_depth;
  logic         [LANES-1:0][QUAD_PIXELS-1:0] in_counted;

  assign in_valid             = |order_late_req_valid;
  assign in_accept            = in_valid && in_ready;
  assign late_order_req_ready = in_ready;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_depth[lane] = order_late_req[lane].shader_depth;
      for (int pixel = 0; pixel < QUAD_PIXELS; pixel++) begin
        in_counted[lane][pixel] = order_late_req_valid[lane]
                               && (order_late_req[lane].quad.coverage[pixel*MAX_SAMPLES+:MAX_SAMPLES] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_accept) begin
      held_depth_q   <= in_depth;
      held_counted_q <= in_counted;
    end
  end

  // ===========================================================================
  // Test pipeline
  // ===========================================================================

  logic                                                    issue_valid;
  logic     [LANES-1:0]                                    issue_lane_valid;
  wz_quad_t [LANES-1:0]                                    issue_quad;
  logic     [LANES-1:0][QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] test_depth;
  logic                                                    test_valid;
  logic     [LANES-1:0]                                    test_lane_valid;
  wz_quad_t [LANES-1:0]                                    test_quad;
  logic     [LANES-1:0][QUAD_COV_W-1:0]                    test_pass;
  logic     [LANES-1:0]                                    test_line_poisoned;
  logic                                                    pipe_idle;

  wz_ds_pipe #(
      .TEST_LAT(TestLat),
      .FREE_W  (FreeW)
  ) u_ds_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_all_draw_state   (front_all_draw_state),
      .pipe_in_valid          (in_valid),
      .pipe_in_ready          (in_ready),
      .pipe_in_lane_valid     (order_late_req_valid),
      .pipe_in_quad           (in_quad),
      .pipe_in_lines          (in_lines),
      .pipe_in_lock           (in_lock),
      .pipe_in_update         (in_update),
      .pipe_in_reject         ('0),
      .pipe_in_unpin          (in_unpin),
      .pipe_out_free          ('1),
      .pipe_issue_valid       (issue_valid),
      .pipe_issue_lane_valid  (issue_lane_valid),
      .pipe_issue_quad        (issue_quad),
      .pipe_depth             (test_depth),
      .pipe_test_valid        (test_valid),
      .pipe_test_lane_valid   (test_lane_valid),
      .pipe_test_quad         (test_quad),
      .pipe_test_pass         (test_pass),
      .pipe_test_line_poisoned(test_line_poisoned),
      .pipe_cache_rd_valid    (late_cache_rd_valid),
      .pipe_cache_rd_req      (late_cache_rd_req),
      .cache_pipe_rd_ready    (cache_late_rd_ready),
      .cache_pipe_rd_rsp_valid(cache_late_rd_rsp_valid),
      .cache_pipe_rd_rsp      (cache_late_rd_rsp),
      .pipe_cache_wr_valid    (late_cache_wr_valid),
      .pipe_cache_wr_req      (late_cache_wr_req),
      .cache_pipe_wr_ready    (cache_late_wr_ready),
      .cache_pipe_yield_valid ('0),
      .cache_pipe_yield_addr  ('0),
      .pipe_cache_unpin_valid (late_cache_unpin_valid),
      .pipe_cache_unpin_entry (late_cache_unpin_entry),
      .pipe_idle              (pipe_idle)
  );

  // ===========================================================================
  // Depth sources, started at issue
  // ===========================================================================

  pixel_depth_t [LANES-1:0]                  issue_depth;
  logic         [LANES-1:0][QUAD_PIXELS-1:0] issue_counted;
  logic         [LANES-1:0]                  issue_shader;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      issue_depth[lane]   = in_accept ? in_depth[lane] : held_depth_q[lane];
      issue_counted[lane] = in_accept ? in_counted[lane] : held_counted_q[lane];
      issue_shader[lane]  = front_all_draw_state[issue_quad[lane].draw_idx].shader_writes_depth;
    end
  end

  logic [LANES-1:0][QUAD_COV_W-1:0][ZFIX_W-1:0] eval_zfix;
  logic [LANES-1:0] eval_valid;
  logic [LANES-1:0][QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] interp_word;
  logic [LANES-1:0][QUAD_COV_W-1:0] interp_valid;
  logic [LANES-1:0][QUAD_PIXELS-1:0][SAMPLE_WORD_W-1:0] shader_word;
  logic [LANES-1:0][QUAD_PIXELS-1:0] shader_valid;
  logic [LANES-1:0][QUAD_PIXELS-1:0] shader_clamped;
  logic [LANES-1:0][QUAD_PIXELS-1:0] shader_nan;
  wz_format_e [LANES-1:0][EvalLat:1] eval_format_q;
  logic [LANES-1:0][TestLat:ShaderLat+1][QUAD_PIXELS-1:0][SAMPLE_WORD_W-1:0] shader_word_q;
  logic [TestLat:1][LANES-1:0] side_shader_q;
  logic [ShaderLat:1][LANES-1:0][QUAD_PIXELS-1:0] side_counted_q;
  logic [TestLat-1:1] side_valid_q;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wz_plane_eval u_plane_eval (
        .clk              (clk),
        .rst_n            (rst_n),
        .eval_valid_in    (issue_valid && issue_lane_valid[lane]),
        .eval_plane_a     (issue_quad[lane].plane_a),
        .eval_plane_b     (issue_quad[lane].plane_b),
        .eval_plane_c     (issue_quad[lane].plane_c),
        .eval_quad_idx    (issue_quad[lane].quad_idx),
        .eval_samples_log2(issue_quad[lane].samples_log2),
        .eval_valid_out   (eval_valid[lane]),
        .eval_zfix_out    (eval_zfix[lane])
    );

    for (genvar sample = 0; sample < QUAD_COV_W; sample ++) begin : g_conv
      wz_depth_convert u_depth_convert (
          .clk           (clk),
          .rst_n         (rst_n),
          .conv_valid_in (eval_valid[lane]),
          .conv_zfix_in  (eval_zfix[lane][sample]),
          .conv_format_in(eval_format_q[lane][EvalLat]),
          .conv_valid_out(interp_valid[lane][sample]),
          .conv_word_out (interp_word[lane][sample])
      );
    end

    for (genvar pixel = 0; pixel < QUAD_PIXELS; pixel++) begin : g_shader
      wz_shader_depth u_shader_depth (
          .clk             (clk),
          .rst_n           (rst_n),
          .shd_valid_in    (issue_valid && issue_lane_valid[lane]),
          .shd_depth_in    (issue_depth[lane][pixel]),
          .shd_format_in   (issue_quad[lane].format),
          .shd_viewport_min(front_all_draw_state[issue_quad[lane].draw_idx].viewport_min),
          .shd_viewport_max(front_all_draw_state[issue_quad[lane].draw_idx].viewport_max),
          .shd_valid_out   (shader_valid[lane][pixel]),
          .shd_word_out    (shader_word[lane][pixel]),
          .shd_clamped_out (shader_clamped[lane][pixel]),
          .shd_nan_out     (shader_nan[lane][pixel])
      );
    end

    always_ff @(posedge clk) begin
      eval_format_q[lane] <= {eval_format_q[lane][EvalLat-1:1], issue_quad[lane].format};
      if (side_valid_q[ShaderLat]) begin
        shader_word_q[lane][ShaderLat+1] <= shader_word[lane];
      end
      for (int stage = ShaderLat + 2; stage <= TestLat; stage++) begin
        if (side_valid_q[stage-1]) begin
          shader_word_q[lane][stage] <= shader_word_q[lane][stage-1];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[TestLat-2:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_shader_q  <= {side_shader_q[TestLat-1:1], issue_shader & issue_lane_valid};
    side_counted_q <= {side_counted_q[ShaderLat-1:1], issue_counted};
  end

  // Shader depth applies to every sample of its pixel
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pixel = 0; pixel < QUAD_PIXELS; pixel++) begin
        for (int sample = 0; sample < MAX_SAMPLES; sample ++) begin
          test_depth[lane][pixel*MAX_SAMPLES+sample] = side_shader_q[TestLat][lane]
              ? shader_word_q[lane][TestLat][pixel] : interp_word[lane][pixel*MAX_SAMPLES+sample];
        end
      end
    end
  end

  // ===========================================================================
  // Clamp and NaN counts
  // ===========================================================================

  logic [7:0] clamped_q;
  logic [7:0] nan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clamped_q <= '0;
      nan_q     <= '0;
    end else begin
      logic [7:0] clamped;
      logic [7:0] nan;
      clamped = '0;
      nan     = '0;
      if (side_valid_q[ShaderLat]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int pixel = 0; pixel < QUAD_PIXELS; pixel++) begin
            if (side_shader_q[ShaderLat][lane] && side_counted_q[ShaderLat][lane][pixel]) begin
              clamped = clamped + {7'd0, shader_clamped[lane][pixel]};
              nan     = nan + {7'd0, shader_nan[lane][pixel]};
            end
          end
        end
      end
      clamped_q <= clamped;
      nan_q     <= nan;
    end
  end

  assign late_ctrl_clamped = clamped_q;
  assign late_ctrl_nan     = nan_q;

  // ===========================================================================
  // Hazard release and results
  // ===========================================================================

  logic            [LANES-1:0] hz_valid_q;
  wz_hazard_req_t  [LANES-1:0] hz_q;
  logic            [LANES-1:0] result_valid_q;
  wz_late_result_t [LANES-1:0] result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hz_valid_q     <= '0;
      result_valid_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        hz_valid_q[lane] <= issue_valid && issue_lane_valid[lane] && issue_quad[lane].needs_tile
                         && (issue_quad[lane].test_mode == MODE_EARLY_REJECT
                             || issue_quad[lane].test_mode == MODE_LATE);
      end
      result_valid_q <= test_lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      hz_q[lane].tag         <= issue_quad[lane].tag;
      hz_q[lane].surface     <= issue_quad[lane].surface;
      hz_q[lane].tile_x      <= issue_quad[lane].tile_x;
      hz_q[lane].tile_y      <= issue_quad[lane].tile_y;
      hz_q[lane].quad_idx    <= issue_quad[lane].quad_idx;
      hz_q[lane].test_mode   <= issue_quad[lane].test_mode;
      hz_q[lane].needs_tile  <= issue_quad[lane].needs_tile;
      hz_q[lane].late_update <= 1'b1;
      if (test_valid) begin
        result_q[lane].tag      <= test_quad[lane].tag;
        result_q[lane].coverage <= test_pass[lane];
        result_q[lane].poisoned <= test_quad[lane].poisoned || test_line_poisoned[lane];
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign late_order_hz_dec_valid = hz_valid_q;
  assign late_order_hz_dec = hz_q;
  assign late_order_result_valid = result_valid_q;
  assign late_order_result = result_q;
  assign late_ctrl_idle = pipe_idle && (result_valid_q == '0) && (hz_valid_q == '0) && (side_valid_q == '0);

  logic unused_valids;
  assign unused_valids = ^{interp_valid, shader_valid, UnpinNever};

endmodule
