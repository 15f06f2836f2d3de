// =============================================================================
// wz_dc_tags.sv : Depth cache tag stage and tile tag array
// =============================================================================

// The tag array is a CAM in flops. The tile key is held twice, each copy with its own
// parity bit, and the copy is stored inverted so that synthesis cannot merge the two.
// A copy that fails its check is rewritten from the other, which keeps matching in the
// meantime. An entry whose copies both fail, or both pass and disagree, stops matching
// and is poisoned, so its tile is refetched in a new entry.
//
// A packet for a tile that is being written back and dropped takes a new entry, which
// stops the old one from matching. The new entry reserves units at once and requests
// its fill only when the old entry's last write response has arrived, so the fill
// reads what the write-back wrote.
//
// A packet with no tile access (no tile use, a poisoned tile or descriptor, or a provisional
// cull) takes no entry and no pin. It joins the queue that holds the older packets of its
// tile and is counted at the tile's entry until the data stage has granted its last quad.
module wz_dc_tags
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB   = DCACHE_KB_DEFAULT,
    parameter int unsigned HITQ_DEPTH  = 32,
    parameter int unsigned MISSQ_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // Descriptors
    input  logic     front_cache_desc_valid,
    output logic     cache_front_desc_ready,
    input  wz_desc_t front_cache_desc,
    input  logic     front_cache_desc_direct,

    // Tile key of the descriptor HiZ offers directly in the next cycle
    input logic         front_cache_peek_valid,
    input wz_tile_ref_t front_cache_peek,

    // Order ring
    output logic                 cache_order_alloc_valid,
    input  logic                 order_cache_alloc_ready,
    output wz_desc_t             cache_order_alloc_desc,
    input  logic     [TAG_W-1:0] order_cache_alloc_tag,

    // Queues
    output logic                                tags_queue_hit_push,
    output logic                                tags_queue_miss_push,
    output wz_grant_t                           tags_queue_grant,
    input  logic                                queue_tags_hit_room,
    input  logic                                queue_tags_miss_room,
    input  logic                                queue_tags_miss_pop,
    input  logic      [      CACHE_ENTRY_W-1:0] queue_tags_miss_pop_entry,
    input  logic                                split_tags_hit_done_valid,
    input  logic      [      CACHE_ENTRY_W-1:0] split_tags_hit_done_entry,
    output logic      [dc_units(DCACHE_KB)-1:0] tags_all_resident,
    output logic      [dc_units(DCACHE_KB)-1:0] tags_all_poisoned,

    // Miss tracker
    output logic                                tags_miss_alloc_valid,
    output dc_tile_t                            tags_miss_alloc,
    input  logic                                miss_tags_alloc_avail,
    input  logic                                miss_tags_fill_done_valid,
    input  logic            [CACHE_ENTRY_W-1:0] miss_tags_fill_done_entry,
    input  logic                                miss_tags_fill_done_poisoned,
    input  wz_fault_cause_e                     miss_tags_fill_done_cause,
    input  logic                                miss_tags_fill_done_raw,

    // Data units
    output logic                     tags_units_take_valid,
    output logic [CACHE_ENTRY_W-1:0] tags_units_take_entry,
    output logic [              2:0] tags_units_take_depth,
    output logic                     tags_units_take_stencil,
    input  logic [              3:0] units_tags_ready_count,
    output logic                     tags_units_free_valid,
    output logic [CACHE_ENTRY_W-1:0] tags_units_free_entry,
    output logic [              2:0] tags_units_free_count,
    input  logic                     units_tags_returned_valid,
    input  logic [              2:0] units_tags_returned_count,
    input  logic [              2:0] units_tags_released_count,
    input  logic                     units_tags_map_error_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // entry field is wider than a small build needs
    input  logic [CACHE_ENTRY_W-1:0] units_tags_map_error_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pins
    input logic [LANES-1:0]                    early_cache_unpin_valid,
    input logic [LANES-1:0][CACHE_ENTRY_W-1:0] early_cache_unpin_entry,
    input logic [LANES-1:0]                    late_cache_unpin_valid,
    input logic [LANES-1:0][CACHE_ENTRY_W-1:0] late_cache_unpin_entry,

    // Line writes and poison events
    input logic            [      2*LANES-1:0]                    arb_tags_dirty_valid,
    input logic            [      2*LANES-1:0][CACHE_ENTRY_W-1:0] arb_tags_dirty_entry,
    input wz_line_addr_t   [      2*LANES-1:0]                    arb_tags_dirty_addr,
    input logic            [dc_units(DCACHE_KB)-1:0]              report_tags_seq_valid,
    input logic            [     DC_BANKS-1:0]                    banks_tags_poison_valid,
    input logic            [     DC_BANKS-1:0][CACHE_ENTRY_W-1:0] banks_tags_poison_entry,
    input wz_fault_cause_e [     DC_BANKS-1:0]                    banks_tags_poison_cause,
    input logic            [     DC_BANKS-1:0]                    banks_tags_wpoison_valid,
    input logic            [     DC_BANKS-1:0][CACHE_ENTRY_W-1:0] banks_tags_wpoison_entry,
    input logic                                                   queue_tags_poison_valid,
    input logic            [CACHE_ENTRY_W-1:0]                    queue_tags_poison_entry,
    input logic                                                   split_tags_poison_valid,
    input logic            [CACHE_ENTRY_W-1:0]                    split_tags_poison_entry,
    input logic                                                   evict_tags_poison_valid,
    input logic            [CACHE_ENTRY_W-1:0]                    evict_tags_poison_entry,
    input wz_fault_cause_e                                        evict_tags_poison_cause,

    // Write-back engine
    output logic                              tags_evict_push,
    output dc_evict_job_t                     tags_evict_job,
    input  logic                              evict_tags_room,
    input  logic                              evict_tags_units_free_valid,
    input  logic          [CACHE_ENTRY_W-1:0] evict_tags_units_free_entry,
    input  logic                              evict_tags_done_valid,
    output logic                              tags_evict_done_ready,
    input  logic          [CACHE_ENTRY_W-1:0] evict_tags_done_entry,
    input  logic                              evict_tags_done_drop,
    input  logic                              evict_tags_done_raw,
    input  logic                              evict_tags_idle,

    // Flush, fast clear and surface invalidate
    input  logic                           ctrl_cache_flush_req,
    input  logic                           ctrl_cache_flush_inval,
    output logic                           cache_ctrl_flush_done,
    input  logic                           front_cache_clear_valid,
    output logic                           cache_front_clear_ready,
    input  wz_clear_cmd_t                  front_cache_clear,
    output logic                           cache_front_clear_done,
    input  logic                           evict_writing,
    input  logic                           report_idle,
    input  logic                           front_cache_surf_inval_valid,
    input  logic          [SURF_IDX_W-1:0] front_cache_surf_inval_idx,
    output logic                           cache_front_surf_inval_done,

    // Fault records
    output logic          tags_ctrl_key_corrected,
    output logic          tags_ctrl_dirty_parity,
    output logic          tags_fault_valid,
    input  logic          fault_tags_ready,
    output wz_fault_rec_t tags_fault,

    // Poisoning sent to HiZ and the tile table
    output logic            cache_hiz_poison_valid,
    input  logic            hiz_cache_poison_ready,
    output wz_hiz_poison_t  cache_hiz_poison,
    output logic            poison_ttab_update_valid,
    input  logic            ttab_poison_update_ready,
    output wz_ttab_update_t poison_ttab_update,

    // Range report bookkeeping
    output logic                                   tags_report_touch_valid,
    output logic                                   tags_report_touch_alloc,
    output logic         [      CACHE_ENTRY_W-1:0] tags_report_touch_entry,
    output wz_format_e                             tags_report_touch_format,
    output logic         [                    1:0] tags_report_touch_samples_log2,
    output logic         [          HIZ_SEQ_W-1:0] tags_report_touch_seq,
    output logic                                   tags_report_touch_direct,
    output logic         [         HIZ_CODE_W-1:0] tags_report_touch_direct_lo,
    output logic         [         HIZ_CODE_W-1:0] tags_report_touch_direct_hi,
    output logic         [dc_units(DCACHE_KB)-1:0] tags_all_reportable,
    output logic         [dc_units(DCACHE_KB)-1:0] tags_all_installed,
    output logic         [dc_units(DCACHE_KB)-1:0] tags_all_free,
    output wz_tile_ref_t [dc_units(DCACHE_KB)-1:0] tags_all_tile,

    // Checker view
    output logic tags_pin_underflow,
    output logic tags_chk_clear_pinned,
    output logic tags_chk_leave_pinned,
    output logic tags_chk_unpin_free,
    output logic tags_idle
);

  localparam int unsigned Entries = dc_units(DCACHE_KB);
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned PinW = TAG_W + 1;
  localparam int unsigned QueuedW = $clog2(MISSQ_DEPTH + 1);
  // Hit queue and the data stage's read-ahead contexts
  localparam int unsigned PinlessW = $clog2(2 * HITQ_DEPTH + 1);
  localparam int unsigned KeyW = SURF_IDX_W + 2 * TILE_COORD_W;

  typedef enum logic [1:0] {
    ENT_FREE = 2'd0,
    ENT_FILL = 2'd1,
    ENT_RES  = 2'd2,
    ENT_WB   = 2'd3
  } entry_state_e;

  // ===========================================================================
  // Entry storage
  // ===========================================================================

  entry_state_e    [Entries-1:0]                 ent_state_q;
  logic            [Entries-1:0][      KeyW-1:0] ent_key_q;
  logic            [Entries-1:0]                 ent_parity_q;
  logic            [Entries-1:0][      KeyW-1:0] ent_key_copy_q;
  logic            [Entries-1:0]                 ent_parity_copy_q;
  logic            [Entries-1:0][      KeyW-1:0] ent_name;
  wz_format_e      [Entries-1:0]                 ent_format_q;
  logic            [Entries-1:0][           1:0] ent_samples_q;
  logic            [Entries-1:0][DRAW_IDX_W-1:0] ent_draw_q;
  logic            [Entries-1:0]                 ent_poisoned_q;
  logic            [Entries-1:0][   DIRTY_W-1:0] ent_lines_dirty_q;
  logic            [Entries-1:0]                 ent_dirty_parity_q;
  logic            [Entries-1:0]                 ent_raw_in_memory_q;
  logic            [Entries-1:0][      PinW-1:0] ent_pins_q;
  logic            [Entries-1:0][   QueuedW-1:0] ent_queued_q;
  logic            [Entries-1:0][  PinlessW-1:0] ent_pinless_q;
  logic            [Entries-1:0]                 ent_fault_q;
  logic            [Entries-1:0]                 ent_hiz_pending_q;
  logic            [Entries-1:0]                 ent_ttab_pending_q;
  wz_fault_cause_e [Entries-1:0]                 ent_cause_q;

  // Write-back hand-off
  logic            [Entries-1:0]                 ent_wb_drop_q;
  logic            [Entries-1:0]                 ent_superseded_q;
  logic            [Entries-1:0]                 ent_has_successor_q;
  logic            [Entries-1:0][    EntryW-1:0] ent_successor_q;
  logic            [Entries-1:0]                 ent_refill_q;
  logic            [Entries-1:0]                 ent_waiting_q;

  // Poisoned entry that has left but still matches
  logic            [Entries-1:0]                 ent_kept_q;
  logic            [Entries-1:0]                 kept_release;

  logic            [Entries-1:0]                 ent_parity_bad;
  logic            [Entries-1:0]                 ent_matchable;
  logic            [Entries-1:0]                 ent_notify_pending;

  logic [Entries-1:0] ent_key_fix;
  logic [Entries-1:0] ent_copy_fix;

  for (genvar e = 0; e < Entries; e++) begin : g_parity
    logic key_ok;
    logic copy_ok;
    logic in_use;

    assign key_ok                = (^ent_key_q[e]) == ent_parity_q[e];
    assign copy_ok               = (^ent_key_copy_q[e]) == ent_parity_copy_q[e];
    assign in_use                = (ent_state_q[e] != ENT_FREE) || ent_kept_q[e];
    assign ent_parity_bad[e]     = in_use && ((!key_ok && !copy_ok) ||
        (key_ok && copy_ok && (ent_key_q[e] != ~ent_key_copy_q[e])));
    assign ent_matchable[e]      = in_use && !ent_parity_bad[e] && !ent_superseded_q[e];
    assign ent_key_fix[e]        = in_use && !key_ok && copy_ok;
    assign ent_copy_fix[e]       = in_use && key_ok && !copy_ok;
    assign ent_notify_pending[e] = ent_fault_q[e] || ent_hiz_pending_q[e] || ent_ttab_pending_q[e];

    // A key that fails both checks is outside the fault model and names tile 0
    assign ent_name[e] = key_ok ? ent_key_q[e] : (copy_ok ? ~ent_key_copy_q[e] : '0);
  end

  // Line dirty bits under one parity bit. A bad parity marks every line dirty, so the tile
  // is written whole.
  logic [Entries-1:0]              ent_dirty_parity_bad;
  logic [Entries-1:0]              view_dirty;
  logic [Entries-1:0][DIRTY_W-1:0] view_dirty_lines;
  logic [Entries-1:0][DIRTY_W-1:0] dirty_set;

  for (genvar e = 0; e < Entries; e++) begin : g_dirty_view
    assign ent_dirty_parity_bad[e] = (^ent_lines_dirty_q[e]) != ent_dirty_parity_q[e];
    assign view_dirty[e]           = (|ent_lines_dirty_q[e]) || ent_dirty_parity_bad[e];
    assign view_dirty_lines[e]     = ent_dirty_parity_bad[e] ? '1 : ent_lines_dirty_q[e];
  end

  always_comb begin
    dirty_set = '0;
    for (int unsigned w = 0; w < 2 * LANES; w++) begin
      if (arb_tags_dirty_valid[w]) begin
        dirty_set[arb_tags_dirty_entry[w][EntryW-1:0]][dirty_index(
            arb_tags_dirty_addr[w].stencil_plane, arb_tags_dirty_addr[w].line
        )] = 1'b1;
      end
    end
  end

  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Stage 1: tag compare ahead of the decision
  // ===========================================================================

  // HiZ shows the tile key of its S3 descriptor one cycle before S4 offers it. The key is
  // compared then, so a descriptor offered directly from S4 is decided in the cycle it
  // arrives. A descriptor from HiZ's output queue, or one that finds the decision stage
  // busy, is compared when it is offered and decided in the next cycle.
  logic                   s1_valid;
  wz_desc_t               desc_s1;
  logic                   s1_advance;
  logic     [   KeyW-1:0] key_s1;
  logic     [Entries-1:0] cam_match_s1;
  logic     [ EntryW-1:0] cam_index_s1;
  logic     [   KeyW-1:0] key_peek;
  logic     [Entries-1:0] cam_match_peek;
  logic     [ EntryW-1:0] cam_index_peek;

  logic                   peek_valid_q;
  logic     [Entries-1:0] match_peek_q;
  logic     [ EntryW-1:0] index_peek_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the checker compares it with the direct offer
  logic     [   KeyW-1:0] key_peek_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                   s2_valid_q;
  wz_desc_t               desc_s2_q;
  logic     [Entries-1:0] match_s2_q;
  logic     [ EntryW-1:0] index_s2_q;
  logic                   tag_done_s2_q;
  logic     [  TAG_W-1:0] first_tag_s2_q;
  logic                   s2_advance;

  logic                   fast;
  logic                   dec_valid;
  wz_desc_t               dec_desc;
  logic     [Entries-1:0] dec_match;
  logic     [ EntryW-1:0] dec_index;
  logic                   dec_tag_done;
  logic     [  TAG_W-1:0] dec_first_tag;
  logic     [   KeyW-1:0] key_dec;

  logic                   alloc_now;
  logic     [ EntryW-1:0] alloc_entry;
  logic     [Entries-1:0] leave_onehot;
  logic     [Entries-1:0] supersede_onehot;
  logic     [Entries-1:0] unmatch_onehot;

  assign s1_valid = front_cache_desc_valid;
  assign desc_s1 = front_cache_desc;
  assign cache_front_desc_ready = out_of_reset_q && (!s2_valid_q || s2_advance);
  assign s1_advance = s1_valid && cache_front_desc_ready && !(fast && s2_advance);

  assign key_s1 = {desc_s1.surface, desc_s1.tile_x, desc_s1.tile_y};
  assign key_peek = {front_cache_peek.surface, front_cache_peek.tile_x, front_cache_peek.tile_y};

  always_comb begin
    cam_index_s1   = '0;
    cam_index_peek = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      cam_match_s1[e]   = ent_matchable[e] && (ent_name[e] == key_s1);
      cam_match_peek[e] = ent_matchable[e] && (ent_name[e] == key_peek);
      if (cam_match_s1[e]) begin
        cam_index_s1 = cam_index_s1 | EntryW'(e);
      end
      if (cam_match_peek[e]) begin
        cam_index_peek = cam_index_peek | EntryW'(e);
      end
    end
  end

  // Decision inputs. A direct offer is decided at once when the stage is empty and its
  // key was compared in the previous cycle.
  assign fast = out_of_reset_q && !s2_valid_q && front_cache_desc_valid && front_cache_desc_direct && peek_valid_q;
  assign dec_valid = s2_valid_q || fast;
  assign dec_desc = s2_valid_q ? desc_s2_q : desc_s1;
  assign dec_match = s2_valid_q ? match_s2_q : match_peek_q;
  assign dec_index = s2_valid_q ? index_s2_q : index_peek_q;
  assign dec_tag_done = s2_valid_q && tag_done_s2_q;
  assign dec_first_tag = first_tag_s2_q;
  assign key_dec = {dec_desc.surface, dec_desc.tile_x, dec_desc.tile_y};

  // ===========================================================================
  // Stage 2: decision, ring allocation and queue push
  // ===========================================================================

  // An allocation, a drop or a superseded entry in this cycle is folded into every match
  // that is registered, so a match always equals a lookup made in the cycle it is used
  logic [Entries-1:0] match_s1_fwd;
  logic [Entries-1:0] match_s2_fwd;
  logic [Entries-1:0] match_peek_fwd;
  logic               alloc_key_match;
  logic               alloc_peek_match;

  assign alloc_key_match  = (key_s1 == key_dec);
  assign alloc_peek_match = (key_peek == key_dec);

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (alloc_now && (alloc_entry == EntryW'(e))) begin
        match_s1_fwd[e]   = alloc_key_match;
        match_peek_fwd[e] = alloc_peek_match;
      end else begin
        match_s1_fwd[e]   = cam_match_s1[e] && !unmatch_onehot[e] && !ent_parity_bad[e];
        match_peek_fwd[e] = cam_match_peek[e] && !unmatch_onehot[e] && !ent_parity_bad[e];
      end
      match_s2_fwd[e] = match_s2_q[e] && !unmatch_onehot[e] && !ent_parity_bad[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_valid_q <= 1'b0;
      match_peek_q <= '0;
    end else begin
      peek_valid_q <= front_cache_peek_valid;
      match_peek_q <= match_peek_fwd;
    end
  end

  always_ff @(posedge clk) begin
    if (front_cache_peek_valid) begin
      key_peek_q   <= key_peek;
      index_peek_q <= (alloc_now && alloc_peek_match) ? alloc_entry : cam_index_peek;
    end
  end

  // A direct offer that cannot be decided at once is compared again as it enters the stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q    <= 1'b0;
      tag_done_s2_q <= 1'b0;
      match_s2_q    <= '0;
    end else begin
      if (s1_advance) begin
        s2_valid_q    <= 1'b1;
        tag_done_s2_q <= fast && cache_order_alloc_valid && order_cache_alloc_ready;
        match_s2_q    <= match_s1_fwd;
      end else begin
        if (s2_advance) begin
          s2_valid_q <= 1'b0;
        end
        if (cache_order_alloc_valid && order_cache_alloc_ready) begin
          tag_done_s2_q <= 1'b1;
        end
        match_s2_q <= match_s2_fwd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      desc_s2_q  <= desc_s1;
      index_s2_q <= (alloc_now && alloc_key_match) ? alloc_entry : cam_index_s1;
    end
    if (cache_order_alloc_valid && order_cache_alloc_ready) begin
      first_tag_s2_q <= order_cache_alloc_tag;
    end
  end

  // Decision
  logic                      hit_s2;
  entry_state_e              hit_state;
  logic                      hit_queued;
  logic                      hit_leaving;
  logic                      no_tile_s2;
  logic                      poisoned_s2;
  logic                      no_tile_counted;
  logic                      no_tile_hit;
  logic                      count_pinless;
  logic                      count_missq;
  logic                      tag_ok;
  logic         [       2:0] need_depth_units;
  logic                      need_stencil_unit;
  logic         [       2:0] need_units;
  logic                      wants_alloc;
  logic                      free_entry_valid_q;
  logic         [EntryW-1:0] free_entry_q;
  logic                      go_hit;
  logic                      go_missq;
  logic                      go_alloc;
  logic                      alloc_defer;
  logic                      go_marker;
  logic                      refill_valid;
  logic         [EntryW-1:0] refill_entry;
  logic                      done_accept;
  logic         [EntryW-1:0] done_entry;
  logic                      refill_take;

  assign hit_s2 = |dec_match;
  assign hit_state = ent_state_q[dec_index];
  assign hit_queued = (ent_queued_q[dec_index] != '0);
  // A write-back that ends in this cycle frees the entry, and the packet then misses
  assign hit_leaving = hit_s2 && (hit_state == ENT_WB) && ent_wb_drop_q[dec_index] &&
      !(done_accept && done_entry == dec_index);
  assign poisoned_s2 = dec_desc.poisoned || (hit_s2 && ent_poisoned_q[dec_index]);
  assign no_tile_s2 = !desc_uses_tile(dec_desc) || poisoned_s2 || dec_desc.cull_pending;

  // A packet with no tile access follows the older packets of its tile. Behind a fill or a
  // queued miss packet it joins the miss queue, counted as a miss packet. On a resident
  // entry with nothing queued, or one that a flush writes back and keeps, the older packets
  // are in the hit queue, so it joins them there. There it is counted as pinless, which
  // keeps the entry from eviction so that no younger packet of the tile can miss past it.
  // With no entry, or one that leaves, nothing older of the tile is queued, and it joins the
  // miss queue uncounted. A poisoned entry follows the same rules in every state.
  assign no_tile_counted = no_tile_s2 && hit_s2 && (hit_state == ENT_FILL || (hit_state == ENT_RES && hit_queued));
  assign no_tile_hit = no_tile_s2 && hit_s2 && ((hit_state == ENT_RES && !hit_queued) ||
      (hit_state == ENT_WB && !ent_wb_drop_q[dec_index]));
  assign tag_ok = dec_tag_done || order_cache_alloc_ready;

  assign need_depth_units = depth_units(dec_desc.format, dec_desc.samples_log2);
  assign need_stencil_unit = has_stencil_plane(dec_desc.format);
  assign need_units = need_depth_units + 3'(need_stencil_unit);
  assign wants_alloc = !no_tile_s2 && (!hit_s2 || hit_leaving);

  // A flush write-back keeps its entry, so a packet for it waits for the response
  always_comb begin
    go_marker   = 1'b0;
    go_hit      = 1'b0;
    go_missq    = 1'b0;
    go_alloc    = 1'b0;
    alloc_defer = 1'b0;
    if (dec_valid && tag_ok) begin
      if (dec_desc.is_marker) begin
        go_marker = 1'b1;
      end else if (no_tile_hit) begin
        go_hit = queue_tags_hit_room;
      end else if (no_tile_s2) begin
        go_missq = queue_tags_miss_room;
      end else if (hit_leaving) begin
        alloc_defer = 1'b1;
        go_alloc = queue_tags_miss_room && free_entry_valid_q && (units_tags_ready_count >= 4'(need_units));
      end else if (hit_s2) begin
        if (hit_state == ENT_RES && !hit_queued) begin
          go_hit = queue_tags_hit_room;
        end else if (hit_state == ENT_FILL || hit_state == ENT_RES) begin
          go_missq = queue_tags_miss_room;
        end
      end else begin
        go_alloc = queue_tags_miss_room && free_entry_valid_q && miss_tags_alloc_avail && !refill_valid &&
            (units_tags_ready_count >= 4'(need_units));
      end
    end
  end

  assign s2_advance  = go_marker || go_hit || go_missq || go_alloc;
  assign count_missq = go_missq && (!no_tile_s2 || no_tile_counted);
  assign count_pinless = go_hit && no_tile_s2;
  assign alloc_now   = go_alloc;
  assign alloc_entry = free_entry_q;

  always_comb begin
    supersede_onehot = '0;
    if (go_alloc && alloc_defer) begin
      supersede_onehot[dec_index] = 1'b1;
    end
  end

  assign cache_order_alloc_valid = dec_valid && !dec_tag_done;
  assign cache_order_alloc_desc  = dec_desc;

  // Queue push
  always_comb begin
    tags_queue_grant = '0;
    tags_queue_grant.desc = dec_desc;
    tags_queue_grant.first_tag = dec_tag_done ? dec_first_tag : order_cache_alloc_tag;
    tags_queue_grant.cache_entry   = (no_tile_s2 && !no_tile_counted && !no_tile_hit) ? '0 :
        CACHE_ENTRY_W'(go_alloc ? free_entry_q : dec_index);
    tags_queue_grant.entry_counted = count_missq || go_alloc || count_pinless;
    tags_queue_grant.tile_poisoned = 1'b0;
    if (poisoned_s2) begin
      tags_queue_grant.desc.poisoned      = 1'b1;
      tags_queue_grant.desc.direct_update = 1'b0;
    end
  end

  assign tags_queue_hit_push  = go_hit;
  assign tags_queue_miss_push = go_missq || go_alloc;

  // ===========================================================================
  // Fill requests
  // ===========================================================================

  // An entry that waited for a write-back asks for its fill ahead of new misses
  always_comb begin
    refill_valid = 1'b0;
    refill_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (ent_refill_q[e]) begin
        refill_valid = 1'b1;
        refill_entry = EntryW'(e);
      end
    end
  end

  assign refill_take           = refill_valid && miss_tags_alloc_avail;

  assign tags_miss_alloc_valid = (go_alloc && !alloc_defer) || refill_take;

  always_comb begin
    if (refill_valid) begin
      tags_miss_alloc.entry        = CACHE_ENTRY_W'(refill_entry);
      tags_miss_alloc.surface      = ent_name[refill_entry][KeyW-1-:SURF_IDX_W];
      tags_miss_alloc.tile_x       = ent_name[refill_entry][2*TILE_COORD_W-1-:TILE_COORD_W];
      tags_miss_alloc.tile_y       = ent_name[refill_entry][TILE_COORD_W-1:0];
      tags_miss_alloc.format       = ent_format_q[refill_entry];
      tags_miss_alloc.samples_log2 = ent_samples_q[refill_entry];
      tags_miss_alloc.draw_idx     = ent_draw_q[refill_entry];
    end else begin
      tags_miss_alloc.entry        = CACHE_ENTRY_W'(free_entry_q);
      tags_miss_alloc.surface      = dec_desc.surface;
      tags_miss_alloc.tile_x       = dec_desc.tile_x;
      tags_miss_alloc.tile_y       = dec_desc.tile_y;
      tags_miss_alloc.format       = dec_desc.format;
      tags_miss_alloc.samples_log2 = dec_desc.samples_log2;
      tags_miss_alloc.draw_idx     = dec_desc.draw_idx;
    end
  end

  assign tags_units_take_valid   = go_alloc;
  assign tags_units_take_entry   = CACHE_ENTRY_W'(free_entry_q);
  assign tags_units_take_depth   = need_depth_units;
  assign tags_units_take_stencil = need_stencil_unit;

  // Next free entry, excluding the one taken this cycle
  logic [Entries-1:0] free_vec;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      // A dropped entry is reused only once its fault record and poison requests are out
      free_vec[e] = (ent_state_q[e] == ENT_FREE) && !(alloc_now && (free_entry_q == EntryW'(e))) &&
          !ent_notify_pending[e] && !ent_has_successor_q[e] && !ent_kept_q[e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_entry_valid_q <= 1'b0;
      free_entry_q       <= '0;
    end else begin
      free_entry_valid_q <= |free_vec;
      free_entry_q       <= '0;
      for (int e = Entries - 1; e >= 0; e--) begin
        if (free_vec[e]) begin
          free_entry_q <= EntryW'(e);
        end
      end
    end
  end

  // ===========================================================================
  // Victim, flush and clear selection
  // ===========================================================================

  logic [Entries-1:0] view_free;
  logic [Entries-1:0] view_resident;
  logic [Entries-1:0] view_filling;
  logic [Entries-1:0] view_writing;
  logic [Entries-1:0] view_idle;
  logic [Entries-1:0] view_busy;
  logic [Entries-1:0] view_queued;
  logic               victim_wb;
  logic               victim_drop;
  logic [ EntryW-1:0] victim_entry;
  logic               victim_done;
  logic               victim_keep;
  logic               victim_idle;
  logic [Entries-1:0] view_leaving;

  for (genvar e = 0; e < Entries; e++) begin : g_view
    assign view_free[e]     = (ent_state_q[e] == ENT_FREE);
    assign view_resident[e] = (ent_state_q[e] == ENT_RES);
    assign view_filling[e]  = (ent_state_q[e] == ENT_FILL);
    assign view_writing[e]  = (ent_state_q[e] == ENT_WB);
    assign view_queued[e]   = (ent_queued_q[e] != '0);
    assign view_busy[e]     = (ent_pins_q[e] != '0) || view_queued[e] || (ent_pinless_q[e] != '0);
    assign view_idle[e]     = !view_busy[e] && !(s2_valid_q && match_s2_q[e]) && !(peek_valid_q && match_peek_q[e]);
    // An entry that waits for HiZ to take its poison request is not counted as leaving, so
    // a packet short of entries never depends on HiZ's descriptor output
    assign view_leaving[e]  = (view_writing[e] && ent_wb_drop_q[e]) ||
        (view_free[e] && ent_fault_q[e] && !ent_hiz_pending_q[e] && !ent_kept_q[e]);
  end

  wz_dc_tag_victim #(
      .ENTRIES(Entries),
      .KEY_W  (KeyW)
  ) u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .ent_free(view_free),
      .ent_resident(view_resident),
      .ent_filling(view_filling),
      .ent_writing(view_writing),
      .ent_idle(view_idle),
      .ent_busy(view_busy),
      .ent_queued(view_queued),
      .ent_poisoned(ent_poisoned_q),
      .ent_dirty(view_dirty),
      .ent_dirty_lines(view_dirty_lines),
      .ent_raw_in_memory(ent_raw_in_memory_q),
      .ent_has_seq(report_tags_seq_valid),
      .ent_notify_pending(ent_notify_pending),
      .ent_kept(ent_kept_q),
      .ent_leaving(view_leaving),
      .ent_name(ent_name),
      .ent_format(ent_format_q),
      .ent_samples(ent_samples_q),
      .ent_draw(ent_draw_q),
      .s2_wants_units(s2_valid_q && !s2_advance && !desc_s2_q.is_marker && wants_alloc),
      .s2_need_units(need_units),
      .s2_wants_entry(s2_valid_q && !s2_advance && !desc_s2_q.is_marker && wants_alloc && !free_entry_valid_q),
      .alloc_take(go_alloc),
      .units_tags_returned_valid(units_tags_returned_valid),
      .units_tags_returned_count(units_tags_returned_count),
      .units_tags_released_count(units_tags_released_count),
      .tags_evict_push(tags_evict_push),
      .tags_evict_job(tags_evict_job),
      .evict_tags_room(evict_tags_room),
      .evict_tags_units_free_valid(evict_tags_units_free_valid),
      .evict_tags_units_free_entry(evict_tags_units_free_entry),
      .evict_tags_done_valid(evict_tags_done_valid),
      .tags_evict_done_ready(tags_evict_done_ready),
      .evict_tags_done_entry(evict_tags_done_entry),
      .evict_tags_done_drop(evict_tags_done_drop),
      .evict_tags_idle(evict_tags_idle),
      .evict_writing(evict_writing),
      .report_idle(report_idle),
      .tags_units_free_valid(tags_units_free_valid),
      .tags_units_free_entry(tags_units_free_entry),
      .tags_units_free_count(tags_units_free_count),
      .victim_wb(victim_wb),
      .victim_drop(victim_drop),
      .victim_entry(victim_entry),
      .victim_done(victim_done),
      .victim_leave(leave_onehot),
      .victim_keep(victim_keep),
      .ctrl_cache_flush_req(ctrl_cache_flush_req),
      .ctrl_cache_flush_inval(ctrl_cache_flush_inval),
      .cache_ctrl_flush_done(cache_ctrl_flush_done),
      .front_cache_clear_valid(front_cache_clear_valid),
      .cache_front_clear_ready(cache_front_clear_ready),
      .front_cache_clear(front_cache_clear),
      .cache_front_clear_done(cache_front_clear_done),
      .front_cache_surf_inval_valid(front_cache_surf_inval_valid),
      .front_cache_surf_inval_idx(front_cache_surf_inval_idx),
      .cache_front_surf_inval_done(cache_front_surf_inval_done),
      .victim_chk_clear_pinned(tags_chk_clear_pinned),
      .victim_idle(victim_idle)
  );

  assign done_accept = victim_done;

  // ===========================================================================
  // Kept tags
  // ===========================================================================

  // A poisoned entry that leaves keeps matching, with no units, until HiZ has taken its
  // poison request and no descriptor at the decision stage or behind the shown key matches
  // it. A descriptor that HiZ tested earlier then meets the tag and takes no tile access.
  logic [Entries-1:0] keep_onehot;

  always_comb begin
    keep_onehot = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (ent_poisoned_q[e] && !ent_superseded_q[e] && !ent_parity_bad[e] &&
          ((done_accept && evict_tags_done_drop && done_entry == EntryW'(e)) ||
           (victim_keep && victim_entry == EntryW'(e)))) begin
        keep_onehot[e] = 1'b1;
      end
      kept_release[e] = ent_kept_q[e] && !ent_hiz_pending_q[e] && !(s2_valid_q && match_s2_q[e]) &&
          !(peek_valid_q && match_peek_q[e]);
    end
  end

  assign unmatch_onehot = (leave_onehot & ~keep_onehot) | supersede_onehot | kept_release;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_kept_q <= '0;
    end else begin
      ent_kept_q <= (ent_kept_q & ~kept_release & ~ent_parity_bad) | keep_onehot;
    end
  end

  // The entry waiting on a finished write-back is released, poisoned if the write-back failed
  logic              succ_release;
  logic [EntryW-1:0] succ_entry;
  logic              succ_poison;

  assign done_entry   = evict_tags_done_entry[EntryW-1:0];
  assign succ_release = done_accept && ent_has_successor_q[done_entry];
  assign succ_entry   = ent_successor_q[done_entry];
  assign succ_poison  = ent_poisoned_q[done_entry];

  // ===========================================================================
  // Per-entry updates
  // ===========================================================================

  logic                    hiz_take;
  logic                    ttab_take;
  logic [ EntryW-1:0]      hiz_entry_q;
  logic [ EntryW-1:0]      ttab_entry_q;
  logic [ EntryW-1:0]      fault_pick;
  logic                    fault_load;
  logic [Entries-1:0][2:0] unpin_count;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      unpin_count[e] = '0;
      for (int unsigned l = 0; l < LANES; l++) begin
        unpin_count[e] = unpin_count[e] + 3'(early_cache_unpin_valid[l] && (early_cache_unpin_entry[l] == CACHE_ENTRY_W'(e)));
        unpin_count[e] = unpin_count[e] + 3'(late_cache_unpin_valid[l] && (late_cache_unpin_entry[l] == CACHE_ENTRY_W'(e)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_state_q         <= '{default: ENT_FREE};
      ent_poisoned_q      <= '0;
      ent_lines_dirty_q   <= '0;
      ent_dirty_parity_q  <= '0;
      ent_raw_in_memory_q <= '0;
      ent_pins_q          <= '0;
      ent_queued_q        <= '0;
      ent_pinless_q       <= '0;
      ent_fault_q         <= '0;
      ent_hiz_pending_q   <= '0;
      ent_ttab_pending_q  <= '0;
      ent_cause_q         <= '{default: FAULT_NONE};
      ent_key_q           <= '0;
      ent_parity_q        <= '0;
      ent_key_copy_q      <= '0;
      ent_parity_copy_q   <= '0;
      ent_format_q        <= '{default: FMT_D16};
      ent_samples_q       <= '0;
      ent_draw_q          <= '0;
      ent_wb_drop_q       <= '0;
      ent_superseded_q    <= '0;
      ent_has_successor_q <= '0;
      ent_successor_q     <= '0;
      ent_refill_q        <= '0;
      ent_waiting_q       <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        logic            poison;
        wz_fault_cause_e cause;

        // Pins count unfinished quads, so the order in which quads finish does not matter
        if ((go_hit || go_missq) && !no_tile_s2 && dec_index == EntryW'(e)) begin
          ent_pins_q[e] <= ent_pins_q[e] + PinW'(dec_desc.quad_count) - PinW'(unpin_count[e]);
        end else if (go_alloc && free_entry_q == EntryW'(e)) begin
          ent_pins_q[e] <= PinW'(dec_desc.quad_count) - PinW'(unpin_count[e]);
        end else begin
          ent_pins_q[e] <= ent_pins_q[e] - PinW'(unpin_count[e]);
        end

        if ((count_missq && dec_index == EntryW'(e)) || (go_alloc && free_entry_q == EntryW'(e))) begin
          if (!(queue_tags_miss_pop && queue_tags_miss_pop_entry == CACHE_ENTRY_W'(e))) begin
            ent_queued_q[e] <= ent_queued_q[e] + 1'b1;
          end
        end else if (queue_tags_miss_pop && queue_tags_miss_pop_entry == CACHE_ENTRY_W'(e)) begin
          ent_queued_q[e] <= ent_queued_q[e] - 1'b1;
        end

        if (count_pinless && dec_index == EntryW'(e)) begin
          if (!(split_tags_hit_done_valid && split_tags_hit_done_entry == CACHE_ENTRY_W'(e))) begin
            ent_pinless_q[e] <= ent_pinless_q[e] + 1'b1;
          end
        end else if (split_tags_hit_done_valid && split_tags_hit_done_entry == CACHE_ENTRY_W'(e)) begin
          ent_pinless_q[e] <= ent_pinless_q[e] - 1'b1;
        end

        // Parity follows the bits that change, so an upset bit stays visible after later writes
        ent_lines_dirty_q[e]  <= ent_lines_dirty_q[e] | dirty_set[e];
        ent_dirty_parity_q[e] <= ent_dirty_parity_q[e] ^ (^(dirty_set[e] & ~ent_lines_dirty_q[e]));

        // Poison events
        poison = 1'b0;
        cause  = FAULT_NONE;
        // A queue parity fault is logged by the queue, so it poisons without a record here
        if (queue_tags_poison_valid && queue_tags_poison_entry == CACHE_ENTRY_W'(e)) begin
          poison = 1'b1;
        end
        if (split_tags_poison_valid && split_tags_poison_entry == CACHE_ENTRY_W'(e)) begin
          poison = 1'b1;
        end
        for (int unsigned b = 0; b < DC_BANKS; b++) begin
          if (banks_tags_wpoison_valid[b] && banks_tags_wpoison_entry[b] == CACHE_ENTRY_W'(e)) begin
            poison = 1'b1;
            cause  = FAULT_ECC_TAG;
          end
          if (banks_tags_poison_valid[b] && banks_tags_poison_entry[b] == CACHE_ENTRY_W'(e)) begin
            poison = 1'b1;
            cause  = banks_tags_poison_cause[b];
          end
        end
        if (evict_tags_poison_valid && evict_tags_poison_entry == CACHE_ENTRY_W'(e)) begin
          poison = 1'b1;
          cause  = evict_tags_poison_cause;
        end
        if (ent_parity_bad[e]) begin
          poison = 1'b1;
          cause  = FAULT_ECC_TAG;
        end
        if (miss_tags_fill_done_valid && miss_tags_fill_done_entry == CACHE_ENTRY_W'(e)) begin
          ent_state_q[e]         <= ENT_RES;
          ent_raw_in_memory_q[e] <= miss_tags_fill_done_raw;
          if (miss_tags_fill_done_poisoned) begin
            poison = 1'b1;
            cause  = miss_tags_fill_done_cause;
          end
        end

        // A failed write-back leaves the waiting entry resident and poisoned, with no fill
        if (succ_release && succ_entry == EntryW'(e)) begin
          ent_waiting_q[e] <= 1'b0;
          if (succ_poison) begin
            ent_state_q[e] <= ENT_RES;
            poison = 1'b1;
          end else begin
            ent_refill_q[e] <= 1'b1;
          end
        end
        if (refill_take && refill_entry == EntryW'(e)) begin
          ent_refill_q[e] <= 1'b0;
        end

        if (poison && ent_state_q[e] != ENT_FREE) begin
          ent_poisoned_q[e] <= 1'b1;
          if (!ent_poisoned_q[e]) begin
            ent_hiz_pending_q[e]  <= 1'b1;
            ent_ttab_pending_q[e] <= 1'b1;
          end
          if (cause != FAULT_NONE && !ent_poisoned_q[e]) begin
            ent_fault_q[e] <= 1'b1;
            ent_cause_q[e] <= cause;
          end
        end
        if (fault_load && fault_pick == EntryW'(e)) begin
          ent_fault_q[e] <= 1'b0;
        end
        if (hiz_take && hiz_entry_q == EntryW'(e)) begin
          ent_hiz_pending_q[e] <= 1'b0;
        end
        if (ttab_take && ttab_entry_q == EntryW'(e)) begin
          ent_ttab_pending_q[e] <= 1'b0;
        end

        // Key scrub from the copy that passes
        if (ent_key_fix[e]) begin
          ent_key_q[e]    <= ~ent_key_copy_q[e];
          ent_parity_q[e] <= ^(~ent_key_copy_q[e]);
        end
        if (ent_copy_fix[e]) begin
          ent_key_copy_q[e]    <= ~ent_key_q[e];
          ent_parity_copy_q[e] <= ^(~ent_key_q[e]);
        end

        // Write-back start and end
        if (victim_wb && victim_entry == EntryW'(e)) begin
          ent_state_q[e]        <= ENT_WB;
          ent_lines_dirty_q[e]  <= '0;
          ent_dirty_parity_q[e] <= 1'b0;
          ent_wb_drop_q[e]      <= tags_evict_job.drop;
        end
        if (done_accept && done_entry == EntryW'(e)) begin
          ent_state_q[e]         <= evict_tags_done_drop ? ENT_FREE : ENT_RES;
          ent_raw_in_memory_q[e] <= evict_tags_done_raw;
          ent_has_successor_q[e] <= 1'b0;
        end
        if (victim_drop && victim_entry == EntryW'(e)) begin
          ent_state_q[e] <= ENT_FREE;
        end

        // A packet for a dropped write-back names this entry as the one that waits for it
        if (go_alloc && alloc_defer && dec_index == EntryW'(e)) begin
          ent_superseded_q[e]    <= 1'b1;
          ent_has_successor_q[e] <= 1'b1;
          ent_successor_q[e]     <= free_entry_q;
        end

        // Allocation
        if (go_alloc && free_entry_q == EntryW'(e)) begin
          ent_state_q[e]        <= ENT_FILL;
          ent_key_q[e]          <= key_dec;
          ent_parity_q[e]       <= ^key_dec;
          ent_key_copy_q[e]     <= ~key_dec;
          ent_parity_copy_q[e]  <= ^(~key_dec);
          ent_format_q[e]       <= dec_desc.format;
          ent_samples_q[e]      <= dec_desc.samples_log2;
          ent_draw_q[e]         <= dec_desc.draw_idx;
          ent_poisoned_q[e]     <= 1'b0;
          ent_lines_dirty_q[e]  <= '0;
          ent_dirty_parity_q[e] <= 1'b0;
          ent_raw_in_memory_q[e] <= 1'b0;
          ent_fault_q[e]        <= 1'b0;
          ent_hiz_pending_q[e]  <= 1'b0;
          ent_ttab_pending_q[e] <= 1'b0;
          ent_superseded_q[e]   <= 1'b0;
          ent_refill_q[e]       <= 1'b0;
          ent_waiting_q[e]      <= alloc_defer;
        end
      end
    end
  end

  assign tags_ctrl_key_corrected = |(ent_key_fix | ent_copy_fix);

  // Dirty-bit parity errors, counted as each tile leaves for write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_ctrl_dirty_parity <= 1'b0;
    end else begin
      tags_ctrl_dirty_parity <= victim_wb && ent_dirty_parity_bad[victim_entry];
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_status
    assign tags_all_resident[e]     = (ent_state_q[e] == ENT_RES) || (ent_state_q[e] == ENT_WB);
    assign tags_all_poisoned[e]     = ent_poisoned_q[e];
    assign tags_all_reportable[e]   = (ent_state_q[e] == ENT_RES) && view_idle[e];
    assign tags_all_installed[e]    = (ent_state_q[e] == ENT_RES);
    assign tags_all_free[e]         = (ent_state_q[e] == ENT_FREE);
    assign tags_all_tile[e].surface = ent_name[e][KeyW-1-:SURF_IDX_W];
    assign tags_all_tile[e].tile_x  = ent_name[e][2*TILE_COORD_W-1-:TILE_COORD_W];
    assign tags_all_tile[e].tile_y  = ent_name[e][TILE_COORD_W-1:0];
  end

  // ===========================================================================
  // Fault records and poison requests
  // ===========================================================================

  logic notify_idle;

  // A waiting entry sends its raw tile state only after the older entry's write-back has sent
  // its own, so a poisoned tile ends raw
  logic [Entries-1:0] ent_ttab_ready;

  assign ent_ttab_ready = ent_ttab_pending_q & ~ent_waiting_q;

  // The HiZ poison code follows the tile table's take of the RAW state, so a HiZ line fill
  // that reads the tile state in between cannot install the tile unpoisoned over the code
  logic [Entries-1:0] ent_hiz_ready;

  assign ent_hiz_ready = ent_hiz_pending_q & ~ent_ttab_pending_q;

  wz_dc_tag_notify #(
      .ENTRIES(Entries)
  ) u_notify (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ent_fault               (ent_fault_q),
      .ent_cause               (ent_cause_q),
      .ent_hiz_pending         (ent_hiz_ready),
      .ent_ttab_pending        (ent_ttab_ready),
      .ent_tile                (tags_all_tile),
      .ent_draw                (ent_draw_q),
      .units_map_error_valid   (units_tags_map_error_valid),
      .units_map_error_entry   (units_tags_map_error_entry[EntryW-1:0]),
      .notify_fault_taken      (fault_load),
      .notify_fault_entry      (fault_pick),
      .notify_hiz_taken        (hiz_take),
      .notify_hiz_entry        (hiz_entry_q),
      .notify_ttab_taken       (ttab_take),
      .notify_ttab_entry       (ttab_entry_q),
      .tags_fault_valid        (tags_fault_valid),
      .fault_tags_ready        (fault_tags_ready),
      .tags_fault              (tags_fault),
      .cache_hiz_poison_valid  (cache_hiz_poison_valid),
      .hiz_cache_poison_ready  (hiz_cache_poison_ready),
      .cache_hiz_poison        (cache_hiz_poison),
      .poison_ttab_update_valid(poison_ttab_update_valid),
      .ttab_poison_update_ready(ttab_poison_update_ready),
      .poison_ttab_update      (poison_ttab_update),
      .notify_idle             (notify_idle)
  );

  // ===========================================================================
  // Range report bookkeeping
  // ===========================================================================

  assign tags_report_touch_valid        = ((go_hit || go_missq) && !no_tile_s2) || go_alloc;
  assign tags_report_touch_alloc        = go_alloc;
  assign tags_report_touch_entry        = CACHE_ENTRY_W'(go_alloc ? free_entry_q : dec_index);
  assign tags_report_touch_format       = dec_desc.format;
  assign tags_report_touch_samples_log2 = dec_desc.samples_log2;
  assign tags_report_touch_seq          = dec_desc.hiz_seq;
  assign tags_report_touch_direct       = dec_desc.direct_update;
  assign tags_report_touch_direct_lo    = dec_desc.direct_lo;
  assign tags_report_touch_direct_hi    = dec_desc.direct_hi;

  // ===========================================================================
  // Checker view and idle
  // ===========================================================================

  always_comb begin
    tags_pin_underflow    = 1'b0;
    tags_chk_unpin_free   = 1'b0;
    tags_chk_leave_pinned = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (PinW'(unpin_count[e]) > ent_pins_q[e]) begin
        tags_pin_underflow = 1'b1;
      end
      if (unpin_count[e] != '0 && ent_state_q[e] == ENT_FREE) begin
        tags_chk_unpin_free = 1'b1;
      end
      if ((leave_onehot[e] || (victim_wb && victim_entry == EntryW'(e))) && ent_pins_q[e] != '0) begin
        tags_chk_leave_pinned = 1'b1;
      end
    end
  end

  assign tags_idle = !s1_valid && !s2_valid_q && victim_idle && notify_idle && !(|ent_refill_q) &&
      !(|ent_has_successor_q) && !(|ent_kept_q);

`ifndef SYNTHESIS

  // Testbench access by hierarchical call. Copy 1 is stored inverted.
  function automatic void inject_key_error(input int unsigned copy, input int unsigned entry,
                                           input logic [KeyW-1:0] flip_mask);
    if (entry >= Entries) begin
      $error("%m: inject_key_error entry %0d outside %0d entries", entry, Entries);
    end else if (copy == 0) begin
      ent_key_q[entry] = ent_key_q[entry] ^ flip_mask;
    end else begin
      ent_key_copy_q[entry] = ent_key_copy_q[entry] ^ flip_mask;
    end
  endfunction

  function automatic void inject_dirty_error(input int unsigned entry, input int unsigned line);
    if (entry >= Entries || line >= DIRTY_W) begin
      $error("%m: inject_dirty_error entry %0d line %0d outside the dirty bits", entry, line);
    end else begin
      ent_lines_dirty_q[entry][line] = !ent_lines_dirty_q[entry][line];
    end
  endfunction

  function automatic logic [DIRTY_W-1:0] dirty_lines_of(input int unsigned entry);
    return (entry < Entries) ? ent_lines_dirty_q[entry] : '0;
  endfunction

  // Entry that holds a tile key, or -1
  function automatic int entry_of_key(input logic [KeyW-1:0] key);
    for (int e = 0; e < Entries; e++) begin
      if (ent_state_q[e] != ENT_FREE && ent_name[e] == key) return e;
    end
    return -1;
  endfunction

`endif

endmodule
