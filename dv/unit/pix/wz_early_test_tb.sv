// =============================================================================
// wz_early_test_tb.sv : Early test with interpolator against the sample model
// =============================================================================

module wz_early_test_tb;
  import wz_pkg::*;
  import wz_pix_model_pkg::*;

  localparam int unsigned Entries = 4;
  // Split handshake to result: the interpolator latency plus the result register
  localparam int unsigned HitLatency = 6;

  logic                                                                     clk;
  logic                                                                     rst_n;
  wz_draw_state_t   [DRAW_STATES-1:0]                                       draw_state;
  logic                                                                     split_early_valid;
  logic                                                                     early_split_ready;
  logic             [      LANES-1:0]                                       split_early_lane_valid;
  wz_quad_t         [      LANES-1:0]                                       split_early_quad;
  logic                                                                     early_interp_valid;
  logic             [      LANES-1:0]                                       early_interp_lane_valid;
  wz_quad_t         [      LANES-1:0]                                       early_interp_quad;
  logic                                                                     interp_early_valid;
  logic             [      LANES-1:0]                                       interp_early_lane_valid;
  logic             [      LANES-1:0][   QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] interp_early_depth;
  logic             [      LANES-1:0]                                       rd_valid;
  wz_line_rd_req_t  [      LANES-1:0]                                       rd_req;
  logic             [      LANES-1:0]                                       rd_ready;
  logic             [      LANES-1:0]                                       rsp_valid;
  wz_line_rd_rsp_t  [      LANES-1:0]                                       rsp;
  logic             [      LANES-1:0]                                       wr_valid;
  wz_line_wr_req_t  [      LANES-1:0]                                       wr_req;
  logic             [      LANES-1:0]                                       wr_ready;
  logic             [      LANES-1:0]                                       unpin_valid;
  logic             [      LANES-1:0][CACHE_ENTRY_W-1:0]                    unpin_entry;
  logic             [      LANES-1:0]                                       result_valid;
  logic                                                                     result_ready;
  wz_early_result_t [      LANES-1:0]                                       result;
  logic             [      LANES-1:0]                                       release_valid;
  logic             [      LANES-1:0][   DRAW_IDX_W-1:0]                    release_draw;
  logic             [            7:0]                                       killed_samples;
  logic                                                                     idle;
  int unsigned                                                              ready_percent;
  int unsigned                                                              foreign_percent;

  wz_sample_interp u_interp (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .early_interp_valid     (early_interp_valid),
      .early_interp_lane_valid(early_interp_lane_valid),
      .early_interp_quad      (early_interp_quad),
      .interp_early_valid     (interp_early_valid),
      .interp_early_lane_valid(interp_early_lane_valid),
      .interp_early_depth     (interp_early_depth)
  );

  wz_early_test dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .front_all_draw_state     (draw_state),
      .split_early_valid        (split_early_valid),
      .early_split_ready        (early_split_ready),
      .split_early_lane_valid   (split_early_lane_valid),
      .split_early_quad         (split_early_quad),
      .early_interp_valid       (early_interp_valid),
      .early_interp_lane_valid  (early_interp_lane_valid),
      .early_interp_quad        (early_interp_quad),
      .interp_early_valid       (interp_early_valid),
      .interp_early_lane_valid  (interp_early_lane_valid),
      .interp_early_depth       (interp_early_depth),
      .early_cache_rd_valid     (rd_valid),
      .early_cache_rd_req       (rd_req),
      .cache_early_rd_ready     (rd_ready),
      .cache_early_rd_rsp_valid (rsp_valid),
      .cache_early_rd_rsp       (rsp),
      .early_cache_wr_valid     (wr_valid),
      .early_cache_wr_req       (wr_req),
      .cache_early_wr_ready     (wr_ready),
      .cache_early_yield_valid  ('0),
      .cache_early_yield_addr   ('0),
      .early_cache_unpin_valid  (unpin_valid),
      .early_cache_unpin_entry  (unpin_entry),
      .early_order_result_valid (result_valid),
      .order_early_result_ready (result_ready),
      .early_order_result       (result),
      .early_front_release_valid(release_valid),
      .early_front_release_draw (release_draw),
      .early_ctrl_killed_samples(killed_samples),
      .early_ctrl_idle          (idle)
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

  initial clk = 1'b0;
  always #1 clk = !clk;

  wz_pix_watchdog u_watchdog (.clk(clk));

  // ===========================================================================
  // Model state
  // ===========================================================================

  wz_format_e                    entry_format         [Entries];
  int                            entry_samples        [Entries];
  logic             [LINE_W-1:0] shadow               [Entries] [64];
  longint                        last_plane           [Entries] [ 3];

  wz_early_result_t              expect_q             [      $];
  int                            errors;
  int                            results_checked;
  int                            expect_unpins        [Entries];
  int                            expect_releases;
  int                            seen_releases;
  longint                        expect_killed;
  longint                        seen_killed;
  int                            result_ready_percent;
  int                            stall_cycles;
  int                            empty_percent;
  int                            fixed_entry;
  int                            fixed_first;
  bit                            fixed_early;
  int                            group_cycles;
  logic             [ TAG_W-1:0] next_tag;

  `include "wz_pix_shadow.svh"

  // Expected outcome of one quad, applied to the shadow in order
  function automatic wz_early_result_t model_quad(input wz_quad_t quad);
    wz_early_result_t                  want;
    wz_draw_state_t                    state;
    int                                entry;
    int                                kind;
    logic             [QUAD_COV_W-1:0] pass;
    bit                                line_poisoned;
    state = draw_state[quad.draw_idx];
    entry = quad.cache_entry;
    pass = '0;
    // a quad without coverage, as the split sends during a discard abort, reads no line
    line_poisoned = quad.needs_tile && !quad.poisoned && quad.test_mode != MODE_LATE
                 && entry == cache.poison_entry && quad.coverage != '0;
    if (!quad.needs_tile || quad.poisoned || quad.test_mode == MODE_LATE || line_poisoned
        || quad.coverage == '0) kind = 2;
    else if (quad.test_mode == MODE_EARLY_REJECT) kind = 1;
    else kind = 0;
    for (int pixel = 0; pixel < 4; pixel++) begin
      for (int sample = 0; sample < entry_samples[entry]; sample ++) begin
        sample_result_t outcome;
        logic [31:0]    incoming;
        incoming = format_word(
            plane_zfix(
                quad.plane_a, quad.plane_b, quad.plane_c, quad.quad_idx, pixel, sample, entry_samples[entry]
            ),
            quad.format
        );
        outcome = test_sample(
            state,
            quad.format,
            quad.back_facing,
            kind,
            quad.coverage[pixel*8+sample],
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
        end
      end
    end
    want.tag         = quad.tag;
    want.slot        = quad.slot;
    want.killed      = (pass == '0);
    want.needs_late  = !want.killed && (quad.test_mode == MODE_EARLY_REJECT || quad.test_mode == MODE_LATE);
    want.cache_entry = quad.cache_entry;
    want.tile_x      = quad.tile_x;
    want.tile_y      = quad.tile_y;
    want.quad_idx    = quad.quad_idx;
    want.surface     = quad.surface;
    want.draw_idx    = quad.draw_idx;
    want.test_mode   = quad.test_mode;
    want.back_facing = quad.back_facing;
    want.poisoned    = quad.poisoned || line_poisoned;
    want.pinned      = quad.needs_tile;
    want.coverage    = pass;
    want.plane_a     = quad.plane_a;
    want.plane_b     = quad.plane_b;
    want.plane_c     = quad.plane_c;
    if (quad.needs_tile) cache.pins[entry]++;
    if (quad.needs_tile && (quad.test_mode == MODE_EARLY || want.killed)) expect_unpins[entry]++;
    if (want.killed) expect_releases++;
    expect_killed += $countones(quad.coverage & ~pass);
    return want;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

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
    for (int face = 0; face < 2; face++) begin
      wz_stencil_face_t stencil;
      stencil = face ? state.back : state.front;
      stencil.ref_value = 8'($urandom_range(0, 3));
      stencil.read_mask = ($urandom_range(0, 1) != 0) ? 8'hFF : 8'($urandom());
      stencil.write_mask = ($urandom_range(0, 2) != 0) ? 8'hFF : 8'($urandom_range(0, 1) ? $urandom() : 0);
      if (face) state.back = stencil;
      else state.front = stencil;
    end
    if (style == 1) begin
      // EQUAL prepass
      state.depth_test_en  = 1'b1;
      state.depth_write_en = 1'b0;
      state.depth_func     = CMP_EQUAL;
      state.stencil_en     = 1'b0;
      state.bounds_en      = 1'b0;
    end
    state.bounds_min = 32'($urandom_range(0, 1 << 30));
    state.bounds_max = state.bounds_min + 32'($urandom());
    return state;
  endfunction

  task automatic setup_entries(input int format_pick, input int samples_pick);
    for (int entry = 0; entry < Entries; entry++) begin
      entry_format[entry]  = wz_format_e'((format_pick >= 0) ? format_pick : $urandom_range(0, 2));
      entry_samples[entry] = 1 << ((samples_pick >= 0) ? samples_pick : $urandom_range(0, 3));
      for (int line = 0; line < 64; line++) begin
        for (int word = 0; word < 16; word++) begin
          logic [31:0] value;
          value = format_word(longint'($urandom()) + longint'($urandom_range(0, 1)), entry_format[entry]);
          if (entry_format[entry] == FMT_D16) value = {value[15:0], format_word($urandom(), FMT_D16) [15:0]};
          if (entry_format[entry] == FMT_D24S8) value[7:0] = 8'($urandom_range(0, 4));
          if (line >= 32) value = {4{8'($urandom_range(0, 4))}};
          cache.line_data[entry][line][word*32+:32] = value;
        end
        shadow[entry][line] = cache.line_data[entry][line];
      end
      for (int part = 0; part < 3; part++) last_plane[entry][part] = 0;
    end
  endtask

  function automatic wz_quad_t make_quad(input int entry, input int quad_idx, input int draw,
                                         input wz_test_mode_e mode, input bit back_facing, input bit poisoned,
                                         input bit reuse_plane);
    wz_quad_t quad;
    int       samples;
    quad = '0;
    samples = entry_samples[entry];
    quad.tag = next_tag;
    next_tag = next_tag + 1'b1;
    quad.slot = SLOT_W'($urandom());
    quad.cache_entry = CACHE_ENTRY_W'(entry);
    quad.tile_x = TILE_COORD_W'(entry * 3);
    quad.tile_y = TILE_COORD_W'(entry);
    quad.quad_idx = QUAD_IDX_W'(quad_idx);
    quad.surface = SURF_IDX_W'(entry);
    quad.draw_idx = DRAW_IDX_W'(draw);
    quad.format = entry_format[entry];
    quad.samples_log2 = 2'($clog2(samples));
    quad.test_mode = mode;
    quad.back_facing = back_facing;
    quad.needs_tile   = draw_state[draw].depth_test_en || draw_state[draw].stencil_en || draw_state[draw].bounds_en;
    quad.poisoned = poisoned;
    while (quad.coverage == '0) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        for (int sample = 0; sample < samples; sample ++) begin
          quad.coverage[pixel*8+sample] = ($urandom_range(0, 3) != 0);
        end
      end
    end
    if ($urandom_range(0, 99) < empty_percent) quad.coverage = '0;
    if (reuse_plane) begin
      quad.plane_a = PLANE_A_W'(last_plane[entry][0]);
      quad.plane_b = PLANE_BC_W'(last_plane[entry][1]);
      quad.plane_c = PLANE_BC_W'(last_plane[entry][2]);
    end else begin
      quad.plane_a =
          PLANE_A_W'(longint'($urandom()) + longint'($urandom_range(0, 1 << 31)) - (longint'(1) << 30));
      quad.plane_b = PLANE_BC_W'($signed($urandom_range(0, 1 << 23)) - (1 << 22));
      quad.plane_c = PLANE_BC_W'($signed($urandom_range(0, 1 << 23)) - (1 << 22));
      last_plane[entry][0] = longint'(quad.plane_a);
      last_plane[entry][1] = longint'(quad.plane_b);
      last_plane[entry][2] = longint'(quad.plane_c);
    end
    return quad;
  endfunction

  // One group: one or two quads of one packet
  task automatic drive_group(input int prepass_draw);
    int            entry;
    int            draw;
    int            first;
    wz_test_mode_e mode;
    bit            back_facing;
    bit            poisoned;
    bit            reuse;
    int            roll;
    entry = (fixed_entry >= 0) ? fixed_entry : $urandom_range(0, Entries - 1);
    draw  = $urandom_range(0, DRAW_STATES - 1);
    reuse = ($urandom_range(0, 9) < 3);
    if (prepass_draw >= 0 && reuse) draw = prepass_draw;
    roll                   = $urandom_range(0, 19);
    mode                   = (roll < 12 || fixed_early) ? MODE_EARLY : (roll < 17) ? MODE_EARLY_REJECT : MODE_LATE;
    back_facing            = $urandom_range(0, 1);
    poisoned               = ($urandom_range(0, 29) == 0) && !fixed_early;
    first                  = (fixed_first >= 0) ? fixed_first
                           : ($urandom_range(0, 1) != 0) ? $urandom_range(0, 3) : $urandom_range(0, 15);
    split_early_lane_valid = 2'b01;
    split_early_quad[0]    = make_quad(entry, first, draw, mode, back_facing, poisoned, reuse);
    split_early_quad[1]    = '0;
    if (entry_samples[entry] <= 4 && first < 15 && (fixed_first >= 0 || $urandom_range(0, 9) < 7)) begin
      split_early_lane_valid = 2'b11;
      split_early_quad[1] = make_quad(
          entry,
          (fixed_first >= 0) ? first + 1 : $urandom_range(
              first + 1, (first + 3 > 15) ? 15 : first + 3
          ),
          draw,
          mode,
          back_facing,
          poisoned,
          1'b1
      );
    end
    split_early_valid = 1'b1;
    do begin
      @(posedge clk);
      group_cycles++;
      if (!early_split_ready) stall_cycles++;
    end while (!early_split_ready);
    #0.2;
    split_early_valid = 1'b0;
  endtask

  // ===========================================================================
  // Result, release and counter checks
  // ===========================================================================

  // The model takes each group at its handshake. Results of one tile leave in that order
  always @(posedge clk) begin
    if (rst_n && split_early_valid && early_split_ready) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (split_early_lane_valid[lane]) expect_q.push_back(model_quad(split_early_quad[lane]));
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (result_valid != '0 && result_ready) begin
        if (result_valid[1] && !result_valid[0]) begin
          $error("lane 1 without lane 0");
          errors++;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (result_valid[lane]) begin
            wz_early_result_t want;
            if (expect_q.size() == 0) begin
              $error("unexpected result tag %0d", result[lane].tag);
              errors++;
            end else begin
              // A group can pass a parked group of another tile, never one of its own tile
              int found;
              found = -1;
              for (int index = 0; index < expect_q.size() && found < 0; index++) begin
                if (expect_q[index].tag == result[lane].tag) begin
                  found = index;
                end else if (expect_q[index].surface == result[lane].surface
                             && expect_q[index].tile_x == result[lane].tile_x
                             && expect_q[index].tile_y == result[lane].tile_y) begin
                  $error("tag %0d left before the older tag %0d of its tile", result[lane].tag,
                         expect_q[index].tag);
                  errors++;
                  found = index;
                end
              end
              if (found < 0) begin
                $error("tag %0d was not expected", result[lane].tag);
                errors++;
                found = 0;
              end
              want = expect_q[found];
              expect_q.delete(found);
              results_checked++;
              if (result[lane] !== want) begin
                $error("tag %0d: result differs: killed %b/%b late %b/%b cov %h/%h poisoned %b/%b", want.tag,
                       result[lane].killed, want.killed, result[lane].needs_late, want.needs_late,
                       result[lane].coverage, want.coverage, result[lane].poisoned, want.poisoned);
                errors++;
              end
            end
          end
        end
      end
      for (int lane = 0; lane < LANES; lane++) seen_releases += release_valid[lane];
      seen_killed += killed_samples;
    end
    result_ready <= ($urandom_range(0, 99) < result_ready_percent);
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic reset_phase();
    @(negedge clk);
    rst_n = 1'b0;
    split_early_valid = 1'b0;
    @(posedge clk);
    #0.2;
    cache.clear_locks();
    expect_q.delete();
    for (int entry = 0; entry < Entries; entry++) begin
      expect_unpins[entry] = 0;
      cache.unpins[entry]  = 0;
    end
    expect_releases = 0;
    seen_releases   = 0;
    expect_killed   = 0;
    seen_killed     = 0;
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
    if (expect_q.size() != 0 || !idle) begin
      $error("%s: did not drain (%0d results left, idle %b)", name, expect_q.size(), idle);
      errors++;
    end
    if (cache.held_lines() != 0) begin
      $error("%s: %0d lines still locked", name, cache.held_lines());
      errors++;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      for (int line = 0; line < 64; line++) begin
        if (cache.line_data[entry][line] !== shadow[entry][line]) begin
          for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
            if (cache.line_data[entry][line][byte_idx*8+:8] !== shadow[entry][line][byte_idx*8+:8]) begin
              $error("%s: entry %0d line %0d byte %0d is %h, model %h", name, entry, line, byte_idx,
                     cache.line_data[entry][line][byte_idx*8+:8], shadow[entry][line][byte_idx*8+:8]);
              errors++;
            end
          end
        end
      end
      if (cache.unpins[entry] != expect_unpins[entry]) begin
        $error("%s: entry %0d unpins %0d, expected %0d", name, entry, cache.unpins[entry],
               expect_unpins[entry]);
        errors++;
      end
    end
    if (seen_releases != expect_releases || seen_killed != expect_killed) begin
      $error("%s: releases %0d/%0d killed samples %0d/%0d", name, seen_releases, expect_releases,
             seen_killed, expect_killed);
      errors++;
    end
    $display(
        "%s: %0d results, %0d reads (%0d locked), %0d writes, %0d refusals, input stalled %0d of %0d cycles",
        name, results_checked, cache.reads, cache.locked_reads, cache.writes, cache.refusals, stall_cycles,
        group_cycles);
  endtask

  task automatic run_phase(input string name, input int groups, input int format_pick, input int samples_pick,
                           input int ready, input int foreign, input int result_ready_pct,
                           input int gap_percent);
    int prepass;
    reset_phase();
    ready_percent        = ready;
    foreign_percent      = foreign;
    result_ready_percent = result_ready_pct;
    setup_entries(format_pick, samples_pick);
    for (int draw = 0; draw < DRAW_STATES; draw++) draw_state[draw] = random_state(draw == 0);
    prepass = 0;
    for (int group = 0; group < groups; group++) begin
      @(negedge clk);
      while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
      drive_group(prepass);
    end
    finish_phase(name);
  endtask

  // Cycles from the split handshake to the result, on an empty pipeline with every port ready
  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  longint issue_cycle;
  longint test_cycle;
  always @(negedge clk) begin
    if (early_interp_valid) issue_cycle = cycle;
    if (dut.test_valid) test_cycle = cycle;
  end

  // Input stalls over a burst at full rate, every port ready
  task automatic rate_phase(input string name, input int groups, input int entry, input int first,
                            input int samples_pick, input int max_stalls);
    int stalls_before;
    int cycles_before;
    reset_phase();
    ready_percent        = 100;
    foreign_percent      = 0;
    result_ready_percent = 100;
    fixed_entry          = entry;
    fixed_first          = first;
    fixed_early          = 1'b1;
    setup_entries(1, samples_pick);
    for (int draw = 0; draw < DRAW_STATES; draw++) begin
      draw_state[draw]                = random_state(0);
      draw_state[draw].depth_test_en  = 1'b1;
      draw_state[draw].depth_write_en = 1'b1;
      draw_state[draw].bounds_en      = 1'b0;
    end
    stalls_before = stall_cycles;
    cycles_before = group_cycles;
    for (int group = 0; group < groups; group++) begin
      @(negedge clk);
      drive_group(-1);
    end
    $display("%s: %0d groups took %0d cycles, %0d input stalls", name, groups, group_cycles - cycles_before,
             stall_cycles - stalls_before);
    if (stall_cycles - stalls_before > max_stalls) begin
      $error("%s: %0d input stalls, at most %0d allowed", name, stall_cycles - stalls_before, max_stalls);
      errors++;
    end
    fixed_entry = -1;
    fixed_first = -1;
    fixed_early = 1'b0;
    finish_phase(name);
  endtask

  task automatic measure_latency();
    longint start;
    reset_phase();
    ready_percent        = 100;
    foreign_percent      = 0;
    result_ready_percent = 100;
    setup_entries(1, 2);
    for (int draw = 0; draw < DRAW_STATES; draw++) draw_state[draw] = random_state(0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    drive_group(-1);
    // the handshake cycle counts as the first
    start = cycle - 1;
    do @(negedge clk); while (result_valid == '0);
    $display("latency: split handshake to early result %0d cycles (issue at %0d, test at %0d)",
             cycle - start, issue_cycle - start, test_cycle - start);
    if (cycle - start > HitLatency) begin
      $error("early hit latency %0d cycles, budget %0d", cycle - start, HitLatency);
      errors++;
    end
    finish_phase("latency");
  endtask

  // Quads of two depth lines (D32F S8 at 8x), each written while its odd line waits
  // hold cycles for its bank. Every quad unpins here, so the last unpin of an entry is
  // frequent, and it must come after every line of the entry has been written.
  task automatic unpin_phase(input string name, input int groups, input int hold);
    int held_before;
    int last_before;
    reset_phase();
    ready_percent        = 100;
    foreign_percent      = 0;
    result_ready_percent = 100;
    fixed_early          = 1'b1;
    cache.odd_line_hold  = hold;
    setup_entries(int'(FMT_D32FS8), 3);
    for (int draw = 0; draw < DRAW_STATES; draw++) draw_state[draw] = random_state(0);
    held_before = cache.held_writes;
    last_before = cache.last_unpins;
    for (int group = 0; group < groups; group++) begin
      @(negedge clk);
      while ($urandom_range(0, 99) < 85) @(negedge clk);
      drive_group(-1);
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
    fixed_early         = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    string       test_case;
    int          min_results;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    results_checked = 0;
    stall_cycles = 0;
    group_cycles = 0;
    next_tag = '0;
    split_early_valid = 1'b0;
    split_early_lane_valid = '0;
    split_early_quad = '0;
    result_ready = 1'b0;
    result_ready_percent = 100;
    ready_percent = 100;
    foreign_percent = 0;
    empty_percent = 0;
    fixed_entry = -1;
    fixed_first = -1;
    fixed_early = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);

    cycle = 0;
    cache.count_pins = 1'b1;
    min_results = 5000;
    if ($value$plusargs("case=%s", test_case)) begin
      min_results = 200;
      if (test_case == "unpin_multiline") begin
        unpin_phase(test_case, 400, 16);
      end else begin
        $error("unknown case %s", test_case);
        errors++;
      end
    end else begin
      measure_latency();

      // Back-to-back groups on one line are forwarded without a stall, and a stream of
      // groups over many lines at 4x runs at one group per clock
      rate_phase("same_line", 60, 2, 4, 2, 0);
      rate_phase("resident_stream", 400, -1, -1, 2, 70);

      // Quads without coverage, as the split sends them during a discard abort
      empty_percent = 30;
      run_phase("abort_discard", 400, -1, -1, 80, 5, 80, 10);
      empty_percent = 0;

      // Every format and sample count at full rate, then with stalls everywhere, then mixed surfaces.
      // One call site keeps the compiled testbench small.
      for (int phase = 0; phase < 28; phase++) begin
        int format;
        int samples;
        bit stall;
        format = (phase < 24) ? (phase % 12) / 4 : -1;
        samples = (phase < 24) ? phase % 4 : -1;
        stall = (phase >= 12);
        // the last phase reads entry 3 as uncorrectable throughout
        cache.poison_entry = (phase == 27) ? 3 : -1;
        if (phase == 25) begin
          // reset in mid-traffic: groups in flight are dropped with the reset that starts the next phase
          ready_percent = 70;
          for (int group = 0; group < 60; group++) begin
            @(negedge clk);
            drive_group(-1);
          end
        end
        run_phase($sformatf(
                  "%s_fmt%0d_x%0d",
                  (phase == 27) ? "poisoned_lines" : (phase >= 25) ? "after_reset" : stall ? "stall" : "full",
                  format,
                  (samples < 0) ? 0 : 1 << samples
                  ), (phase >= 24) ? 1000 : 300, format, samples, stall ? 60 : 100, stall ? 10 : 0,
                  stall ? 60 : 100, stall ? 20 : 0);
      end
    end

    if (cache.errors != 0) errors += cache.errors;
    if (results_checked < min_results) begin
      $error("only %0d results checked", results_checked);
      errors++;
    end
    if (errors != 0) $fatal(1, "wz_early_test_tb FAILED: %0d errors", errors);
    $display("wz_early_test_tb PASSED: %0d results checked", results_checked);
    $finish;
  end

endmodule
