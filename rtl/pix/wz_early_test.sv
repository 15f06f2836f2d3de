// =============================================================================
// wz_early_test.sv : Early depth, stencil and bounds test
// =============================================================================

module wz_early_test
  import wz_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input logic                             clk,
    input logic                             rst_n,
    input wz_draw_state_t [DRAW_STATES-1:0] front_all_draw_state,

    // Quads from the split
    input  logic                 split_early_valid,
    output logic                 early_split_ready,
    input  logic     [LANES-1:0] split_early_lane_valid,
    input  wz_quad_t [LANES-1:0] split_early_quad,

    // Interpolator
    output logic                                                    early_interp_valid,
    output logic     [LANES-1:0]                                    early_interp_lane_valid,
    output wz_quad_t [LANES-1:0]                                    early_interp_quad,
    input  logic                                                    interp_early_valid,
    input  logic     [LANES-1:0]                                    interp_early_lane_valid,
    input  logic     [LANES-1:0][QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] interp_early_depth,

    // Depth cache lines
    output logic            [LANES-1:0]                    early_cache_rd_valid,
    output wz_line_rd_req_t [LANES-1:0]                    early_cache_rd_req,
    input  logic            [LANES-1:0]                    cache_early_rd_ready,
    input  logic            [LANES-1:0]                    cache_early_rd_rsp_valid,
    input  wz_line_rd_rsp_t [LANES-1:0]                    cache_early_rd_rsp,
    output logic            [LANES-1:0]                    early_cache_wr_valid,
    output wz_line_wr_req_t [LANES-1:0]                    early_cache_wr_req,
    input  logic            [LANES-1:0]                    cache_early_wr_ready,
    input  logic            [LANES-1:0]                    cache_early_yield_valid,
    input  wz_line_addr_t   [LANES-1:0]                    cache_early_yield_addr,
    output logic            [LANES-1:0]                    early_cache_unpin_valid,
    output logic            [LANES-1:0][CACHE_ENTRY_W-1:0] early_cache_unpin_entry,

    // Results to the ordering tracker
    output logic             [LANES-1:0] early_order_result_valid,
    input  logic                         order_early_result_ready,
    output wz_early_result_t [LANES-1:0] early_order_result,

    // Draw-state release and counters
    output logic [LANES-1:0]                 early_front_release_valid,
    output logic [LANES-1:0][DRAW_IDX_W-1:0] early_front_release_draw,
    output logic [      7:0]                 early_ctrl_killed_samples,
    output logic                             early_ctrl_idle
);

  localparam int unsigned INTERP_LAT = 5;
  localparam int unsigned ResultDepth = 8;
  localparam int unsigned EarlyLines = 32;
  localparam int unsigned CountW = $clog2(ResultDepth + 1);
  localparam int unsigned ResultW = LANES + LANES * $bits(wz_early_result_t);

  localparam logic [1:0] UnpinNever = 2'd0;
  localparam logic [1:0] UnpinAlways = 2'd1;
  localparam logic [1:0] UnpinIfKilled = 2'd2;

  if (MSAA_MAX > MAX_SAMPLES) begin : g_bad_msaa
    $error("wz_early_test: MSAA_MAX above the supported sample count");
  end

  /* verilator lint_off UNUSEDSIGNAL */  // quad and draw-state records are read in part
  // ===========================================================================
  // Per-lane actions
  // ===========================================================================

  logic [LANES-1:0]      lane_lines;
  logic [LANES-1:0]      lane_lock;
  logic [LANES-1:0]      lane_update;
  logic [LANES-1:0]      lane_reject;
  logic [LANES-1:0][1:0] lane_unpin;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wz_quad_t         quad;
      wz_draw_state_t   state;
      wz_stencil_face_t face;
      logic             may_write;
      quad = split_early_quad[lane];
      state = front_all_draw_state[quad.draw_idx];
      face = quad.back_facing ? state.back : state.front;
      may_write = (state.depth_test_en && state.depth_write_en)
               || (state.stencil_en && quad.format != FMT_D16 && face.write_mask != '0);
      // a quad killed by a discard abort arrives with no coverage and reads no line
      lane_lines[lane] = quad.needs_tile && !quad.poisoned && quad.test_mode != MODE_LATE && quad.coverage != '0;
      lane_update[lane] = quad.test_mode == MODE_EARLY;
      lane_reject[lane] = quad.test_mode == MODE_EARLY_REJECT;
      lane_lock[lane] = lane_update[lane] && may_write;
      if (!quad.needs_tile) begin
        lane_unpin[lane] = UnpinNever;
      end else if (quad.test_mode == MODE_EARLY) begin
        lane_unpin[lane] = UnpinAlways;
      end else begin
        lane_unpin[lane] = UnpinIfKilled;
      end
    end
  end

  // ===========================================================================
  // Test pipeline
  // ===========================================================================

  logic     [CountW-1:0]                 result_count;
  logic     [CountW-1:0]                 result_free;
  logic                                  test_valid;
  logic     [ LANES-1:0]                 test_lane_valid;
  wz_quad_t [ LANES-1:0]                 test_quad;
  logic     [ LANES-1:0][QUAD_COV_W-1:0] test_pass;
  logic     [ LANES-1:0]                 test_line_poisoned;
  logic                                  pipe_idle;

  assign result_free = CountW'(ResultDepth) - result_count;

  // A held line lives about twelve cycles from issue to its unpin, so two new lines per
  // clock need 24 entries and one group's six more
  wz_ds_pipe #(
      .LINE_ENTRIES(EarlyLines),
      .TEST_LAT    (INTERP_LAT),
      .FREE_W      (CountW),
      .PARKS       (2)
  ) u_ds_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_all_draw_state   (front_all_draw_state),
      .pipe_in_valid          (split_early_valid),
      .pipe_in_ready          (early_split_ready),
      .pipe_in_lane_valid     (split_early_lane_valid),
      .pipe_in_quad           (split_early_quad),
      .pipe_in_lines          (lane_lines),
      .pipe_in_lock           (lane_lock),
      .pipe_in_update         (lane_update),
      .pipe_in_reject         (lane_reject),
      .pipe_in_unpin          (lane_unpin),
      .pipe_out_free          (result_free),
      .pipe_issue_valid       (early_interp_valid),
      .pipe_issue_lane_valid  (early_interp_lane_valid),
      .pipe_issue_quad        (early_interp_quad),
      .pipe_depth             (interp_early_depth),
      .pipe_test_valid        (test_valid),
      .pipe_test_lane_valid   (test_lane_valid),
      .pipe_test_quad         (test_quad),
      .pipe_test_pass         (test_pass),
      .pipe_test_line_poisoned(test_line_poisoned),
      .pipe_cache_rd_valid    (early_cache_rd_valid),
      .pipe_cache_rd_req      (early_cache_rd_req),
      .cache_pipe_rd_ready    (cache_early_rd_ready),
      .cache_pipe_rd_rsp_valid(cache_early_rd_rsp_valid),
      .cache_pipe_rd_rsp      (cache_early_rd_rsp),
      .pipe_cache_wr_valid    (early_cache_wr_valid),
      .pipe_cache_wr_req      (early_cache_wr_req),
      .cache_pipe_wr_ready    (cache_early_wr_ready),
      .cache_pipe_yield_valid (cache_early_yield_valid),
      .cache_pipe_yield_addr  (cache_early_yield_addr),
      .pipe_cache_unpin_valid (early_cache_unpin_valid),
      .pipe_cache_unpin_entry (early_cache_unpin_entry),
      .pipe_idle              (pipe_idle)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  wz_early_result_t [LANES-1:0]      result;
  logic             [LANES-1:0]      result_killed;
  logic             [LANES-1:0][6:0] result_killed_samples;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wz_quad_t quad;
      quad = test_quad[lane];
      result_killed[lane] = test_lane_valid[lane] && (test_pass[lane] == '0);
      result_killed_samples[lane] = test_lane_valid[lane] ? 7'($countones(quad.coverage & ~test_pass[lane])) : '0;
      result[lane].tag = quad.tag;
      result[lane].slot = quad.slot;
      result[lane].killed = result_killed[lane];
      result[lane].needs_late     = !result_killed[lane]
                                 && (quad.test_mode == MODE_EARLY_REJECT || quad.test_mode == MODE_LATE);
      result[lane].cache_entry = quad.cache_entry;
      result[lane].tile_x = quad.tile_x;
      result[lane].tile_y = quad.tile_y;
      result[lane].quad_idx = quad.quad_idx;
      result[lane].surface = quad.surface;
      result[lane].draw_idx = quad.draw_idx;
      result[lane].test_mode = quad.test_mode;
      result[lane].back_facing = quad.back_facing;
      result[lane].poisoned = quad.poisoned || test_line_poisoned[lane];
      result[lane].pinned = quad.needs_tile;
      result[lane].coverage = test_pass[lane];
      result[lane].plane_a = quad.plane_a;
      result[lane].plane_b = quad.plane_b;
      result[lane].plane_c = quad.plane_c;
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  logic               result_out_valid;
  logic [ResultW-1:0] result_out_data;
  logic               result_in_ready;

  wz_fifo_ram #(
      .WIDTH(ResultW),
      .DEPTH(ResultDepth)
  ) u_result_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (test_valid),
      .fifo_in_ready (result_in_ready),
      .fifo_in_data  ({test_lane_valid, result}),
      .fifo_out_valid(result_out_valid),
      .fifo_out_ready(order_early_result_ready),
      .fifo_out_data (result_out_data),
      .fifo_count    (result_count)
  );

  assign early_order_result_valid = result_out_valid ? result_out_data[ResultW-1-:LANES] : '0;
  assign early_order_result       = result_out_data[ResultW-LANES-1:0];

  // ===========================================================================
  // Release pulses and the killed-sample count
  // ===========================================================================

  logic [LANES-1:0]                 release_valid_q;
  logic [LANES-1:0][DRAW_IDX_W-1:0] release_draw_q;
  logic [      7:0]                 killed_samples_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q  <= '0;
      killed_samples_q <= '0;
    end else begin
      release_valid_q  <= result_killed;
      killed_samples_q <= {1'b0, result_killed_samples[0]} + {1'b0, result_killed_samples[1]};
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      release_draw_q[lane] <= test_quad[lane].draw_idx;
    end
  end

  assign early_front_release_valid = release_valid_q;
  assign early_front_release_draw  = release_draw_q;
  assign early_ctrl_killed_samples = killed_samples_q;
  assign early_ctrl_idle           = pipe_idle && !result_out_valid && (result_count == '0);

  // The depth arrives with the test stage by construction, the checker compares the valids
  logic unused_interp;
  assign unused_interp = ^{interp_early_valid, interp_early_lane_valid, result_in_ready, UnpinNever};

endmodule
