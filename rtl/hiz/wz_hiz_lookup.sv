// =============================================================================
// wz_hiz_lookup.sv : HiZ request choice, tag compare and line allocation
// =============================================================================

module wz_hiz_lookup
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned LINES = 512,
    parameter int unsigned LINE_TAG_W = 17,
    parameter int unsigned PIN_W = 5
) (
    input logic                       clk,
    input logic                       rst_n,
    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Requests
    input  logic           front_hiz_desc_valid,
    output logic           hiz_front_desc_ready,
    input  wz_desc_t       front_hiz_desc,
    input  logic           cache_hiz_report_valid,
    output logic           hiz_cache_report_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // exact and running reports are applied alike
    input  wz_hiz_report_t cache_hiz_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           cache_hiz_poison_valid,
    output logic           hiz_cache_poison_ready,
    input  wz_hiz_poison_t cache_hiz_poison,
    input  logic           ttab_hiz_poison_valid,
    output logic           hiz_ttab_poison_ready,
    input  wz_hiz_poison_t ttab_hiz_poison,
    input  logic           walk_active,

    // Poison marks of held descriptors
    input  logic         mark_valid,
    input  wz_tile_ref_t mark_tile,
    output logic         ttab_intake_valid_q,
    output logic         cache_intake_valid_q,

    // Line state
    input logic [LINES-1:0]                     meta_valid_q,
    input logic [LINES-1:0][    LINE_TAG_W-1:0] meta_tag_q,
    input logic [LINES-1:0]                     meta_dirty_q,
    input logic [LINES-1:0][HIZ_LINE_TILES-1:0] meta_tile_valid_q,
    input logic [LINES-1:0]                     meta_filling_q,
    input logic [LINES-1:0]                     meta_evicting_q,
    input logic [LINES-1:0]                     meta_held_q,
    input logic [LINES-1:0][         PIN_W-1:0] meta_pins_q,
    input logic [LINES-1:0]                     meta_tag_lost,

    // Queue entry, fills and evictions
    input  logic                         queue_in_ready,
    output logic                         queue_push,
    output hiz_op_t                      queue_in,
    input  logic                         fill_alloc_ready,
    input  logic                         evict_in_ready,
    output logic                         l1_valid_q,
    output logic                         l2_valid_q,
    output hiz_op_t                      l2_op_q,
    output logic    [    LINE_TAG_W-1:0] l2_tag_q,
    output logic                         l2_alloc,
    output logic                         l2_refill,
    output logic                         l2_evict,
    output logic                         l2_pin,
    output logic                         l2_drop,
    output logic    [HIZ_LINE_MAX_W-1:0] alloc_line,
    output logic    [HIZ_LINE_MAX_W-1:0] evict_victim
);

  localparam int unsigned Sets = LINES / HIZ_WAYS;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned LineW = $clog2(LINES);
  localparam int unsigned TagW = LINE_TAG_W;
  localparam int unsigned Ways = HIZ_WAYS;

  function automatic logic [HIZ_LINE_MAX_W-1:0] line_of(input logic [HIZ_WAY_W-1:0] way,
                                                        input logic [SetW-1:0] set);
    return HIZ_LINE_MAX_W'({way, set});
  endfunction

  // ===========================================================================
  // L0: request choice, tile index
  // ===========================================================================

  hiz_op_t                        l1_op_q;
  logic        [TILE_INDEX_W-1:0] l1_index_q;
  logic                           l1_advance;
  logic                           l0_ready;
  logic                           l0_take;
  hiz_op_t                        l0_op;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts of a surface entry are read here
  wz_surface_t                    l0_surface;
  /* verilator lint_on UNUSEDSIGNAL */

  // No request is taken before the first cycle out of reset
  logic                           active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Poison intake, one request per port. A request waits here only while L0 is busy, so the
  // depth cache never waits on the descriptor output to hand over a poisoned tile.
  wz_hiz_poison_t ttab_intake_q;
  wz_hiz_poison_t cache_intake_q;
  logic           intake_held;
  logic           ttab_take;
  logic           cache_take;
  logic           ttab_direct;
  logic           cache_direct;
  logic           ttab_intake_load;
  logic           cache_intake_load;
  logic           ttab_intake_pop;
  logic           cache_intake_pop;

  assign l0_ready = active_q && !walk_active && (!l1_valid_q || l1_advance);

  assign hiz_ttab_poison_ready = active_q && !ttab_intake_valid_q;
  assign hiz_cache_poison_ready = active_q && !cache_intake_valid_q;
  assign ttab_take = ttab_hiz_poison_valid && hiz_ttab_poison_ready;
  assign cache_take = cache_hiz_poison_valid && hiz_cache_poison_ready;

  assign intake_held = ttab_intake_valid_q || cache_intake_valid_q;
  assign ttab_direct = l0_ready && !intake_held && ttab_take;
  assign cache_direct = l0_ready && !intake_held && !ttab_hiz_poison_valid && cache_take;

  assign hiz_cache_report_ready = l0_ready && !intake_held && !ttab_hiz_poison_valid && !cache_hiz_poison_valid;
  assign hiz_front_desc_ready   = l0_ready && !intake_held && !ttab_hiz_poison_valid && !cache_hiz_poison_valid &&
      !cache_hiz_report_valid;

  assign l0_take = l0_ready && (intake_held || ttab_hiz_poison_valid || cache_hiz_poison_valid ||
                                cache_hiz_report_valid || front_hiz_desc_valid);

  assign ttab_intake_pop = l0_ready && ttab_intake_valid_q;
  assign cache_intake_pop = l0_ready && !ttab_intake_valid_q && cache_intake_valid_q;
  assign ttab_intake_load = ttab_take && !ttab_direct;
  assign cache_intake_load = cache_take && !cache_direct;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ttab_intake_valid_q  <= 1'b0;
      cache_intake_valid_q <= 1'b0;
    end else begin
      if (ttab_intake_load) begin
        ttab_intake_valid_q <= 1'b1;
      end else if (ttab_intake_pop) begin
        ttab_intake_valid_q <= 1'b0;
      end
      if (cache_intake_load) begin
        cache_intake_valid_q <= 1'b1;
      end else if (cache_intake_pop) begin
        cache_intake_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ttab_intake_load) begin
      ttab_intake_q <= ttab_hiz_poison;
    end
    if (cache_intake_load) begin
      cache_intake_q <= cache_hiz_poison;
    end
  end

  // Held requests first, then the ports in their order
  always_comb begin
    l0_op = '0;
    if (ttab_intake_valid_q) begin
      l0_op.kind          = OP_POISON;
      l0_op.tile          = ttab_intake_q.tile;
      l0_op.desc.draw_idx = ttab_intake_q.draw_idx;
    end else if (cache_intake_valid_q) begin
      l0_op.kind          = OP_POISON;
      l0_op.tile          = cache_intake_q.tile;
      l0_op.desc.draw_idx = cache_intake_q.draw_idx;
    end else if (ttab_hiz_poison_valid) begin
      l0_op.kind          = OP_POISON;
      l0_op.tile          = ttab_hiz_poison.tile;
      l0_op.desc.draw_idx = ttab_hiz_poison.draw_idx;
    end else if (cache_hiz_poison_valid) begin
      l0_op.kind          = OP_POISON;
      l0_op.tile          = cache_hiz_poison.tile;
      l0_op.desc.draw_idx = cache_hiz_poison.draw_idx;
    end else if (cache_hiz_report_valid) begin
      l0_op.kind            = OP_REPORT;
      l0_op.tile            = cache_hiz_report.tile;
      l0_op.report_range.lo = cache_hiz_report.range_lo;
      l0_op.report_range.hi = cache_hiz_report.range_hi;
      l0_op.report_seq      = cache_hiz_report.seq;
    end else begin
      l0_op.kind         = front_hiz_desc.is_marker ? OP_MARKER : OP_DESC;
      l0_op.desc         = front_hiz_desc;
      l0_op.tile.surface = front_hiz_desc.surface;
      l0_op.tile.tile_x  = front_hiz_desc.tile_x;
      l0_op.tile.tile_y  = front_hiz_desc.tile_y;
    end
  end

  assign l0_surface = front_all_surface[l0_op.tile.surface];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
    end else if (l0_take) begin
      l1_valid_q <= 1'b1;
    end else if (l1_advance) begin
      l1_valid_q <= 1'b0;
    end
  end

  // A descriptor's poisoned bit is its mark until S4. No descriptor enters in a cycle that
  // takes a depth-cache poison request, so L0 needs no compare.
  logic l1_mark;
  logic l2_mark;

  assign l1_mark = op_marked(l1_op_q, mark_valid, mark_tile);
  assign l2_mark = op_marked(l2_op_q, mark_valid, mark_tile);

  always_ff @(posedge clk) begin
    if (l0_take) begin
      l1_op_q <= l0_op;
      l1_index_q <= tile_index(
          l0_op.tile.tile_x, l0_op.tile.tile_y, l0_surface.tiles_x_log2, l0_surface.tiles_y_log2
      );
    end else if (l1_mark) begin
      l1_op_q.desc.poisoned <= 1'b1;
    end
  end

  // ===========================================================================
  // L1: tag compare
  // ===========================================================================

  logic [SetW-1:0] l1_set;
  logic [TagW-1:0] l1_tag;
  logic [Ways-1:0] l1_match;
  logic            l2_done;

  assign l1_set = l1_index_q[HIZ_SLOT_W+:SetW];
  assign l1_tag = {l1_op_q.tile.surface, l1_index_q[TILE_INDEX_W-1:HIZ_SLOT_W+SetW]};

  for (genvar w = 0; w < Ways; w++) begin : g_compare
    assign l1_match[w] = meta_tag_q[{HIZ_WAY_W'(w), l1_set}] == l1_tag;
  end

  assign l1_advance = l1_valid_q && (!l2_valid_q || l2_done);

  logic [SetW-1:0] l2_set_q;
  logic [Ways-1:0] l2_match_q;
  logic [Ways-1:0] match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid_q <= 1'b0;
    end else if (l1_advance) begin
      l2_valid_q <= 1'b1;
    end else if (l2_done) begin
      l2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_advance) begin
      l2_op_q               <= l1_op_q;
      l2_op_q.slot          <= l1_index_q[HIZ_SLOT_W-1:0];
      l2_op_q.line_index    <= l1_index_q[TILE_INDEX_W-1:HIZ_SLOT_W];
      l2_op_q.desc.poisoned <= l1_op_q.desc.poisoned || l1_mark;
      l2_set_q              <= l1_set;
      l2_tag_q              <= l1_tag;
      l2_match_q            <= l1_match;
    end else if (l2_valid_q) begin
      l2_match_q <= match;
      if (l2_mark) begin
        l2_op_q.desc.poisoned <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // L2: hit, allocation and queue entry
  // ===========================================================================

  logic                      last_alloc_q;
  logic [          SetW-1:0] last_alloc_set_q;
  logic [     HIZ_WAY_W-1:0] last_alloc_way_q;
  logic [          Ways-1:0] way_valid;
  logic [          Ways-1:0] way_dirty;
  logic [          Ways-1:0] way_eligible;
  logic [          Ways-1:0] way_evicting;
  logic [          Ways-1:0] way_lost;
  logic                      hit;
  logic [     HIZ_WAY_W-1:0] hit_way;
  logic [HIZ_LINE_MAX_W-1:0] hit_line;
  logic                      hit_tile_valid;
  logic                      hit_filling;

  always_comb begin
    match = l2_match_q;
    if (last_alloc_q && last_alloc_set_q == l2_set_q) begin
      match[last_alloc_way_q] = (meta_tag_q[{last_alloc_way_q, l2_set_q}] == l2_tag_q);
    end
    for (int w = 0; w < Ways; w++) begin
      way_valid[w] = meta_valid_q[{HIZ_WAY_W'(w), l2_set_q}];
      way_lost[w] = meta_tag_lost[{HIZ_WAY_W'(w), l2_set_q}];
      way_dirty[w] = meta_dirty_q[{HIZ_WAY_W'(w), l2_set_q}] && !way_lost[w];
      way_evicting[w] = meta_evicting_q[{HIZ_WAY_W'(w), l2_set_q}];
      way_eligible[w] = (meta_pins_q[{HIZ_WAY_W'(w), l2_set_q}] == '0) && !meta_filling_q[{HIZ_WAY_W'(w), l2_set_q}] &&
          !way_evicting[w] && !meta_held_q[{HIZ_WAY_W'(w), l2_set_q}];
    end
    hit     = 1'b0;
    hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (match[w] && way_valid[w] && !way_lost[w]) begin
        hit     = 1'b1;
        hit_way = HIZ_WAY_W'(w);
      end
    end
  end

  assign hit_line       = line_of(hit_way, l2_set_q);
  assign hit_tile_valid = meta_tile_valid_q[hit_line[LineW-1:0]][l2_op_q.slot];
  assign hit_filling    = meta_filling_q[hit_line[LineW-1:0]];

  // Victim: a free way, else a clean one, else write a dirty one back first. A line kept after
  // a failed write is written again only when no other way can be freed, so a set of kept
  // lines cannot stop the lookup.
  logic                                free_found;
  logic [HIZ_WAY_W-1:0]                free_way;
  logic                                clean_found;
  logic [HIZ_WAY_W-1:0]                clean_way;
  logic                                dirty_found;
  logic [HIZ_WAY_W-1:0]                dirty_way;
  logic                                kept_found;
  logic [HIZ_WAY_W-1:0]                kept_way;
  logic [     Ways-1:0]                way_kept;
  logic [     Sets-1:0][HIZ_WAY_W-1:0] rotate_q;

  always_comb begin
    free_found  = 1'b0;
    free_way    = '0;
    clean_found = 1'b0;
    clean_way   = '0;
    dirty_found = 1'b0;
    dirty_way   = '0;
    kept_found  = 1'b0;
    kept_way    = '0;
    for (int w = 0; w < Ways; w++) begin
      way_kept[w] = way_valid[w] && way_dirty[w] && meta_held_q[{HIZ_WAY_W'(w), l2_set_q}] &&
          (meta_pins_q[{HIZ_WAY_W'(w), l2_set_q}] == '0) && !meta_filling_q[{HIZ_WAY_W'(w), l2_set_q}] &&
          !way_evicting[w];
    end
    for (int k = Ways - 1; k >= 0; k--) begin
      logic [HIZ_WAY_W-1:0] w;
      w = HIZ_WAY_W'(k) + rotate_q[l2_set_q];
      if (!way_valid[w]) begin
        free_found = 1'b1;
        free_way   = w;
      end
      if (way_valid[w] && way_eligible[w] && !way_dirty[w]) begin
        clean_found = 1'b1;
        clean_way   = w;
      end
      if (way_valid[w] && way_eligible[w] && way_dirty[w]) begin
        dirty_found = 1'b1;
        dirty_way   = w;
      end
      if (way_kept[w]) begin
        kept_found = 1'b1;
        kept_way   = w;
      end
    end
  end

  logic                 needs_line;
  logic [HIZ_WAY_W-1:0] l2_alloc_way;

  assign needs_line = (l2_op_q.kind == OP_DESC) || (l2_op_q.kind == OP_POISON);

  always_comb begin
    l2_done       = 1'b0;
    l2_alloc      = 1'b0;
    l2_alloc_way  = free_found ? free_way : clean_way;
    l2_refill     = 1'b0;
    l2_evict      = 1'b0;
    l2_pin        = 1'b0;
    l2_drop       = 1'b0;
    queue_push    = 1'b0;
    queue_in      = l2_op_q;
    queue_in.line = hit_line;
    if (l2_valid_q) begin
      if (l2_op_q.kind == OP_MARKER) begin
        queue_push = queue_in_ready;
        l2_done    = queue_in_ready;
      end else if (l2_op_q.kind == OP_REPORT) begin
        // A report for a tile that is not resident meets a record with no writer number
        if (hit && hit_tile_valid) begin
          queue_push = queue_in_ready;
          l2_pin     = queue_in_ready;
          l2_done    = queue_in_ready;
        end else begin
          l2_drop = 1'b1;
          l2_done = 1'b1;
        end
      end else if (needs_line && hit) begin
        if (!hit_tile_valid && !hit_filling) begin
          l2_refill  = queue_in_ready && fill_alloc_ready;
          queue_push = l2_refill;
        end else begin
          queue_push = queue_in_ready;
        end
        l2_pin  = queue_push;
        l2_done = queue_push;
      end else if (needs_line) begin
        if (free_found || clean_found) begin
          l2_alloc      = queue_in_ready && fill_alloc_ready;
          queue_in.line = line_of(l2_alloc_way, l2_set_q);
          queue_push    = l2_alloc;
          l2_pin        = l2_alloc;
          l2_done       = l2_alloc;
        end else begin
          l2_evict = (dirty_found || kept_found) && (way_evicting == '0) && evict_in_ready;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_alloc_q <= 1'b0;
      rotate_q     <= '0;
    end else begin
      last_alloc_q <= l2_alloc;
      if (l2_alloc) begin
        rotate_q[l2_set_q] <= rotate_q[l2_set_q] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (l2_alloc) begin
      last_alloc_set_q <= l2_set_q;
      last_alloc_way_q <= l2_alloc_way;
    end
  end

  assign alloc_line   = line_of(l2_alloc_way, l2_set_q);
  assign evict_victim = line_of(dirty_found ? dirty_way : kept_way, l2_set_q);

endmodule
