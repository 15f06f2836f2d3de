// =============================================================================
// wz_dc_tags_chk.sv : Tag stage lookup forwarding checks
// =============================================================================

module wz_dc_tags_chk
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT
) (
    input logic                                                                      clk,
    input logic                                                                      rst_n,
    input logic                                                                      s2_valid_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only the tile fields are compared
    input wz_desc_t                                                                  desc_s2_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [        dc_units(DCACHE_KB)-1:0]                                match_s2_q,
    input logic     [$clog2(dc_units(DCACHE_KB))-1:0]                                index_s2_q,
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
    input logic                                                                      s2_advance,
    input logic                                                                      tag_ok,
    input logic                                                                      wants_alloc,
    input logic                                                                      free_entry_valid_q,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                ent_notify_pending,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                ent_has_successor_q,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                free_vec,
    input logic     [        dc_units(DCACHE_KB)-1:0]                                report_tags_hold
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

  assign key_now = {desc_s2_q.surface, desc_s2_q.tile_x, desc_s2_q.tile_y};

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      shadow_match[e] = ent_matchable[e] && ent_name[e] == key_now;
    end
  end

  a_shadow_match :
  assert property (s2_valid_q && !desc_s2_q.is_marker |-> (match_s2_q & ~ent_parity_bad) == shadow_match)
  else $error("tag stage match %h differs from a fresh lookup %h", match_s2_q, shadow_match);

  a_shadow_index :
  assert property (s2_valid_q && !desc_s2_q.is_marker && shadow_match != '0 |-> shadow_match[index_s2_q]);

  a_one_entry :
  assert property (s2_valid_q && !desc_s2_q.is_marker |-> $onehot0(shadow_match))
  else $error("tile key %h matches several entries", key_now);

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

  // ===========================================================================
  // Poison events from the split
  // ===========================================================================

  // The split names the entry of a packet it has popped, which is resident and pinned. An
  // event for any other entry poisons a tile that no packet has touched, and tells the
  // tile table and HiZ of it while an older copy of the tile may still be written back.
  a_split_poison_resident :
  assert property (split_tags_poison_valid |-> ent_state_q[split_tags_poison_entry[EntryW-1:0]] == 2'd2)
  else $error("split poison names entry %0d, which is not resident", split_tags_poison_entry);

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
  // Entry waits
  // ===========================================================================

  // A packet that waits for an entry, with its sequence tags taken, while a free entry is kept
  // only by an exact report, must get that entry back soon, because HiZ takes reports only
  // through the lookup stage that the waiting packet holds. HeldWaitMax covers the release wait
  // of the tag stage and its two registers. Waits for tags, units or queue room are not counted.
  localparam int unsigned HeldWaitMax = 24;

  logic [                Entries-1:0] held_free;
  logic [$clog2(HeldWaitMax + 1)-1:0] held_wait_q;

  for (genvar e = 0; e < Entries; e++) begin : g_held_free
    assign held_free[e] = (ent_state_q[e] == 2'd0) && report_tags_hold[e] && !ent_notify_pending[e] &&
        !ent_has_successor_q[e];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_wait_q <= '0;
    end else if (s2_valid_q && tag_ok && !s2_advance && wants_alloc && !free_entry_valid_q && !(|free_vec) &&
                 (|held_free)) begin
      if (held_wait_q != HeldWaitMax[$bits(held_wait_q)-1:0]) begin
        held_wait_q <= held_wait_q + 1'b1;
      end
    end else begin
      held_wait_q <= '0;
    end
  end

  a_held_entry_wait :
  assert property (held_wait_q != HeldWaitMax[$bits(held_wait_q)-1:0])
  else $error("a packet waited %0d cycles for an entry that only exact reports hold", HeldWaitMax);

endmodule

bind wz_dc_tags wz_dc_tags_chk #(.DCACHE_KB(DCACHE_KB)) u_dc_tags_chk (.*);
