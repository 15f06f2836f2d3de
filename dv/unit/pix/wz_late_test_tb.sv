// =============================================================================
// wz_late_test_tb.sv : Late test against the sample model
// =============================================================================

module wz_late_test_tb;
  import wz_pkg::*;
  import wz_pix_model_pkg::*;

  localparam int unsigned Entries = 4;
  localparam int unsigned TestLat = 5;

  logic                                                 clk;
  logic                                                 rst_n;
  wz_draw_state_t  [DRAW_STATES-1:0]                    draw_state;
  wz_surface_t     [   SURFACES-1:0]                    surface;
  logic            [      LANES-1:0]                    req_valid;
  logic                                                 req_ready;
  wz_late_req_t    [      LANES-1:0]                    req;
  logic            [      LANES-1:0]                    result_valid;
  wz_late_result_t [      LANES-1:0]                    result;
  logic            [      LANES-1:0]                    hz_valid;
  wz_hazard_req_t  [      LANES-1:0]                    hz;
  logic            [      LANES-1:0]                    rd_valid;
  wz_line_rd_req_t [      LANES-1:0]                    rd_req;
  logic            [      LANES-1:0]                    rd_ready;
  logic            [      LANES-1:0]                    rsp_valid;
  wz_line_rd_rsp_t [      LANES-1:0]                    rsp;
  logic            [      LANES-1:0]                    wr_valid;
  wz_line_wr_req_t [      LANES-1:0]                    wr_req;
  logic            [      LANES-1:0]                    wr_ready;
  logic            [      LANES-1:0]                    unpin_valid;
  logic            [      LANES-1:0][CACHE_ENTRY_W-1:0] unpin_entry;
  logic            [            7:0]                    clamped_count;
  logic            [            7:0]                    nan_count;
  logic                                                 idle;
  int unsigned                                          ready_percent;
  int unsigned                                          foreign_percent;
  logic                                                 abort_discard;

  wz_late_test dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_all_draw_state   (draw_state),
      .front_all_surface      (surface),
      .order_late_req_valid   (req_valid),
      .late_order_req_ready   (req_ready),
      .order_late_req         (req),
      .late_order_result_valid(result_valid),
      .late_order_result      (result),
      .late_order_hz_dec_valid(hz_valid),
      .late_order_hz_dec      (hz),
      .late_cache_rd_valid    (rd_valid),
      .late_cache_rd_req      (rd_req),
      .cache_late_rd_ready    (rd_ready),
      .cache_late_rd_rsp_valid(rsp_valid),
      .cache_late_rd_rsp      (rsp),
      .late_cache_wr_valid    (wr_valid),
      .late_cache_wr_req      (wr_req),
      .cache_late_wr_ready    (wr_ready),
      .late_cache_unpin_valid (unpin_valid),
      .late_cache_unpin_entry (unpin_entry),
      .late_ctrl_clamped      (clamped_count),
      .late_ctrl_nan          (nan_count),
      .late_ctrl_idle         (idle)
  );

  wz_pix_cache_model #(
      .ENTRIES(Entries)
  ) cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready_percent  (ready_percent),
      .foreign_percent(foreign_percent),
      .rd_valid       (rd_valid),
      .rd_req         (rd_req),
      .rd_ready       (rd_ready),
      .rsp_valid      (rsp_valid),
      .rsp            (rsp),
      .wr_valid       (wr_valid),
      .wr_req         (wr_req),
      .wr_ready       (wr_ready),
      .unpin_valid    (unpin_valid),
      .unpin_entry    (unpin_entry)
  );

  // Early interpolation of the same quads, compared bit for bit with the late one
  logic                                                early_valid;
  logic [LANES-1:0]                                    early_lane_valid;
  logic [LANES-1:0][QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] early_depth;

  wz_sample_interp u_early_interp (
      .clk(clk),
      .rst_n(rst_n),
      .early_interp_valid     (dut.issue_valid && (!dut.issue_lane_valid[1]
                                                   || (dut.issue_quad[0].samples_log2 == dut.issue_quad[1].samples_log2
                                                       && dut.issue_quad[0].samples_log2 != 2'd3))),
      .early_interp_lane_valid(dut.issue_lane_valid),
      .early_interp_quad(dut.issue_quad),
      .interp_early_valid(early_valid),
      .interp_early_lane_valid(early_lane_valid),
      .interp_early_depth(early_depth)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  wz_pix_watchdog u_watchdog (.clk(clk));

  // ===========================================================================
  // Model
  // ===========================================================================

  wz_format_e                   entry_format    [Entries];
  int                           entry_samples   [Entries];
  logic            [LINE_W-1:0] shadow          [Entries] [64];

  wz_late_result_t              expect_q        [      $];
  logic            [ TAG_W-1:0] expect_hz_q     [      $];
  int                           errors;
  int                           results_checked;
  int                           compared_interp;
  int                           expect_unpins   [Entries];
  longint expect_clamped, seen_clamped, expect_nan, seen_nan;
  logic [TAG_W-1:0] next_tag;

  `include "wz_pix_shadow.svh"

  // A line that the quad writes depth into or changes the stencil of must be written before its
  // entry's last unpin. The caller passes only stencil values that change, because a stencil write
  // under a zero write mask takes no lock and writes nothing.
  function automatic void mark_owed(input int entry, input int quad, input int pixel, input int sample,
                                    input bit depth_write, input bit stencil_write);
    int offset;
    offset = depth_offset(entry_format[entry], entry_samples[entry], quad, pixel, sample);
    if (depth_write || (stencil_write && entry_format[entry] == FMT_D24S8)) cache.owed[entry][offset/64] = 1'b1;
    if (stencil_write && entry_format[entry] == FMT_D32FS8) begin
      cache.owed[entry][32+stencil_offset(entry_samples[entry], quad, pixel, sample)/64] = 1'b1;
    end
  endfunction

  // Round half up of f * (2^n - 1) for a float in [0, 1]
  function automatic logic [31:0] float_unorm(input logic [31:0] bits, input int n);
    int           exponent;
    logic [127:0] mant;
    int           shift;
    logic [127:0] product;
    exponent = bits[30:23];
    if (exponent == 0) return 0;
    mant  = {104'd0, 1'b1, bits[22:0]};
    shift = 150 - exponent;
    if (shift > 100) return 0;
    product = mant * ((128'd1 << n) - 1) + (128'd1 << (shift - 1));
    return 32'(product >> shift);
  endfunction

  function automatic logic [31:0] shader_word(input logic [31:0] bits, input wz_draw_state_t state,
                                              input wz_format_e format, output bit clamped, output bit nan);
    logic [31:0] value;
    nan     = bits[30:23] == 8'hFF && bits[22:0] != 0;
    clamped = 0;
    if (nan) begin
      value = state.viewport_min;
    end else begin
      value = (bits[31] && bits[30:0] != 0) ? 32'hFFFF_FFFF : {1'b0, bits[30:0]};
      if (bits[31] && bits[30:0] != 0) begin
        clamped = 1;
        value   = state.viewport_min;
      end else if (value < state.viewport_min) begin
        clamped = 1;
        value   = state.viewport_min;
      end else if (value > state.viewport_max) begin
        clamped = 1;
        value   = state.viewport_max;
      end
    end
    case (format)
      FMT_D16:   return float_unorm(value, 16);
      FMT_D24S8: return float_unorm(value, 24) << 8;
      default:   return value;
    endcase
  endfunction

  function automatic void model_request(input wz_late_req_t request);
    wz_late_result_t                   want;
    wz_early_result_t                  quad;
    wz_draw_state_t                    state;
    int                                entry;
    bit                                needs_tile;
    int                                kind;
    logic             [QUAD_COV_W-1:0] covered;
    logic             [QUAD_COV_W-1:0] pass;
    bit                                line_poisoned;
    quad          = request.quad;
    state         = draw_state[quad.draw_idx];
    entry         = quad.cache_entry;
    needs_tile    = state.depth_test_en || state.stencil_en || state.bounds_en;
    // an aborted request reads no line and updates nothing
    line_poisoned = needs_tile && !quad.poisoned && entry == cache.poison_entry && !request.aborted;
    kind          = (needs_tile && !quad.poisoned && !line_poisoned && !request.aborted) ? 0 : 2;
    pass          = '0;
    covered       = quad.coverage;
    for (int pixel = 0; pixel < 4; pixel++) begin
      if (request.discard[pixel]) covered[pixel*8+:8] = '0;
    end
    for (int pixel = 0; pixel < 4; pixel++) begin
      bit clamped, nan;
      logic [31:0] pixel_word;
      pixel_word = shader_word(request.shader_depth[pixel*32+:32], state, entry_format[entry], clamped, nan);
      if (state.shader_writes_depth && quad.coverage[pixel*8+:8] != 0) begin
        expect_clamped += clamped;
        expect_nan += nan;
      end
      for (int sample = 0; sample < entry_samples[entry]; sample ++) begin
        sample_result_t outcome;
        logic [31:0]    incoming;
        logic [7:0]     shadow_before;
        if (state.shader_writes_depth) incoming = pixel_word;
        else
          incoming = format_word(
              plane_zfix(
                  quad.plane_a, quad.plane_b, quad.plane_c, quad.quad_idx, pixel, sample, entry_samples[entry]
              ),
              entry_format[entry]
          );
        shadow_before = shadow_stencil(entry, quad.quad_idx, pixel, sample);
        outcome = test_sample(
            state,
            entry_format[entry],
            quad.back_facing,
            kind,
            covered[pixel*8+sample],
            incoming,
            shadow_word(
                entry, quad.quad_idx, pixel, sample
            ),
            shadow_stencil(
                entry, quad.quad_idx, pixel, sample)
        );
        pass[pixel*8+sample] = outcome.pass;
        if (kind == 0) begin
          shadow_write(entry, quad.quad_idx, pixel, sample, outcome.depth_write, incoming,
                       outcome.stencil_write, outcome.new_stencil);
          mark_owed(entry, quad.quad_idx, pixel, sample, outcome.depth_write,
                    outcome.stencil_write && outcome.new_stencil != shadow_before);
        end
      end
    end
    want.tag      = quad.tag;
    want.coverage = pass;
    want.poisoned = quad.poisoned || line_poisoned;
    expect_q.push_back(want);
    if (needs_tile) begin
      if (quad.pinned) begin
        cache.pins[entry]++;
        expect_unpins[entry]++;
      end
      if (quad.test_mode == MODE_EARLY_REJECT || quad.test_mode == MODE_LATE) expect_hz_q.push_back(quad.tag);
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic logic [31:0] random_float(input wz_draw_state_t state);
    int roll;
    roll = $urandom_range(0, 19);
    case (roll)
      0: return 32'h7FC0_0000 | 32'($urandom_range(0, 1023));
      1: return 32'h8000_0000;
      2: return 32'hBF00_0000;
      3: return 32'h3F80_0000 + 32'($urandom_range(0, 5000));
      4: return state.viewport_min;
      5: return state.viewport_max;
      6: return 32'h7F80_0000;
      7: return 32'($urandom_range(0, 1 << 23));
      default: return 32'($urandom_range(32'h3000_0000, 32'h3F80_0000));
    endcase
  endfunction

  function automatic wz_draw_state_t random_state(input int style);
    wz_draw_state_t state;
    state = wz_draw_state_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    state.depth_test_en = ($urandom_range(0, 9) < 8);
    state.depth_write_en = ($urandom_range(0, 9) < 7);
    state.depth_func = wz_cmp_e'($urandom_range(0, 7));
    state.stencil_en = ($urandom_range(0, 9) < 4);
    state.bounds_en = ($urandom_range(0, 9) < 2);
    state.shader_writes_depth = ($urandom_range(0, 1) != 0);
    for (int face = 0; face < 2; face++) begin
      wz_stencil_face_t stencil;
      stencil = face ? state.back : state.front;
      stencil.ref_value = 8'($urandom_range(0, 3));
      stencil.read_mask = ($urandom_range(0, 1) != 0) ? 8'hFF : 8'($urandom());
      stencil.write_mask = ($urandom_range(0, 2) != 0) ? 8'hFF : 8'($urandom_range(0, 1) ? $urandom() : 0);
      if (face) state.back = stencil;
      else state.front = stencil;
    end
    state.viewport_min = ($urandom_range(0, 1) != 0) ? 32'h0 :
        32'($urandom_range(32'h3000_0000, 32'h3E80_0000));
    state.viewport_max = ($urandom_range(0, 1) != 0) ? 32'h3F80_0000 :
        32'($urandom_range(32'h3E80_0000, 32'h3F80_0000));
    state.bounds_min = 32'($urandom_range(0, 1 << 30));
    state.bounds_max = state.bounds_min + 32'($urandom());
    if (style == 1) begin
      // depth prepass with interpolated depth, then EQUAL
      state.depth_test_en = 1'b1;
      state.depth_write_en = 1'b1;
      state.depth_func = CMP_ALWAYS;
      state.stencil_en = 1'b0;
      state.bounds_en = 1'b0;
      state.shader_writes_depth = 1'b0;
    end else if (style == 2) begin
      state.depth_test_en = 1'b1;
      state.depth_write_en = 1'b0;
      state.depth_func = CMP_EQUAL;
      state.stencil_en = 1'b0;
      state.bounds_en = 1'b0;
      state.shader_writes_depth = 1'b0;
    end else if (style == 3) begin
      // nearly every quad locks and writes its lines
      state.depth_test_en  = 1'b1;
      state.depth_write_en = ($urandom_range(0, 9) != 0);
      state.stencil_en     = ($urandom_range(0, 1) != 0);
    end
    return state;
  endfunction

  wz_early_result_t last_quad[Entries];

  function automatic wz_late_req_t make_request(input int entry, input int quad_idx, input int draw,
                                                input bit repeat_quad);
    wz_late_req_t request;
    request = '0;
    if (repeat_quad && last_quad[entry].test_mode != MODE_EARLY) begin
      request.quad = last_quad[entry];
    end else begin
      request.quad.cache_entry = CACHE_ENTRY_W'(entry);
      request.quad.surface     = SURF_IDX_W'(entry);
      request.quad.tile_x      = TILE_COORD_W'(entry);
      request.quad.quad_idx    = QUAD_IDX_W'(quad_idx);
      request.quad.test_mode   = ($urandom_range(0, 1) != 0) ? MODE_LATE : MODE_EARLY_REJECT;
      request.quad.back_facing = $urandom_range(0, 1);
      request.quad.poisoned    = ($urandom_range(0, 29) == 0);
      // A quad of a poisoned tile that took no pin at the tag stage
      request.quad.pinned      = !request.quad.poisoned || ($urandom_range(0, 1) != 0);
      while (request.quad.coverage == '0) begin
        for (int pixel = 0; pixel < 4; pixel++) begin
          for (int sample = 0; sample < entry_samples[entry]; sample ++) begin
            request.quad.coverage[pixel*8+sample] = ($urandom_range(0, 3) != 0);
          end
        end
      end
      request.quad.plane_a =
          PLANE_A_W'(longint'($urandom()) + longint'($urandom_range(0, 1 << 31)) - (longint'(1) << 30));
      request.quad.plane_b = PLANE_BC_W'($signed($urandom_range(0, 1 << 23)) - (1 << 22));
      request.quad.plane_c = PLANE_BC_W'($signed($urandom_range(0, 1 << 23)) - (1 << 22));
    end
    request.quad.draw_idx = DRAW_IDX_W'(draw);
    request.quad.tag      = next_tag;
    request.quad.slot     = SLOT_W'($urandom());
    next_tag              = next_tag + 1'b1;
    last_quad[entry]      = request.quad;
    request.aborted       = abort_discard && ($urandom_range(0, 3) != 0);
    request.discard       = ($urandom_range(0, 3) == 0) ? 4'($urandom()) : 4'd0;
    for (int pixel = 0; pixel < 4; pixel++) begin
      request.shader_depth[pixel*32+:32] = random_float(draw_state[draw]);
    end
    return request;
  endfunction

  task automatic setup_entries(input int format_pick, input int samples_pick);
    for (int entry = 0; entry < Entries; entry++) begin
      entry_format[entry]         = wz_format_e'((format_pick >= 0) ? format_pick : $urandom_range(0, 2));
      entry_samples[entry]        = 1 << ((samples_pick >= 0) ? samples_pick : $urandom_range(0, 3));
      surface[entry]              = '0;
      surface[entry].format       = entry_format[entry];
      surface[entry].samples_log2 = 2'($clog2(entry_samples[entry]));
      for (int line = 0; line < 64; line++) begin
        for (int word = 0; word < 16; word++) begin
          logic [31:0] value;
          value = format_word(longint'($urandom()), entry_format[entry]);
          if (entry_format[entry] == FMT_D16) value = {value[15:0], format_word($urandom(), FMT_D16) [15:0]};
          if (entry_format[entry] == FMT_D24S8) value[7:0] = 8'($urandom_range(0, 4));
          if (line >= 32) value = {4{8'($urandom_range(0, 4))}};
          cache.line_data[entry][line][word*32+:32] = value;
        end
        shadow[entry][line] = cache.line_data[entry][line];
      end
      last_quad[entry] = '0;
    end
  endtask

  task automatic drive_group(input int style);
    int entry;
    int draw;
    int first;
    bit repeat_quad;
    entry = $urandom_range(0, Entries - 1);
    draw = (style == 1) ? $urandom_range(0, 1) : $urandom_range(0, DRAW_STATES - 1);
    repeat_quad = (style == 1) && draw == 1;
    first = $urandom_range(0, 7);
    req_valid = 2'b01;
    req[0] = make_request(entry, first, draw, repeat_quad);
    req[1] = '0;
    if (!repeat_quad && $urandom_range(0, 9) < 7) begin
      int other;
      other = $urandom_range(0, Entries - 1);
      req_valid = 2'b11;
      req[1] = make_request(
          other,
          (other == entry) ? first + 1 + $urandom_range(
              0, 7
          ) : $urandom_range(
              0, 15
          ),
          (style == 1) ? 0 : $urandom_range(
              0, DRAW_STATES - 1
          ),
          1'b0
      );
    end
    do @(posedge clk); while (!req_ready);
    for (int lane = 0; lane < LANES; lane++) begin
      if (req_valid[lane]) model_request(req[lane]);
    end
    #0.2;
    req_valid = '0;
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (result_valid[lane]) begin
          wz_late_result_t want;
          if (expect_q.size() == 0) begin
            $error("unexpected result");
            errors++;
          end else begin
            want = expect_q.pop_front();
            results_checked++;
            if (result[lane] !== want) begin
              $error("tag %0d: coverage %h, expected %h, poisoned %b/%b", want.tag, result[lane].coverage,
                     want.coverage, result[lane].poisoned, want.poisoned);
              errors++;
            end
          end
        end
        if (hz_valid[lane]) begin
          if (expect_hz_q.size() == 0 || expect_hz_q[0] != hz[lane].tag) begin
            $error("hazard release for tag %0d out of order", hz[lane].tag);
            errors++;
          end else begin
            void'(expect_hz_q.pop_front());
          end
        end
      end
      if (result_valid[1] && !result_valid[0]) begin
        $error("lane 1 result without lane 0");
        errors++;
      end
      seen_clamped += clamped_count;
      seen_nan += nan_count;
      // early and late interpolation agree bit for bit
      if (early_valid) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (early_lane_valid[lane] && !dut.side_shader_q[TestLat][lane]) begin
            compared_interp++;
            for (int index = 0; index < QUAD_COV_W; index++) begin
              if (index % 8 < (1 << dut.u_ds_pipe.stage_q[TestLat].quad[lane].samples_log2)
                  && early_depth[lane][index] !== dut.test_depth[lane][index]) begin
                $error("early and late depth differ at lane %0d sample %0d", lane, index);
                errors++;
              end
            end
          end
        end
      end
    end
  end

  task automatic reset_phase();
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = '0;
    @(posedge clk);
    #0.2;
    cache.clear_locks();
    expect_q.delete();
    expect_hz_q.delete();
    for (int entry = 0; entry < Entries; entry++) begin
      expect_unpins[entry] = 0;
      cache.unpins[entry]  = 0;
    end
    expect_clamped = 0;
    seen_clamped = 0;
    expect_nan = 0;
    seen_nan = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic finish_phase(input string name);
    int wait_cycles;
    wait_cycles = 0;
    while ((expect_q.size() != 0 || !idle) && wait_cycles < 5000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (4) @(posedge clk);
    if (expect_q.size() != 0 || expect_hz_q.size() != 0 || !idle) begin
      $error("%s: did not drain (%0d results, %0d hazard releases left)", name, expect_q.size(),
             expect_hz_q.size());
      errors++;
    end
    if (cache.held_lines() != 0) begin
      $error("%s: %0d lines still locked", name, cache.held_lines());
      errors++;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      for (int line = 0; line < 64; line++) begin
        if (cache.line_data[entry][line] !== shadow[entry][line]) begin
          $error("%s: entry %0d line %0d differs from the model", name, entry, line);
          errors++;
        end
      end
      if (cache.unpins[entry] != expect_unpins[entry]) begin
        $error("%s: entry %0d unpins %0d, expected %0d", name, entry, cache.unpins[entry],
               expect_unpins[entry]);
        errors++;
      end
    end
    if (seen_clamped != expect_clamped || seen_nan != expect_nan) begin
      $error("%s: clamped %0d/%0d NaN %0d/%0d", name, seen_clamped, expect_clamped, seen_nan, expect_nan);
      errors++;
    end
    $display("%s: %0d results, %0d reads, %0d writes, %0d refusals, %0d interpolations compared", name,
             results_checked, cache.reads, cache.writes, cache.refusals, compared_interp);
  endtask

  task automatic run_phase(input string name, input int groups, input int format_pick, input int samples_pick,
                           input int ready, input int foreign, input int style);
    reset_phase();
    ready_percent   = ready;
    foreign_percent = foreign;
    setup_entries(format_pick, samples_pick);
    for (int draw = 0; draw < DRAW_STATES; draw++) begin
      draw_state[draw] = random_state((style == 1 && draw < 2) ? draw + 1 : 0);
    end
    for (int group = 0; group < groups; group++) begin
      @(negedge clk);
      drive_group(style);
    end
    finish_phase(name);
  endtask

  // Late quads at 8x, of two depth lines each and a stencil line on D32F S8. The model refuses
  // their writes as a busy bank would, odd depth lines for odd_hold cycles and every line for
  // up to any_hold cycles. Groups are spaced so that entries often drain to their last unpin.
  task automatic unpin_phase(input string name, input int groups, input wz_format_e format, input int odd_hold,
                             input int any_hold);
    int held_before;
    int last_before;
    reset_phase();
    ready_percent       = 80;
    foreign_percent     = 5;
    cache.odd_line_hold = odd_hold;
    cache.line_hold_max = any_hold;
    setup_entries(int'(format), 3);
    for (int draw = 0; draw < DRAW_STATES; draw++) draw_state[draw] = random_state(3);
    held_before = cache.held_writes;
    last_before = cache.last_unpins;
    for (int group = 0; group < groups; group++) begin
      @(negedge clk);
      while ($urandom_range(0, 99) < 85) @(negedge clk);
      drive_group(0);
    end
    finish_phase(name);
    $display("%s: %0d write cycles held, %0d last unpins of an entry", name, cache.held_writes - held_before,
             cache.last_unpins - last_before);
    if (cache.held_writes - held_before < groups || cache.last_unpins - last_before < groups / 8) begin
      $error("%s: too few held writes (%0d) or last unpins (%0d)", name, cache.held_writes - held_before,
             cache.last_unpins - last_before);
      errors++;
    end
    cache.odd_line_hold = 0;
    cache.line_hold_max = 0;
  endtask

  initial begin
    int unsigned seed;
    string       test_case;
    int          min_results;
    int          min_interp;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    results_checked = 0;
    compared_interp = 0;
    next_tag = '0;
    req_valid = '0;
    req = '0;
    surface = '0;
    ready_percent = 100;
    foreign_percent = 0;
    abort_discard = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);

    cache.count_pins = 1'b1;
    min_results = 5000;
    min_interp = 1000;
    if ($value$plusargs("case=%s", test_case)) begin
      min_results = 200;
      min_interp  = 0;
      if (test_case == "unpin_multiline") begin
        unpin_phase("multiline_d32fs8_odd", 300, FMT_D32FS8, 16, 0);
        unpin_phase("multiline_d32fs8_any", 300, FMT_D32FS8, 0, 12);
        unpin_phase("multiline_d24s8_odd", 300, FMT_D24S8, 16, 0);
        unpin_phase("multiline_d24s8_any", 300, FMT_D24S8, 0, 12);
      end else begin
        $error("unknown case %s", test_case);
        errors++;
      end
    end else begin
      for (int format = 0; format < 3; format++) begin
        for (int samples = 0; samples < 4; samples++) begin
          run_phase($sformatf("fmt%0d_x%0d", format, 1 << samples), 250, format, samples, 100, 0, 0);
          run_phase($sformatf("stall_fmt%0d_x%0d", format, 1 << samples), 250, format, samples, 60, 10, 0);
        end
      end
      run_phase("equal_prepass", 600, -1, -1, 80, 5, 1);

      // Reset in mid-traffic
      reset_phase();
      setup_entries(-1, -1);
      for (int group = 0; group < 40; group++) begin
        @(negedge clk);
        drive_group(0);
      end
      run_phase("after_reset", 400, -1, -1, 70, 5, 0);

      // Entry 3 reads as uncorrectable throughout
      cache.poison_entry = 3;
      run_phase("poisoned_lines", 400, -1, -1, 80, 5, 0);
      cache.poison_entry = -1;

      // Discard abort: aborted requests, mixed with normal ones, read and write no line
      abort_discard = 1'b1;
      run_phase("abort_discard", 300, -1, -1, 80, 5, 0);
      abort_discard = 1'b0;
      run_phase("after_abort", 200, -1, -1, 80, 5, 0);
    end

    errors += cache.errors;
    if (results_checked < min_results || compared_interp < min_interp) begin
      $error("too few checks: %0d results, %0d interpolations", results_checked, compared_interp);
      errors++;
    end
    if (errors != 0) $fatal(1, "wz_late_test_tb FAILED: %0d errors", errors);
    $display("wz_late_test_tb PASSED: %0d results checked", results_checked);
    $finish;
  end

endmodule
