// =============================================================================
// wz_ttab_tags.sv : Tile-table tag compare, victim choice and misses
// =============================================================================

module wz_ttab_tags
  import wz_pkg::*;
  import wz_ttab_pkg::*;
#(
    parameter bit CACHE_IN_ORDER = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Line state
    input ttab_line_state_e [TTAB_LINES-1:0]                   line_state_q,
    input logic             [TTAB_LINES-1:0][  SURF_IDX_W-1:0] line_surface_q,
    input logic             [TTAB_LINES-1:0][TTAB_BLOCK_W-1:0] line_block_q,
    input logic             [TTAB_LINES-1:0]                   line_dirty_q,
    input logic             [TTAB_LINES-1:0]                   line_pinned_q,
    input logic             [TTAB_LINES-1:0][             5:0] line_poison_tile_q,

    // Tile index stage
    input  logic                             s1_valid_q,
    input  ttab_request_t                    s1_request_q,
    input  logic          [TTAB_BLOCK_W-1:0] s1_block_q,
    input  logic          [             5:0] s1_tile_q,
    output logic                             s1_ready,

    // Parked requests
    input  logic                             park_room,
    input  logic                             park_push,
    input  logic                             park_pop,
    input  logic                             park_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the head's miss arrives through park_miss
    input  ttab_park_t                       park_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             park_has_miss,
    input  logic       [    TTAB_MISS_W-1:0] park_miss,
    input  logic       [TTAB_PARK_CNT_W-1:0] park_count,
    input  logic                             parked_line_match,
    input  logic       [TTAB_PARK_CNT_W-1:0] cache_parked_q,
    output logic                             park_target_valid,
    output logic       [    TTAB_MISS_W-1:0] park_target,

    // Misses in flight
    input  logic [TTAB_MISSES-1:0]                   miss_active,
    input  logic [TTAB_MISSES-1:0]                   miss_failed,
    input  logic [TTAB_MISSES-1:0]                   miss_retry,
    input  logic [TTAB_MISSES-1:0][ TTAB_LINE_W-1:0] miss_line,
    input  logic [TTAB_MISSES-1:0][  SURF_IDX_W-1:0] miss_surface,
    input  logic [TTAB_MISSES-1:0][TTAB_BLOCK_W-1:0] miss_block,
    output logic                                     miss_alloc_valid,
    output logic                                     miss_alloc_evict,
    output logic                                     miss_alloc_refill,
    output logic [TTAB_LINE_W-1:0]                   miss_alloc_line,
    output logic [TTAB_MISS_W-1:0]                   miss_alloc_idx,
    output logic                                     miss_park_valid,
    output logic [TTAB_MISS_W-1:0]                   miss_park_idx,
    output logic                                     miss_leave_valid,
    output logic [TTAB_MISS_W-1:0]                   miss_leave_idx,

    // Room and holds from the rest of the table
    input logic                   s3_valid_q,
    input logic [TTAB_LINE_W-1:0] s3_line_q,
    input logic                   wb_ram_read,
    input logic                   freeze,
    input logic                   walk_hold,
    input logic                   fault_room,
    input logic                   raw_room,
    input logic                   job_ready,

    // Request stage
    output logic                             s2_valid_q,
    output ttab_request_t                    s2_request_q,
    output logic          [TTAB_BLOCK_W-1:0] s2_block_q,
    output logic          [             5:0] s2_tile_q,
    output logic                             s2_replay_q,
    output logic                             s2_advance,
    output logic                             s2_park,
    output logic                             s2_leave,
    output logic                             s2_load_replay,
    output ttab_op_e                         s2_op,
    output logic          [ TTAB_LINE_W-1:0] s2_line,
    output logic                             hit,
    output logic          [ TTAB_LINE_W-1:0] hit_line,
    output logic          [ TTAB_LINE_W-1:0] victim_line,
    output logic                             start_fill,
    output logic                             start_refill,
    output logic                             start_evict,
    output logic                             clear_claim
);

  localparam int unsigned Ways = TTAB_WAYS;
  localparam int unsigned WayW = TTAB_WAY_W;
  localparam int unsigned SetW = TTAB_SET_W;
  localparam int unsigned LineW = TTAB_LINE_W;
  localparam int unsigned Misses = TTAB_MISSES;
  localparam int unsigned MissW = TTAB_MISS_W;
  localparam int unsigned CountW = TTAB_PARK_CNT_W;

  logic                          s2_has_miss_q;
  logic             [ MissW-1:0] s2_miss_q;
  logic             [  SetW-1:0] s2_set;
  logic                          s2_free;
  logic                          s2_load_new;

  logic             [  Ways-1:0] way_match;
  logic             [  WayW-1:0] hit_way;
  ttab_line_state_e              hit_state;
  logic                          hazard;
  logic                          victim_found;
  logic             [  WayW-1:0] victim_way;
  logic                          victim_dirty;

  logic             [Misses-1:0] miss_match;
  logic                          wait_any;
  logic             [ MissW-1:0] wait_idx;
  logic                          own_failed;
  logic                          poison_tile;
  logic                          ordered_wait;
  logic                          mask_full;
  logic                          materialize;

  assign s2_set = s2_block_q[SetW-1:0];
  assign materialize = s2_request_q.materialize;

  // ===========================================================================
  // Tag compare
  // ===========================================================================

  always_comb begin
    hit     = 1'b0;
    hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      logic [LineW-1:0] line;
      line = {s2_set, WayW'(w)};
      way_match[w] = (line_state_q[line] != LINE_INVALID) && (line_surface_q[line] == s2_request_q.tile.surface) &&
          (line_block_q[line] == s2_block_q);
      if (way_match[w]) begin
        hit     = 1'b1;
        hit_way = WayW'(w);
      end
    end
  end

  assign hit_line  = {s2_set, hit_way};
  assign hit_state = line_state_q[hit_line];
  assign hazard    = s3_valid_q && (s3_line_q == hit_line);

  // Misses of the same line, other than the one a replayed request waited on
  always_comb begin
    wait_any = 1'b0;
    wait_idx = '0;
    for (int m = Misses - 1; m >= 0; m--) begin
      miss_match[m] = miss_active[m] && (miss_surface[m] == s2_request_q.tile.surface) && (miss_block[m] == s2_block_q) &&
          !(s2_has_miss_q && s2_miss_q == MissW'(m));
      if (miss_match[m]) begin
        wait_any = 1'b1;
        wait_idx = MissW'(m);
      end
    end
  end

  assign own_failed = s2_has_miss_q && miss_failed[s2_miss_q] && !miss_retry[s2_miss_q];
  assign poison_tile = (line_poison_tile_q[hit_line] == s2_tile_q);
  // HiZ updates wait behind parked depth-cache requests too, only HiZ lookups pass them
  assign ordered_wait = !s2_replay_q && (parked_line_match || (CACHE_IN_ORDER && !s2_request_q.is_clear &&
      (s2_request_q.is_update || !s2_request_q.from_hiz) && (cache_parked_q != '0)));
  assign mask_full = (s2_request_q.clear_mask == '1) && !materialize;

  // ===========================================================================
  // Victim
  // ===========================================================================

  // An invalid way, then a clean one, then a dirty one to write back. Lines with a miss in
  // flight, or in the stage behind, are never taken. A line kept after a failed write is
  // written again only when the set has nothing else, so kept lines cannot stop the lookup.
  // The finished miss of a replayed request no longer holds its line, so the same kept line is
  // written again until it is dropped.
  always_comb begin
    logic found_clean;
    logic found_dirty;
    logic found_kept;
    logic [WayW-1:0] clean_way;
    logic [WayW-1:0] dirty_way;
    logic [WayW-1:0] kept_way;
    victim_found = 1'b0;
    victim_way   = '0;
    victim_dirty = 1'b0;
    found_clean  = 1'b0;
    found_dirty  = 1'b0;
    found_kept   = 1'b0;
    clean_way    = '0;
    dirty_way    = '0;
    kept_way     = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      logic [LineW-1:0] line;
      logic             owned;
      line  = {s2_set, WayW'(w)};
      owned = s3_valid_q && (s3_line_q == line);
      for (int m = 0; m < Misses; m++) begin
        if (miss_active[m] && miss_line[m] == line && !(s2_replay_q && s2_has_miss_q && s2_miss_q == MissW'(m))) begin
          owned = 1'b1;
        end
      end
      if (!owned) begin
        if (line_state_q[line] == LINE_INVALID) begin
          victim_found = 1'b1;
          victim_way   = WayW'(w);
        end else if ((line_state_q[line] == LINE_PARTIAL) ||
                     (line_state_q[line] == LINE_VALID && !line_dirty_q[line] && !line_pinned_q[line])) begin
          found_clean = 1'b1;
          clean_way   = WayW'(w);
        end else if (line_state_q[line] == LINE_VALID && !line_pinned_q[line]) begin
          found_dirty = 1'b1;
          dirty_way   = WayW'(w);
        end else if (line_state_q[line] == LINE_VALID && line_dirty_q[line]) begin
          found_kept = 1'b1;
          kept_way   = WayW'(w);
        end
      end
    end
    if (!victim_found && found_clean) begin
      victim_found = 1'b1;
      victim_way   = clean_way;
    end else if (!victim_found && found_dirty) begin
      victim_found = 1'b1;
      victim_way   = dirty_way;
      victim_dirty = 1'b1;
    end else if (!victim_found && found_kept) begin
      victim_found = 1'b1;
      victim_way   = kept_way;
      victim_dirty = 1'b1;
    end
  end

  assign victim_line = {s2_set, victim_way};

  // ===========================================================================
  // Decision
  // ===========================================================================

  // The last miss entry belongs to the replayed head, which may need one while every other
  // entry waits on requests queued behind it. New requests never start or join a miss in
  // that entry. A new request that cannot start its miss is parked without one, so that it
  // never blocks the replays, and looks again from the head. A head that finds no free
  // entry gives up its own and parks again without one.
  localparam int unsigned HeadMiss = Misses - 1;

  logic             miss_room;
  logic [MissW-1:0] miss_free_idx;
  logic             wait_on_head;

  always_comb begin
    miss_room     = 1'b0;
    miss_free_idx = '0;
    for (int m = Misses - 1; m >= 0; m--) begin
      if (!miss_active[m] && (s2_replay_q || m != HeadMiss)) begin
        miss_room     = 1'b1;
        miss_free_idx = MissW'(m);
      end
    end
    if (s2_replay_q && !miss_active[HeadMiss]) begin
      miss_free_idx = MissW'(HeadMiss);
    end
  end

  assign miss_alloc_idx = miss_free_idx;
  assign wait_on_head   = !s2_replay_q && (wait_idx == MissW'(HeadMiss));

  always_comb begin
    logic park_ok;
    park_ok           = s2_replay_q || park_room;
    s2_advance        = 1'b0;
    s2_park           = 1'b0;
    s2_op             = OP_RAM;
    start_fill        = 1'b0;
    start_refill      = 1'b0;
    start_evict       = 1'b0;
    clear_claim       = 1'b0;
    miss_alloc_valid  = 1'b0;
    miss_alloc_evict  = 1'b0;
    miss_alloc_refill = 1'b0;
    miss_alloc_line   = victim_line;
    park_target_valid = 1'b0;
    park_target       = wait_idx;
    if (s2_valid_q && !freeze) begin
      if (own_failed) begin
        // The refill of this line failed, so only the poisoned tile has a state. A fast
        // clear cannot be applied to the line and is reported instead.
        s2_advance = !hazard && (!s2_request_q.is_clear || fault_room);
        s2_op = (hit && hit_state == LINE_PARTIAL && poison_tile && !s2_request_q.is_clear) ? OP_POISON_SLOT :
            OP_FILL_FAILED;
      end else if (wait_any) begin
        s2_park           = park_ok;
        park_target_valid = !wait_on_head;
      end else if (hit && hit_state == LINE_VALID) begin
        s2_op = !s2_request_q.is_clear ? OP_RAM : materialize ? OP_MATERIAL : OP_CLEAR;
        s2_park = ordered_wait && park_room;
        s2_advance = !ordered_wait && !hazard && !wb_ram_read && (s2_request_q.is_clear || fault_room) &&
            (!materialize || raw_room);
      end else if (hit && hit_state == LINE_PARTIAL && s2_request_q.is_clear && mask_full) begin
        s2_op       = OP_CLEAR_FULL;
        s2_park     = ordered_wait && park_room;
        s2_advance  = !ordered_wait && !hazard;
        clear_claim = !ordered_wait && !hazard;
      end else if (hit && hit_state == LINE_PARTIAL && !s2_request_q.is_clear && poison_tile) begin
        s2_op      = OP_POISON_SLOT;
        s2_park    = ordered_wait && park_room;
        s2_advance = !ordered_wait && !hazard;
      end else if (hit && hit_state == LINE_PARTIAL) begin
        miss_alloc_line = hit_line;
        miss_alloc_refill = 1'b1;
        miss_alloc_valid = !hazard && miss_room && park_ok;
        start_fill = miss_alloc_valid;
        start_refill = 1'b1;
        s2_park = miss_alloc_valid || (!s2_replay_q && park_room) || (!miss_room && s2_has_miss_q);
        park_target_valid = miss_alloc_valid;
        park_target = miss_alloc_idx;
      end else if (!hit && victim_found && s2_request_q.is_clear && mask_full && !victim_dirty) begin
        // A whole line of cleared tiles needs no fill
        s2_op       = OP_CLEAR_FULL;
        s2_park     = ordered_wait && park_room;
        s2_advance  = !ordered_wait;
        clear_claim = !ordered_wait;
      end else if (!hit) begin
        miss_alloc_evict = victim_dirty;
        miss_alloc_valid = victim_found && miss_room && park_ok && (!victim_dirty || job_ready);
        start_fill = miss_alloc_valid && !victim_dirty;
        start_evict = miss_alloc_valid && victim_dirty;
        s2_park = miss_alloc_valid || (!s2_replay_q && park_room) || (!miss_room && s2_has_miss_q);
        park_target_valid = miss_alloc_valid;
        park_target = miss_alloc_idx;
      end else begin
        // Line still being written back
        s2_park = !s2_replay_q && park_room;
      end
    end
  end

  assign s2_leave         = s2_advance || s2_park;
  assign s2_line          = (clear_claim && !hit) ? victim_line : hit_line;

  assign miss_park_valid  = s2_park && park_target_valid;
  assign miss_park_idx    = park_target;
  assign miss_leave_valid = s2_leave && s2_replay_q && s2_has_miss_q;
  assign miss_leave_idx   = s2_miss_q;

  // ===========================================================================
  // Stage load
  // ===========================================================================

  // The ready head of the parked queue goes before a new request. A new request enters only
  // with room to park it, so it can always leave the stage to the replays.
  logic park_space;

  assign park_space = (CountW + 1)'(park_count) + (CountW + 1)'(park_push) <
      (CountW + 1)'(TTAB_PARK_DEPTH) + (CountW + 1)'(park_pop);
  assign s2_free = !s2_valid_q || s2_leave;
  assign s2_load_replay = s2_free && park_ready;
  assign s2_load_new = s2_free && !park_ready && s1_valid_q && !walk_hold && park_space;
  assign s1_ready = !s1_valid_q || s2_load_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (s2_free) begin
      s2_valid_q <= s2_load_replay || s2_load_new;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_load_replay) begin
      s2_request_q  <= park_head.request;
      s2_block_q    <= park_head.block;
      s2_tile_q     <= park_head.tile;
      s2_replay_q   <= 1'b1;
      s2_has_miss_q <= park_has_miss;
      s2_miss_q     <= park_miss;
    end else if (s2_load_new) begin
      s2_request_q  <= s1_request_q;
      s2_block_q    <= s1_block_q;
      s2_tile_q     <= s1_tile_q;
      s2_replay_q   <= 1'b0;
      s2_has_miss_q <= 1'b0;
      s2_miss_q     <= '0;
    end
  end

endmodule
