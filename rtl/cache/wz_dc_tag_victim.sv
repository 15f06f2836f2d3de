// =============================================================================
// wz_dc_tag_victim.sv : Depth cache victim, flush and clear selection
// =============================================================================

module wz_dc_tag_victim
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned ENTRIES    = 128,
    parameter int unsigned KEY_W      = SURF_IDX_W + 2 * TILE_COORD_W,
    parameter int unsigned EVICT_LEAD = ENTRIES / 4
) (
    input logic clk,
    input logic rst_n,

    // Entry view
    input logic       [ENTRIES-1:0]                 ent_free,
    input logic       [ENTRIES-1:0]                 ent_resident,
    input logic       [ENTRIES-1:0]                 ent_filling,
    input logic       [ENTRIES-1:0]                 ent_writing,
    input logic       [ENTRIES-1:0]                 ent_idle,
    input logic       [ENTRIES-1:0]                 ent_busy,
    input logic       [ENTRIES-1:0]                 ent_queued,
    input logic       [ENTRIES-1:0]                 ent_poisoned,
    input logic       [ENTRIES-1:0]                 ent_dirty,
    input logic       [ENTRIES-1:0][   DIRTY_W-1:0] ent_dirty_lines,
    input logic       [ENTRIES-1:0]                 ent_raw_in_memory,
    input logic       [ENTRIES-1:0]                 ent_has_seq,
    input logic       [ENTRIES-1:0]                 ent_notify_pending,
    input logic       [ENTRIES-1:0]                 ent_kept,
    input logic       [ENTRIES-1:0]                 ent_leaving,
    input logic       [ENTRIES-1:0][     KEY_W-1:0] ent_name,
    input wz_format_e [ENTRIES-1:0]                 ent_format,
    input logic       [ENTRIES-1:0][           1:0] ent_samples,
    input logic       [ENTRIES-1:0][DRAW_IDX_W-1:0] ent_draw,

    // Unit demand of the tag stage
    input logic       s2_wants_units,
    input logic [2:0] s2_need_units,
    input logic       s2_wants_entry,
    input logic       alloc_take,
    input logic       units_tags_returned_valid,
    input logic [2:0] units_tags_returned_count,
    input logic [2:0] units_tags_released_count,

    // Write-back engine
    output logic                              tags_evict_push,
    output dc_evict_job_t                     tags_evict_job,
    input  logic                              evict_tags_room,
    input  logic                              evict_tags_units_free_valid,
    input  logic          [CACHE_ENTRY_W-1:0] evict_tags_units_free_entry,
    input  logic                              evict_tags_done_valid,
    output logic                              tags_evict_done_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // smaller caches use the low entry bits only
    input  logic          [CACHE_ENTRY_W-1:0] evict_tags_done_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              evict_tags_done_drop,
    input  logic                              evict_tags_idle,
    input  logic                              evict_writing,
    input  logic                              report_idle,

    // Unit return
    output logic                     tags_units_free_valid,
    output logic [CACHE_ENTRY_W-1:0] tags_units_free_entry,
    output logic [              2:0] tags_units_free_count,

    // Entry changes
    output logic                       victim_wb,
    output logic                       victim_drop,
    output logic [$clog2(ENTRIES)-1:0] victim_entry,
    output logic                       victim_done,
    output logic [        ENTRIES-1:0] victim_leave,
    output logic                       victim_keep,

    // Flush, fast clear and surface invalidate
    input  logic                           ctrl_cache_flush_req,
    input  logic                           ctrl_cache_flush_inval,
    output logic                           cache_ctrl_flush_done,
    input  logic                           front_cache_clear_valid,
    output logic                           cache_front_clear_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the clear value is the tile table's concern
    input  wz_clear_cmd_t                  front_cache_clear,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           cache_front_clear_done,
    input  logic                           front_cache_surf_inval_valid,
    input  logic          [SURF_IDX_W-1:0] front_cache_surf_inval_idx,
    output logic                           cache_front_surf_inval_done,

    output logic victim_chk_clear_pinned,
    output logic victim_idle
);

  localparam int unsigned EntryW = $clog2(ENTRIES);
  localparam int unsigned UnitCountW = $clog2(ENTRIES + 1) + 1;
  localparam int unsigned LeaveCountW = $clog2(ENTRIES + 1) + 1;

  typedef enum logic [2:0] {
    PICK_NONE   = 3'd0,
    PICK_FLUSH  = 3'd1,
    PICK_INVAL  = 3'd2,
    PICK_EVICT  = 3'd3,
    PICK_CLEAR  = 3'd4,
    PICK_POISON = 3'd5
  } pick_mode_e;

  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Candidates
  // ===========================================================================

  logic                          flush_q;
  logic                          flush_inval_q;
  logic                          inval_q;
  logic       [  SURF_IDX_W-1:0] inval_idx_q;
  logic                          clear_q;
  logic                          clear_go_q;
  logic       [  SURF_IDX_W-1:0] clear_surface_q;
  logic       [TILE_COORD_W-1:0] clear_x0_q;
  logic       [TILE_COORD_W-1:0] clear_y0_q;
  logic       [TILE_COORD_W-1:0] clear_x1_q;
  logic       [TILE_COORD_W-1:0] clear_y1_q;
  pick_mode_e                    mode;
  pick_mode_e                    mode_q;
  logic       [     ENTRIES-1:0] cand_q;
  logic       [     ENTRIES-1:0] cand_next;
  logic       [     ENTRIES-1:0] evictable;
  logic       [     ENTRIES-1:0] flush_left;
  logic       [     ENTRIES-1:0] clear_left;
  logic       [     ENTRIES-1:0] inval_left;
  logic       [      EntryW-1:0] rr_ptr_q;
  logic                          pick_valid;
  logic       [      EntryW-1:0] pick;
  logic                          pick_ok;
  logic                          pick_wb;
  logic                          pick_drop;
  logic                          need_evict_q;
  logic                          need_entry_q;
  logic       [  UnitCountW-1:0] free_units_q;
  logic       [  UnitCountW-1:0] pending_units_q;
  logic                          done_accept;
  logic       [     ENTRIES-1:0] picked_onehot;

  function automatic logic in_clear_rect(input logic [KEY_W-1:0] name);
    logic [TILE_COORD_W-1:0] x;
    logic [TILE_COORD_W-1:0] y;
    x = name[2*TILE_COORD_W-1-:TILE_COORD_W];
    y = name[TILE_COORD_W-1:0];
    return clear_q && (name[KEY_W-1-:SURF_IDX_W] == clear_surface_q) && (x >= clear_x0_q) && (x <= clear_x1_q) &&
        (y >= clear_y0_q) && (y <= clear_y1_q);
  endfunction

  for (genvar e = 0; e < ENTRIES; e++) begin : g_cand
    assign evictable[e] = ent_resident[e] && ent_idle[e] && !ent_notify_pending[e];
    assign flush_left[e] = flush_inval_q ? !ent_free[e] : (ent_resident[e] && ent_dirty[e] && !ent_poisoned[e]);
    assign clear_left[e] = !ent_free[e] && in_clear_rect(ent_name[e]);
    assign inval_left[e] = !ent_free[e] && (ent_name[e][KEY_W-1-:SURF_IDX_W] == inval_idx_q);
  end

  always_comb begin
    if (flush_q) begin
      mode = PICK_FLUSH;
    end else if (inval_q) begin
      mode = PICK_INVAL;
    end else if (clear_q) begin
      mode = clear_go_q ? PICK_CLEAR : PICK_NONE;
    end else if (|(evictable & ent_poisoned)) begin
      mode = PICK_POISON;
    end else if (need_evict_q || need_entry_q) begin
      mode = PICK_EVICT;
    end else begin
      mode = PICK_NONE;
    end
  end

  always_comb begin
    case (mode)
      PICK_FLUSH:  cand_next = evictable & flush_left;
      PICK_INVAL:  cand_next = evictable & inval_left;
      PICK_CLEAR:  cand_next = evictable & clear_left;
      PICK_POISON: cand_next = evictable & ent_poisoned;
      PICK_EVICT:  cand_next = evictable;
      default:     cand_next = '0;
    endcase
    cand_next = cand_next & ~picked_onehot;
  end

  // Round-robin pick from the registered candidates
  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (cand_q[e]) begin
        pick_valid = 1'b1;
        pick       = EntryW'(e);
      end
    end
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (cand_q[e] && (EntryW'(e) >= rr_ptr_q)) begin
        pick = EntryW'(e);
      end
    end
  end

  // Recheck at the picked entry, because the candidates are a cycle old
  always_comb begin
    pick_ok = pick_valid && (mode == mode_q) && (mode != PICK_NONE) && evictable[pick];
    if (mode == PICK_FLUSH) begin
      pick_ok = pick_ok && flush_left[pick];
    end
    if (mode == PICK_INVAL) begin
      pick_ok = pick_ok && inval_left[pick];
    end
    if (mode == PICK_CLEAR) begin
      pick_ok = pick_ok && clear_left[pick];
    end
    if (mode == PICK_POISON) begin
      pick_ok = pick_ok && ent_poisoned[pick];
    end
    // A fast clear and an invalidating flush drop dirty tiles too
    if (mode == PICK_CLEAR || (mode == PICK_FLUSH && flush_inval_q)) begin
      pick_wb   = 1'b0;
      pick_drop = pick_ok && !evict_tags_units_free_valid;
    end else begin
      // A clean tile is evicted through the encoder too, so that its exact range is reported. One
      // without a reference number would send no report, so it is dropped at once.
      pick_wb = pick_ok && (ent_dirty[pick] || (mode == PICK_EVICT && ent_has_seq[pick])) && !ent_poisoned[pick] &&
          evict_tags_room;
      pick_drop = pick_ok && (ent_poisoned[pick] || (!ent_dirty[pick] && !(mode == PICK_EVICT && ent_has_seq[pick])))
          && (mode != PICK_FLUSH) && !evict_tags_units_free_valid;
    end
  end

  always_comb begin
    picked_onehot = '0;
    if (pick_wb || pick_drop) begin
      picked_onehot[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q   <= '0;
      mode_q   <= PICK_NONE;
      rr_ptr_q <= '0;
    end else begin
      cand_q <= cand_next;
      mode_q <= mode;
      if (pick_wb || pick_drop) begin
        rr_ptr_q <= pick + 1'b1;
      end
    end
  end

  assign victim_wb = pick_wb;
  assign victim_drop = pick_drop;
  assign victim_entry = pick;

  // A poisoned tile dropped by a clear or a surface invalidate is not kept, because later
  // packets of its tile are no longer poisoned
  assign victim_keep = pick_drop && (mode != PICK_CLEAR) && (mode != PICK_INVAL);

  // ===========================================================================
  // Write-back jobs and completion
  // ===========================================================================

  assign tags_evict_push                  = pick_wb;
  assign tags_evict_job.tile.entry        = CACHE_ENTRY_W'(pick);
  assign tags_evict_job.tile.surface      = ent_name[pick][KEY_W-1-:SURF_IDX_W];
  assign tags_evict_job.tile.tile_x       = ent_name[pick][2*TILE_COORD_W-1-:TILE_COORD_W];
  assign tags_evict_job.tile.tile_y       = ent_name[pick][TILE_COORD_W-1:0];
  assign tags_evict_job.tile.format       = ent_format[pick];
  assign tags_evict_job.tile.samples_log2 = ent_samples[pick];
  assign tags_evict_job.tile.draw_idx     = ent_draw[pick];
  assign tags_evict_job.drop              = (mode != PICK_FLUSH);
  assign tags_evict_job.dirty             = ent_dirty_lines[pick];
  assign tags_evict_job.raw_in_memory     = ent_raw_in_memory[pick];

  // A finished record is taken at once, and a poisoned tile keeps its tag until its HiZ
  // request is out, so no record waits behind the notifications of another
  assign tags_evict_done_ready = 1'b1;
  assign done_accept = evict_tags_done_valid && tags_evict_done_ready;
  assign victim_done = done_accept;

  always_comb begin
    victim_leave = '0;
    if (done_accept && evict_tags_done_drop) begin
      victim_leave[evict_tags_done_entry[EntryW-1:0]] = 1'b1;
    end
    if (pick_drop) begin
      victim_leave[pick] = 1'b1;
    end
  end

  // A written-back tile returns its units before its entry leaves, and takes the port first
  assign tags_units_free_valid = evict_tags_units_free_valid || pick_drop;
  assign tags_units_free_entry = evict_tags_units_free_valid ? evict_tags_units_free_entry : CACHE_ENTRY_W'(pick);

  // ===========================================================================
  // Unit accounting for the eviction trigger
  // ===========================================================================

  logic [2:0] pick_units;

  assign pick_units = tile_units(ent_format[pick], ent_samples[pick]);

  assign tags_units_free_count = evict_tags_units_free_valid ? tile_units(
      ent_format[evict_tags_units_free_entry[EntryW-1:0]],
      ent_samples[evict_tags_units_free_entry[EntryW-1:0]]
  ) : pick_units;

  // ===========================================================================
  // Eviction lead for a packet short of an entry
  // ===========================================================================

  // An evicted entry is free only at its write response, so while the head waits for an
  // entry up to EVICT_LEAD evictions are kept in flight. The count of entries on their way
  // out is a cycle old, and the picks of that cycle and of this one are added to it.
  logic [LeaveCountW-1:0] leave_count_q;
  logic                   picked_q;
  logic [LeaveCountW-1:0] lead_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_count_q <= '0;
      picked_q      <= 1'b0;
    end else begin
      leave_count_q <= LeaveCountW'($countones(ent_leaving));
      picked_q      <= pick_wb || pick_drop;
    end
  end

  assign lead_count = leave_count_q + LeaveCountW'(picked_q) + LeaveCountW'(pick_wb || pick_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_units_q    <= UnitCountW'(ENTRIES);
      pending_units_q <= '0;
      need_evict_q    <= 1'b0;
      need_entry_q    <= 1'b0;
    end else begin
      free_units_q <= free_units_q - (alloc_take ? UnitCountW'(s2_need_units) : '0) +
          (units_tags_returned_valid ? UnitCountW'(units_tags_returned_count) : '0);
      // Units lost to a bad map word leave the pending count without reaching the free count
      pending_units_q <= pending_units_q +
          (((pick_wb && mode != PICK_FLUSH) || pick_drop) ? UnitCountW'(pick_units) : '0) -
          (units_tags_returned_valid ? UnitCountW'(units_tags_released_count) : '0);
      need_evict_q <= s2_wants_units && ((free_units_q + pending_units_q) < UnitCountW'(s2_need_units));
      need_entry_q <= s2_wants_entry && (lead_count < LeaveCountW'(EVICT_LEAD));
    end
  end

  // ===========================================================================
  // Flush, invalidate and fast clear
  // ===========================================================================

  logic flush_finish;
  logic inval_finish;
  logic clear_finish;

  logic [ENTRIES-1:0] clear_kept;
  logic [ENTRIES-1:0] inval_kept;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_kept
    assign clear_kept[e] = ent_kept[e] && in_clear_rect(ent_name[e]);
    assign inval_kept[e] = ent_kept[e] && (ent_name[e][KEY_W-1-:SURF_IDX_W] == inval_idx_q);
  end

  // Commands finish only once the kept tags they cover stop matching
  assign flush_finish = flush_q && !(|(flush_left | ent_writing | ent_kept)) && evict_tags_idle &&
      !evict_tags_done_valid && !tags_units_free_valid;
  assign inval_finish = !flush_q && inval_q && !(|(inval_left | inval_kept)) && evict_tags_idle &&
      !evict_tags_done_valid;

  // A fast clear waits for write-backs and range reports before it drops anything
  assign cache_front_clear_ready = out_of_reset_q && !clear_q;
  assign clear_finish = clear_q && clear_go_q && (mode == PICK_CLEAR) && !(|(clear_left | clear_kept)) &&
      !tags_units_free_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q                <= 1'b0;
      clear_go_q             <= 1'b0;
      cache_front_clear_done <= 1'b0;
    end else begin
      cache_front_clear_done <= clear_finish;
      if (front_cache_clear_valid && cache_front_clear_ready) begin
        clear_q    <= 1'b1;
        clear_go_q <= 1'b0;
      end else if (clear_finish) begin
        clear_q    <= 1'b0;
        clear_go_q <= 1'b0;
      end else if (clear_q && !evict_writing && report_idle && !(|ent_writing)) begin
        clear_go_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (front_cache_clear_valid && cache_front_clear_ready) begin
      clear_surface_q <= front_cache_clear.surface;
      clear_x0_q      <= front_cache_clear.x0;
      clear_y0_q      <= front_cache_clear.y0;
      clear_x1_q      <= front_cache_clear.x1;
      clear_y1_q      <= front_cache_clear.y1;
    end
  end

  // Late updates of packets before the clear can still pin a tile of its rectangle, and the
  // clear waits for them. No such packet can still be queued or wait for a fill.
  always_comb begin
    victim_chk_clear_pinned = (mode == PICK_CLEAR) && pick_drop && (ent_busy[pick] || !ent_resident[pick]);
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (clear_left[e] && (ent_queued[e] || ent_filling[e])) begin
        victim_chk_clear_pinned = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q                     <= 1'b0;
      flush_inval_q               <= 1'b0;
      inval_q                     <= 1'b0;
      inval_idx_q                 <= '0;
      cache_ctrl_flush_done       <= 1'b0;
      cache_front_surf_inval_done <= 1'b0;
    end else begin
      cache_ctrl_flush_done       <= flush_finish;
      cache_front_surf_inval_done <= inval_finish;
      if (ctrl_cache_flush_req && !flush_q) begin
        flush_q       <= 1'b1;
        flush_inval_q <= ctrl_cache_flush_inval;
      end else if (flush_finish) begin
        flush_q       <= 1'b0;
        flush_inval_q <= 1'b0;
      end
      if (front_cache_surf_inval_valid) begin
        inval_q     <= 1'b1;
        inval_idx_q <= front_cache_surf_inval_idx;
      end else if (inval_finish) begin
        inval_q <= 1'b0;
      end
    end
  end

  assign victim_idle = !flush_q && !inval_q && !clear_q;

endmodule
