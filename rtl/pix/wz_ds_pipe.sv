// =============================================================================
// wz_ds_pipe.sv : Line access and per-sample test pipeline
// =============================================================================

module wz_ds_pipe
  import wz_pkg::*;
#(
    parameter int unsigned LINE_ENTRIES = 16,
    parameter int unsigned TEST_LAT     = 5,
    parameter int unsigned FREE_W       = 4,
    parameter int unsigned PARKS        = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input wz_draw_state_t [DRAW_STATES-1:0] front_all_draw_state,

    // Quads in
    input  logic                       pipe_in_valid,
    output logic                       pipe_in_ready,
    input  logic     [ LANES-1:0]      pipe_in_lane_valid,
    input  wz_quad_t [ LANES-1:0]      pipe_in_quad,
    input  logic     [ LANES-1:0]      pipe_in_lines,
    input  logic     [ LANES-1:0]      pipe_in_lock,
    input  logic     [ LANES-1:0]      pipe_in_update,
    input  logic     [ LANES-1:0]      pipe_in_reject,
    input  logic     [ LANES-1:0][1:0] pipe_in_unpin,
    input  logic     [FREE_W-1:0]      pipe_out_free,

    // Quads leaving the issue stage with their lines
    output logic                 pipe_issue_valid,
    output logic     [LANES-1:0] pipe_issue_lane_valid,
    output wz_quad_t [LANES-1:0] pipe_issue_quad,

    // Incoming depth and test outcome, TEST_LAT cycles after issue
    input  logic     [LANES-1:0][QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] pipe_depth,
    output logic                                                    pipe_test_valid,
    output logic     [LANES-1:0]                                    pipe_test_lane_valid,
    output wz_quad_t [LANES-1:0]                                    pipe_test_quad,
    output logic     [LANES-1:0][QUAD_COV_W-1:0]                    pipe_test_pass,
    output logic     [LANES-1:0]                                    pipe_test_line_poisoned,

    // Depth cache
    output logic            [LANES-1:0]                    pipe_cache_rd_valid,
    output wz_line_rd_req_t [LANES-1:0]                    pipe_cache_rd_req,
    input  logic            [LANES-1:0]                    cache_pipe_rd_ready,
    input  logic            [LANES-1:0]                    cache_pipe_rd_rsp_valid,
    input  wz_line_rd_rsp_t [LANES-1:0]                    cache_pipe_rd_rsp,
    output logic            [LANES-1:0]                    pipe_cache_wr_valid,
    output wz_line_wr_req_t [LANES-1:0]                    pipe_cache_wr_req,
    input  logic            [LANES-1:0]                    cache_pipe_wr_ready,
    input  logic            [LANES-1:0]                    cache_pipe_yield_valid,
    input  wz_line_addr_t   [LANES-1:0]                    cache_pipe_yield_addr,
    output logic            [LANES-1:0]                    pipe_cache_unpin_valid,
    output logic            [LANES-1:0][CACHE_ENTRY_W-1:0] pipe_cache_unpin_entry,

    output logic pipe_idle
);

  localparam int unsigned Slots = 3 * LANES;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned EntryW = $clog2(LINE_ENTRIES);
  localparam int unsigned ExtractStage = TEST_LAT - 1;
  localparam int unsigned KeyW = SURF_IDX_W + 2 * TILE_COORD_W;
  localparam int unsigned ParkW = $clog2(PARKS + 1);

  localparam logic [1:0] UnpinNever = 2'd0;
  localparam logic [1:0] UnpinAlways = 2'd1;
  localparam logic [1:0] UnpinIfKilled = 2'd2;

  typedef logic [QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] words_t;
  typedef logic [QUAD_COV_W-1:0][STENCIL_W-1:0] stencils_t;

  typedef struct packed {
    logic [LANES-1:0]             lane_valid;
    wz_quad_t [LANES-1:0]         quad;
    logic [LANES-1:0]             lines;
    logic [LANES-1:0]             update;
    logic [LANES-1:0]             reject;
    logic [LANES-1:0][1:0]        unpin;
    logic [Slots-1:0]             slot_used;
    logic [Slots-1:0]             slot_primary;
    logic [Slots-1:0][SlotW-1:0]  slot_alias;
    logic [Slots-1:0][EntryW-1:0] slot_entry;
  } group_t;

  /* verilator lint_off UNUSEDSIGNAL */  // quad records and byte offsets are read in part
  // ===========================================================================
  // Quad layout in the tile planes
  // ===========================================================================

  // log2 of the bytes of one quad in the depth plane
  function automatic logic [2:0] quad_bytes_log2(input wz_format_e format,
                                                 input logic [1:0] samples_log2);
    return 3'd2 + {1'b0, samples_log2} + ((format == FMT_D16) ? 3'd1 : 3'd2);
  endfunction

  function automatic logic [8:0] stencil_byte(input logic [1:0] samples_log2,
                                              input logic [QUAD_IDX_W-1:0] quad_idx,
                                              input int pixel, input int sample);
    return (9'(quad_idx) << (2 + samples_log2)) + (9'(pixel) << samples_log2) + 9'(sample);
  endfunction

  function automatic logic stencil_plane_used(input wz_draw_state_t state,
                                              input wz_format_e format);
    return state.stencil_en && (format == FMT_D32FS8);
  endfunction

  // ===========================================================================
  // Issue stage: line slots of the incoming group
  // ===========================================================================

  group_t                                         fresh_group;
  wz_line_addr_t [         Slots-1:0]             fresh_addr;
  logic          [         Slots-1:0]             fresh_lock;
  logic                                           credit_ok;
  logic                                           hold_start_ready;
  logic                                           hold_leave;
  logic          [         Slots-1:0][EntryW-1:0] hold_leave_entry;
  logic          [$bits(group_t)-1:0]             hold_leave_payload;
  logic          [         ParkW-1:0]             hold_parked;
  logic          [         LANES-1:0]             fresh_pair_valid;
  logic          [         LANES-1:0][ SlotW-1:0] fresh_pair_first;
  logic          [         LANES-1:0][ SlotW-1:0] fresh_pair_second;
  logic          [         LANES-1:0]             fresh_key_valid;
  logic          [         LANES-1:0][  KeyW-1:0] fresh_key;
  logic          [        TEST_LAT:1]             stage_valid_q;
  group_t        [        TEST_LAT:1]             stage_q;
  logic          [               3:0]             in_flight;

  always_comb begin
    fresh_group            = '0;
    fresh_group.lane_valid = pipe_in_lane_valid;
    fresh_group.quad       = pipe_in_quad;
    fresh_group.lines      = pipe_in_lines & pipe_in_lane_valid;
    fresh_group.update     = pipe_in_update;
    fresh_group.reject     = pipe_in_reject;
    fresh_group.unpin      = pipe_in_unpin;
    fresh_addr             = '0;
    fresh_lock             = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      wz_quad_t              quad;
      wz_draw_state_t        state;
      logic           [10:0] first_byte;
      logic                  use_lines;
      quad = pipe_in_quad[lane];
      state = front_all_draw_state[quad.draw_idx];
      first_byte = 11'(quad.quad_idx) << quad_bytes_log2(quad.format, quad.samples_log2);
      use_lines = pipe_in_lane_valid[lane] && pipe_in_lines[lane];
      fresh_group.slot_used[3*lane] = use_lines;
      fresh_group.slot_used[3*lane+1] = use_lines &&
          quad_bytes_log2(quad.format, quad.samples_log2) == 3'd7;
      fresh_group.slot_used[3*lane+2] = use_lines && stencil_plane_used(state, quad.format);
      for (int part = 0; part < 3; part++) begin
        fresh_addr[3*lane+part].cache_entry = quad.cache_entry;
        fresh_lock[3*lane+part]             = pipe_in_lock[lane];
      end
      fresh_addr[3*lane].line = first_byte[10:6];
      fresh_addr[3*lane+1].line = first_byte[10:6] + 1'b1;
      fresh_addr[3*lane+2].stencil_plane = 1'b1;
      fresh_addr[3*lane+2].line =
          LINE_IN_TILE_W'(stencil_byte(quad.samples_log2, quad.quad_idx, 0, 0) >> 6);
    end

    // Lane 1 shares a line with lane 0 when both quads sit in it
    fresh_group.slot_primary = fresh_group.slot_used;
    for (int slot = 0; slot < Slots; slot++) begin
      fresh_group.slot_alias[slot] = SlotW'(slot);
    end
    for (int slot = 3; slot < Slots; slot++) begin
      for (int older = 0; older < 3; older++) begin
        if (fresh_group.slot_used[slot] && fresh_group.slot_used[older] && fresh_group.slot_primary[slot]
            && fresh_addr[slot] == fresh_addr[older]) begin
          fresh_group.slot_primary[slot] = 1'b0;
          fresh_group.slot_alias[slot]   = SlotW'(older);
          fresh_lock[older]              = fresh_lock[older] || fresh_lock[slot];
        end
      end
    end
  end

  // Lock pairs: a locked quad whose depth line also holds other quad positions (1x and 2x
  // with the separate stencil plane). At 4x and 8x a depth line belongs to one quad position,
  // and the hazard table keeps two quads of one position apart, so no pair is needed.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fresh_pair_valid[lane] = fresh_group.slot_used[3*lane] && fresh_group.slot_used[3*lane+2]
                            && pipe_in_lock[lane]
                            && quad_bytes_log2(pipe_in_quad[lane].format, pipe_in_quad[lane].samples_log2) < 3'd6;
      fresh_pair_first[lane] = fresh_group.slot_alias[3*lane];
      fresh_pair_second[lane] = fresh_group.slot_alias[3*lane+2];
    end
  end

  // Tile of each quad, which orders a group behind a parked group of the same tile
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fresh_key_valid[lane] = pipe_in_lane_valid[lane];
      fresh_key[lane] = {
        pipe_in_quad[lane].surface, pipe_in_quad[lane].tile_x, pipe_in_quad[lane].tile_y
      };
    end
  end

  // Parked groups hold a result entry each, like the groups in the stages
  always_comb begin
    in_flight = 4'(hold_parked);
    for (int stage = 1; stage <= TEST_LAT; stage++) begin
      in_flight = in_flight + {3'd0, stage_valid_q[stage]};
    end
  end

  assign credit_ok     = ({{(FREE_W > 4 ? FREE_W - 4 : 0) {1'b0}}, in_flight} < pipe_out_free);
  assign pipe_in_ready = credit_ok && hold_start_ready;

  // Issue stage output
  group_t issue_group;

  always_comb begin
    issue_group            = group_t'(hold_leave_payload);
    issue_group.slot_entry = hold_leave_entry;
  end

  assign pipe_issue_valid      = hold_leave;
  assign pipe_issue_lane_valid = hold_leave ? issue_group.lane_valid : '0;
  assign pipe_issue_quad       = issue_group.quad;

  // ===========================================================================
  // Held lines
  // ===========================================================================

  logic [Slots-1:0][       EntryW-1:0] read_entry;
  logic [Slots-1:0][       LINE_W-1:0] read_data;
  logic [Slots-1:0]                    read_poisoned;
  logic [Slots-1:0]                    done_valid;
  logic [Slots-1:0][       EntryW-1:0] done_entry;
  logic [Slots-1:0][              1:0] done_unpins;
  logic [Slots-1:0][        Slots-1:0] done_after;
  logic [Slots-1:0][   LINE_BYTES-1:0] done_byte_en;
  logic [Slots-1:0][       LINE_W-1:0] done_data;
  logic [LANES-1:0]                    direct_unpin_valid;
  logic [LANES-1:0][CACHE_ENTRY_W-1:0] direct_unpin_entry;
  logic                                hold_idle;

  wz_line_hold #(
      .LINE_ENTRIES(LINE_ENTRIES),
      .SLOTS       (Slots),
      .PARKS       (PARKS),
      .KEY_W       (KeyW),
      .PAYLOAD_W   ($bits(group_t))
  ) u_line_hold (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .hold_start_valid       (pipe_in_valid && credit_ok),
      .hold_start_ready       (hold_start_ready),
      .hold_slot_used         (fresh_group.slot_used),
      .hold_slot_primary      (fresh_group.slot_primary),
      .hold_slot_alias        (fresh_group.slot_alias),
      .hold_slot_addr         (fresh_addr),
      .hold_slot_lock         (fresh_lock),
      .hold_pair_valid        (fresh_pair_valid),
      .hold_pair_first        (fresh_pair_first),
      .hold_pair_second       (fresh_pair_second),
      .hold_key_valid         (fresh_key_valid),
      .hold_key               (fresh_key),
      .hold_payload           (fresh_group),
      .hold_leave             (hold_leave),
      .hold_leave_entry       (hold_leave_entry),
      .hold_leave_payload     (hold_leave_payload),
      .hold_parked            (hold_parked),
      .hold_read_entry        (read_entry),
      .hold_read_data         (read_data),
      .hold_read_poisoned     (read_poisoned),
      .hold_done_valid        (done_valid),
      .hold_done_entry        (done_entry),
      .hold_done_unpins       (done_unpins),
      .hold_done_after        (done_after),
      .hold_done_byte_en      (done_byte_en),
      .hold_done_data         (done_data),
      .hold_direct_unpin_valid(direct_unpin_valid),
      .hold_direct_unpin_entry(direct_unpin_entry),
      .hold_cache_rd_valid    (pipe_cache_rd_valid),
      .hold_cache_rd_req      (pipe_cache_rd_req),
      .cache_hold_rd_ready    (cache_pipe_rd_ready),
      .cache_hold_rd_rsp_valid(cache_pipe_rd_rsp_valid),
      .cache_hold_rd_rsp      (cache_pipe_rd_rsp),
      .hold_cache_wr_valid    (pipe_cache_wr_valid),
      .hold_cache_wr_req      (pipe_cache_wr_req),
      .cache_hold_wr_ready    (cache_pipe_wr_ready),
      .cache_hold_yield_valid (cache_pipe_yield_valid),
      .cache_hold_yield_addr  (cache_pipe_yield_addr),
      .hold_cache_unpin_valid (pipe_cache_unpin_valid),
      .hold_cache_unpin_entry (pipe_cache_unpin_entry),
      .hold_idle              (hold_idle)
  );

  // ===========================================================================
  // Stage shift
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[TEST_LAT-1:1], hold_leave};
    end
  end

  always_ff @(posedge clk) begin
    if (hold_leave) begin
      stage_q[1] <= issue_group;
    end
    for (int stage = 2; stage <= TEST_LAT; stage++) begin
      if (stage_valid_q[stage-1]) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Extraction stage: stored samples of each lane
  // ===========================================================================

  group_t                extract_group;
  words_t    [LANES-1:0] extract_depth;
  stencils_t [LANES-1:0] extract_stencil;
  logic      [LANES-1:0] extract_poisoned;

  assign extract_group = stage_q[ExtractStage];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      read_entry[slot] = extract_group.slot_entry[slot];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_extract
    assign extract_poisoned[lane] = (read_poisoned[3*lane] && extract_group.slot_used[3*lane])
                                 || (read_poisoned[3*lane+1] && extract_group.slot_used[3*lane+1])
                                 || (read_poisoned[3*lane+2] && extract_group.slot_used[3*lane+2]);

    wz_sample_unpack u_unpack (
        .unpack_format      (extract_group.quad[lane].format),
        .unpack_samples_log2(extract_group.quad[lane].samples_log2),
        .unpack_quad_idx    (extract_group.quad[lane].quad_idx),
        .unpack_depth_lines ({read_data[3*lane+1], read_data[3*lane]}),
        .unpack_stencil_line(read_data[3*lane+2]),
        .unpack_depth       (extract_depth[lane]),
        .unpack_stencil     (extract_stencil[lane])
    );
  end

  words_t    [LANES-1:0] test_stored_depth_q;
  stencils_t [LANES-1:0] test_stored_stencil_q;
  logic      [LANES-1:0] test_poisoned_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[ExtractStage]) begin
      test_stored_depth_q   <= extract_depth;
      test_stored_stencil_q <= extract_stencil;
      test_poisoned_q       <= extract_poisoned;
    end
  end

  // ===========================================================================
  // Test stage
  // ===========================================================================

  group_t                                   test_group;
  logic                                     test_valid;
  words_t    [LANES-1:0]                    test_depth;
  stencils_t [LANES-1:0]                    test_stencil;
  logic      [LANES-1:0][   QUAD_COV_W-1:0] test_pass;
  logic      [LANES-1:0][   QUAD_COV_W-1:0] test_depth_write;
  logic      [LANES-1:0][   QUAD_COV_W-1:0] test_stencil_write;
  stencils_t [LANES-1:0]                    test_new_stencil;
  words_t    [LANES-1:0]                    test_post_depth;
  stencils_t [LANES-1:0]                    test_post_stencil;
  logic      [LANES-1:0]                    test_tested;

  // Newest values of the quads tested in the previous cycle
  logic                                     recent_valid_q;
  logic      [LANES-1:0]                    recent_lane_q;
  logic      [LANES-1:0]                    recent_stencil_lane_q;
  logic      [LANES-1:0][CACHE_ENTRY_W-1:0] recent_entry_q;
  logic      [LANES-1:0][   QUAD_IDX_W-1:0] recent_quad_q;
  words_t    [LANES-1:0]                    recent_depth_q;
  stencils_t [LANES-1:0]                    recent_stencil_q;

  assign test_group = stage_q[TEST_LAT];
  assign test_valid = stage_valid_q[TEST_LAT];

  // The extraction of this group ran while the previous group was being tested, so a quad
  // tested one cycle earlier at the same position supplies the stored values instead. Its
  // stencil values count only when it read the stencil plane.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      test_depth[lane]   = test_stored_depth_q[lane];
      test_stencil[lane] = test_stored_stencil_q[lane];
      for (int older = 0; older < LANES; older++) begin
        if (recent_valid_q && recent_lane_q[older]
            && recent_entry_q[older] == test_group.quad[lane].cache_entry
            && recent_quad_q[older] == test_group.quad[lane].quad_idx) begin
          test_depth[lane] = recent_depth_q[older];
          if (recent_stencil_lane_q[older]) begin
            test_stencil[lane] = recent_stencil_q[older];
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_test
    logic tested;
    assign tested            = test_group.lines[lane] && !test_poisoned_q[lane];
    assign test_tested[lane] = tested;

    wz_ds_test u_ds_test (
        .ds_state         (front_all_draw_state[test_group.quad[lane].draw_idx]),
        .ds_format        (test_group.quad[lane].format),
        .ds_back_facing   (test_group.quad[lane].back_facing),
        .ds_update        (tested && test_group.update[lane]),
        .ds_safe_reject   (tested && test_group.reject[lane]),
        .ds_coverage      (test_group.quad[lane].coverage),
        .ds_incoming      (pipe_depth[lane]),
        .ds_stored_depth  (test_depth[lane]),
        .ds_stored_stencil(test_stencil[lane]),
        .ds_pass          (test_pass[lane]),
        .ds_depth_write   (test_depth_write[lane]),
        .ds_stencil_write (test_stencil_write[lane]),
        .ds_new_stencil   (test_new_stencil[lane])
    );
  end

  // Values after the update, for the next group and for the line
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int sample = 0; sample < QUAD_COV_W; sample ++) begin
        logic [SAMPLE_WORD_W-1:0] word;
        word = test_depth[lane][sample];
        if (test_depth_write[lane][sample]) begin
          word = (test_group.quad[lane].format == FMT_D24S8) ? {pipe_depth[lane][sample][31:8], word[7:0]}
                                                               : pipe_depth[lane][sample];
        end
        test_post_stencil[lane][sample] = test_stencil_write[lane][sample] ? test_new_stencil[lane][sample]
                                                                          : test_stencil[lane][sample];
        if (test_group.quad[lane].format == FMT_D24S8) begin
          word[7:0] = test_post_stencil[lane][sample];
        end
        test_post_depth[lane][sample] = word;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= 1'b0;
    end else begin
      recent_valid_q <= test_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (test_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        recent_lane_q[lane] <= test_group.lane_valid[lane] && test_tested[lane];
        // a quad without the stencil plane in its lines has no stencil values to pass on
        recent_stencil_lane_q[lane] <= test_group.quad[lane].format != FMT_D32FS8
                                    || test_group.slot_used[3*lane+2];
        recent_entry_q[lane] <= test_group.quad[lane].cache_entry;
        recent_quad_q[lane] <= test_group.quad[lane].quad_idx;
      end
      recent_depth_q   <= test_post_depth;
      recent_stencil_q <= test_post_stencil;
    end
  end

  // ===========================================================================
  // Line updates
  // ===========================================================================

  logic [Slots-1:0][LINE_BYTES-1:0] slot_byte_en;
  logic [Slots-1:0][    LINE_W-1:0] slot_data;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_pack
    wz_sample_pack u_pack (
        .pack_format         (test_group.quad[lane].format),
        .pack_samples_log2   (test_group.quad[lane].samples_log2),
        .pack_quad_idx       (test_group.quad[lane].quad_idx),
        .pack_depth          (test_post_depth[lane]),
        .pack_stencil        (test_post_stencil[lane]),
        .pack_depth_write    (test_depth_write[lane]),
        .pack_stencil_write  (test_stencil_write[lane]),
        .pack_depth_data     (slot_data[3*lane+1:3*lane]),
        .pack_depth_byte_en  (slot_byte_en[3*lane+1:3*lane]),
        .pack_stencil_data   (slot_data[3*lane+2]),
        .pack_stencil_byte_en(slot_byte_en[3*lane+2])
    );
  end

  // Lane 1 writes into the slot of the lane 0 line it shares
  always_comb begin
    done_valid   = '0;
    done_entry   = test_group.slot_entry;
    done_unpins  = '0;
    done_after   = '0;
    done_byte_en = slot_byte_en;
    done_data    = slot_data;
    for (int slot = 0; slot < Slots; slot++) begin
      done_valid[slot] = test_valid && test_group.slot_used[slot] && test_group.slot_primary[slot];
    end
    // The target slot is a loop constant, so each byte is one 2:1 mux rather than a write
    // at a computed slot
    for (int slot = 3; slot < Slots; slot++) begin
      for (int target = 0; target < Slots; target++) begin
        if (test_group.slot_used[slot] && !test_group.slot_primary[slot] &&
            test_group.slot_alias[slot] == SlotW'(target)) begin
          for (int byte_idx = 0; byte_idx < LINE_BYTES; byte_idx++) begin
            if (slot_byte_en[slot][byte_idx]) begin
              done_byte_en[target][byte_idx]   = 1'b1;
              done_data[target][byte_idx*8+:8] = slot_data[slot][byte_idx*8+:8];
            end
          end
        end
      end
    end
    // poisoned quads and quads without an update leave the lines as they are
    direct_unpin_valid = '0;
    direct_unpin_entry = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic unpin;
      unpin = test_valid && test_group.lane_valid[lane]
           && (test_group.unpin[lane] == UnpinAlways
               || (test_group.unpin[lane] == UnpinIfKilled && test_pass[lane] == '0));
      // The unpin rides on the first line and leaves only once the quad's other lines are
      // written too, because the tile may be evicted as soon as its pin count reaches zero.
      if (unpin && test_group.lines[lane]) begin
        done_unpins[test_group.slot_alias[3*lane]] = done_unpins[test_group.slot_alias[3*lane]] + 2'd1;
        for (int part = 1; part < 3; part++) begin
          if (test_group.slot_used[3*lane+part]) begin
            done_after[test_group.slot_alias[3*lane]][3*lane+part] = 1'b1;
          end
        end
      end else if (unpin) begin
        direct_unpin_valid[lane] = 1'b1;
        direct_unpin_entry[lane] = test_group.quad[lane].cache_entry;
      end
    end
  end

  // ===========================================================================
  // Outcome
  // ===========================================================================

  assign pipe_test_valid      = test_valid;
  assign pipe_test_lane_valid = test_valid ? test_group.lane_valid : '0;
  assign pipe_test_quad       = test_group.quad;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      pipe_test_line_poisoned[lane] = test_group.lines[lane] && test_poisoned_q[lane];
      pipe_test_pass[lane]          = test_pass[lane];
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign pipe_idle = hold_idle && (stage_valid_q == '0) && !recent_valid_q;

  logic unused_unpin_code;
  assign unused_unpin_code = ^{UnpinNever, extract_group.lane_valid};

endmodule
