// =============================================================================
// wz_dc_tags_chk.sv : Tag stage lookup forwarding checks
// =============================================================================

module wz_dc_tags_chk
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB  = DCACHE_KB_DEFAULT,
    parameter int unsigned HITQ_DEPTH = 32
) (
    input logic                                                                      clk,
    input logic                                                                      rst_n,
    input logic                                                                      dec_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the tile fields are compared
    input wz_desc_t                                                                  dec_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [        dc_units(DCACHE_KB)-1:0]                                dec_match,
    input logic     [$clog2(dc_units(DCACHE_KB))-1:0]                                dec_index,
    input logic                                                                      fast,
    input logic     [  SURF_IDX_W+2*TILE_COORD_W-1:0]                                key_peek_q,
    input logic     [  SURF_IDX_W+2*TILE_COORD_W-1:0]                                key_dec,
    input logic                                                                      front_cache_desc_valid,
    input logic                                                                      front_cache_desc_direct,
    input logic                                                                      peek_valid_q,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                ent_matchable,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                ent_parity_bad,
    input logic     [        dc_units(DCACHE_KB)-1:0][SURF_IDX_W+2*TILE_COORD_W-1:0] ent_name,
    input logic                                                                      go_alloc,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                supersede_onehot,
    input logic     [                    2*LANES-1:0]                                arb_tags_dirty_valid,
    input logic     [                    2*LANES-1:0][            CACHE_ENTRY_W-1:0] arb_tags_dirty_entry,
    input logic     [        dc_units(DCACHE_KB)-1:0][                          1:0] ent_state_q,
    input logic                                                                      split_tags_poison_valid,
    input logic     [              CACHE_ENTRY_W-1:0]                                split_tags_poison_entry,
    input logic     [                      LANES-1:0]                                early_cache_unpin_valid,
    input logic     [                      LANES-1:0][            CACHE_ENTRY_W-1:0] early_cache_unpin_entry,
    input logic     [                      LANES-1:0]                                late_cache_unpin_valid,
    input logic     [                      LANES-1:0][            CACHE_ENTRY_W-1:0] late_cache_unpin_entry,
    input logic     [        dc_units(DCACHE_KB)-1:0][                      TAG_W:0] ent_pins_q,
    input logic                                                                      cache_hiz_poison_valid,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                ent_ttab_pending_q,
    input logic     [$clog2(dc_units(DCACHE_KB))-1:0]                                hiz_entry_q,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                ent_poisoned_q,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                ent_kept_q,
    input logic                                                                      go_hit,
    input logic                                                                      go_missq,
    input logic     [$clog2(dc_units(DCACHE_KB))-1:0]                                free_entry_q,
    input logic                                                                      tags_units_take_valid,
    input logic                                                                      tags_miss_alloc_valid,
    input logic                                                                      no_tile_s2,
    input logic                                                                      count_pinless,
    input logic     [        dc_units(DCACHE_KB)-1:0][ $clog2(2*HITQ_DEPTH+1)-1:0]  ent_pinless_q,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                ent_wb_drop_q,
    input logic                                                                      split_tags_hit_done_valid,
    input logic     [              CACHE_ENTRY_W-1:0]                                split_tags_hit_done_entry,
    input logic                                                                      victim_wb,
    input logic                                                                      victim_drop,
    input logic     [$clog2(dc_units(DCACHE_KB))-1:0]                                victim_entry,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                leave_onehot,
    input logic                                                                      tags_report_touch_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the entry field and the grant's poison flags are read
    input dc_tile_t                                                                  tags_miss_alloc,
    input wz_grant_t                                                                 tags_queue_grant
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Entries = dc_units(DCACHE_KB);
  localparam int unsigned KeyW = SURF_IDX_W + 2 * TILE_COORD_W;
  localparam int unsigned EntryW = $clog2(Entries);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Shadow lookup at the decision stage
  // ===========================================================================

  // The match used by the decision was taken one or more cycles earlier and kept up to
  // date by forwarding every allocation, drop and supersede of the tile. It must equal a
  // lookup made now, so that a packet never acts on a stale tag read, and a tile never
  // has two entries that match.
  logic [KeyW-1:0]    key_now;
  logic [Entries-1:0] shadow_match;

  assign key_now = {dec_desc.surface, dec_desc.tile_x, dec_desc.tile_y};

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      shadow_match[e] = ent_matchable[e] && ent_name[e] == key_now;
    end
  end

  a_shadow_match :
  assert property (dec_valid && !dec_desc.is_marker |-> (dec_match & ~ent_parity_bad) == shadow_match)
  else $error("tag stage match %h differs from a fresh lookup %h", dec_match, shadow_match);

  a_shadow_index :
  assert property (dec_valid && !dec_desc.is_marker && shadow_match != '0 |-> shadow_match[dec_index]);

  a_one_entry :
  assert property (dec_valid && !dec_desc.is_marker |-> $onehot0(shadow_match))
  else $error("tile key %h matches several entries", key_now);

  // A direct offer is the descriptor whose key HiZ showed one cycle earlier. A key that
  // differs means HiZ's S3 and S4 are out of step, and the early match names another tile.
  a_direct_after_peek :
  assert property (front_cache_desc_valid && front_cache_desc_direct |-> peek_valid_q)
  else $error("direct descriptor offered with no key shown in the previous cycle");

  a_direct_key :
  assert property (fast |-> key_dec == key_peek_q)
  else $error("direct descriptor key %h differs from the key compared early %h", key_dec, key_peek_q);

  // An allocation leaves no other entry of its tile matching
  a_alloc_alone :
  assert property (go_alloc |-> (shadow_match & ~supersede_onehot) == '0);

  // ===========================================================================
  // Lane writes
  // ===========================================================================

  // A lane write into an entry that was dropped or is filling is lost from the exact range
  for (genvar w = 0; w < 2 * LANES; w++) begin : g_lane_write
    a_write_resident :
    assert property (arb_tags_dirty_valid[w] |-> ent_state_q[arb_tags_dirty_entry[w][EntryW-1:0]] == 2'd2)
    else $error("lane write %0d granted into entry %0d, which is not resident", w, arb_tags_dirty_entry[w]);
  end

  // A quad sends its unpin only after every line it locked has been written, so a lane write
  // lands in an entry that keeps a pin after the unpins of the same cycle. A resident entry
  // with no pin left can be picked for write-back in the next cycle.
  logic [Entries-1:0][2:0] unpins_now;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      unpins_now[e] = '0;
      for (int l = 0; l < LANES; l++) begin
        unpins_now[e] = unpins_now[e] + 3'(early_cache_unpin_valid[l] && early_cache_unpin_entry[l] == CACHE_ENTRY_W'(e))
                                      + 3'(late_cache_unpin_valid[l] && late_cache_unpin_entry[l] == CACHE_ENTRY_W'(e));
      end
    end
  end

  for (genvar w = 0; w < 2 * LANES; w++) begin : g_lane_write_pinned
    a_write_pinned :
    assert property (arb_tags_dirty_valid[w] |->
                     ent_pins_q[arb_tags_dirty_entry[w][EntryW-1:0]] > (TAG_W + 1)'(unpins_now[arb_tags_dirty_entry[w][EntryW-1:0]]))
    else $error("lane write %0d granted into entry %0d, which no quad pins", w, arb_tags_dirty_entry[w]);
  end

  // ===========================================================================
  // Poison events from the split
  // ===========================================================================

  // The split names the entry of a packet it has popped, which is resident and pinned or,
  // for a packet with no tile access counted there, resident or written back and kept. An
  // event for any other entry poisons a tile that no packet has touched, and tells the tile
  // table and HiZ of it while an older copy of the tile may still be written back.
  a_split_poison_resident :
  assert property (split_tags_poison_valid |-> ent_state_q[split_tags_poison_entry[EntryW-1:0]] == 2'd2 ||
                   (ent_state_q[split_tags_poison_entry[EntryW-1:0]] == 2'd3 &&
                    !ent_wb_drop_q[split_tags_poison_entry[EntryW-1:0]]))
  else $error("split poison names entry %0d, which is not resident", split_tags_poison_entry);

  // A HiZ poison request waits until the tile table has taken the entry's RAW state
  a_hiz_poison_after_ttab :
  assert property (cache_hiz_poison_valid |-> !ent_ttab_pending_q[hiz_entry_q])
  else $error("HiZ poison request for entry %0d before its tile-state update was taken", hiz_entry_q);

  // ===========================================================================
  // Pins
  // ===========================================================================

  // A quad unpins only the entry its packet pinned, so every decrement finds a count
  for (genvar l = 0; l < LANES; l++) begin : g_unpin
    a_early_unpin_pinned :
    assert property (early_cache_unpin_valid[l] |-> ent_pins_q[early_cache_unpin_entry[l][EntryW-1:0]] != '0)
    else $error("early lane %0d unpins entry %0d, which holds no pin", l, early_cache_unpin_entry[l]);

    a_late_unpin_pinned :
    assert property (late_cache_unpin_valid[l] |-> ent_pins_q[late_cache_unpin_entry[l][EntryW-1:0]] != '0)
    else $error("late lane %0d unpins entry %0d, which holds no pin", l, late_cache_unpin_entry[l]);
  end

  // ===========================================================================
  // Poisoned tiles and kept tags
  // ===========================================================================

  // A packet marked poisoned, or one that finds its tile poisoned in any state, makes no
  // tile access: no entry, no pin, no fill, and it leaves marked through the miss queue
  logic poisoned_now;

  assign poisoned_now = dec_valid && !dec_desc.is_marker && (dec_desc.poisoned || (|(shadow_match & ent_poisoned_q)));

  a_poisoned_no_alloc :
  assert property (poisoned_now |-> no_tile_s2 && !go_alloc)
  else $error("packet of a poisoned tile %h allocated an entry", key_now);

  a_poisoned_marked :
  assert property (poisoned_now && (go_missq || go_hit) |->
                   tags_queue_grant.desc.poisoned && !tags_queue_grant.desc.direct_update)
  else $error("packet of a poisoned tile %h left the tag stage unmarked", key_now);

  // ===========================================================================
  // Packets with no tile access
  // ===========================================================================

  logic no_access_now;

  assign no_access_now = dec_valid && !dec_desc.is_marker && no_tile_s2;

  // A provisional cull is routed as a packet with no tile access and keeps its flag
  a_pending_no_access :
  assert property (dec_valid && !dec_desc.is_marker && dec_desc.cull_pending |-> no_tile_s2)
  else $error("provisionally culled packet of tile %h treated as a tile access", key_now);

  a_pending_kept :
  assert property (dec_valid && dec_desc.cull_pending && (go_hit || go_missq) |-> tags_queue_grant.desc.cull_pending)
  else $error("provisionally culled packet of tile %h lost its flag at the tag stage", key_now);

  // No entry, no units, no fill and no report touch, so the reference number and a pending
  // direct range of the tile are left as they were
  a_no_access_untouched :
  assert property (no_access_now |-> !go_alloc && !tags_units_take_valid && !tags_report_touch_valid)
  else $error("packet of tile %h with no tile access took an entry, units or a report touch", key_now);

  // A hit-queue packet with no tile access is counted at a resident entry, or at one that a
  // flush writes back and keeps, and no tile-using hit packet is counted
  a_pinless_entry :
  assert property (count_pinless |-> (ent_state_q[dec_index] == 2'd2 ||
                                      (ent_state_q[dec_index] == 2'd3 && !ent_wb_drop_q[dec_index])))
  else $error("pinless hit packet counted at entry %0d in state %0d", dec_index, ent_state_q[dec_index]);

  a_hit_counted_pinless :
  assert property (go_hit |-> tags_queue_grant.entry_counted == no_tile_s2)
  else $error("hit packet of tile %h counted %0d with no-tile %0d", key_now, tags_queue_grant.entry_counted,
              no_tile_s2);

  // The count never wraps in either direction
  a_pinless_no_overflow :
  assert property (count_pinless && !(split_tags_hit_done_valid && split_tags_hit_done_entry[EntryW-1:0] == dec_index)
                   |-> ent_pinless_q[dec_index] != '1)
  else $error("pinless count of entry %0d overflows", dec_index);

  a_pinless_no_underflow :
  assert property (split_tags_hit_done_valid |->
                   ent_pinless_q[split_tags_hit_done_entry[EntryW-1:0]] != '0 ||
                   (count_pinless && dec_index == split_tags_hit_done_entry[EntryW-1:0]))
  else $error("pinless hit packet done at entry %0d, which counts none", split_tags_hit_done_entry);

  // An entry with a pinless packet is never written back, dropped, freed or left
  a_pinless_not_picked :
  assert property (victim_wb || victim_drop |-> ent_pinless_q[victim_entry] == '0)
  else $error("entry %0d picked for write-back or drop with pinless hit packets", victim_entry);

  for (genvar e = 0; e < Entries; e++) begin : g_pinless
    a_pinless_not_free :
    assert property (ent_pinless_q[e] != '0 |-> ent_state_q[e] != 2'd0 && !leave_onehot[e])
    else $error("entry %0d freed or left with pinless hit packets", e);
  end

  // A kept tag holds no pin and no units, and its entry is not reused or filled
  for (genvar e = 0; e < Entries; e++) begin : g_kept
    a_kept_empty :
    assert property (ent_kept_q[e] |-> ent_state_q[e] == 2'd0 && ent_pins_q[e] == '0 && ent_poisoned_q[e])
    else $error("kept tag %0d holds pins or data", e);
  end

  a_kept_not_taken :
  assert property (go_alloc || tags_units_take_valid |-> !ent_kept_q[free_entry_q])
  else $error("entry %0d reused while its tag is kept", free_entry_q);

  a_kept_not_filled :
  assert property (tags_miss_alloc_valid |-> !ent_kept_q[tags_miss_alloc.entry[EntryW-1:0]])
  else $error("fill requested for kept entry %0d", tags_miss_alloc.entry);

endmodule

bind wz_dc_tags wz_dc_tags_chk #(
    .DCACHE_KB (DCACHE_KB),
    .HITQ_DEPTH(HITQ_DEPTH)
) u_dc_tags_chk (.*);
