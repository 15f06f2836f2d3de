// =============================================================================
// wz_dc_tag_victim_chk.sv : Victim choice and eviction lead checks
// =============================================================================

module wz_dc_tag_victim_chk #(
    parameter int unsigned ENTRIES    = 128,
    parameter int unsigned EVICT_LEAD = ENTRIES / 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [        ENTRIES-1:0] ent_resident,
    input logic [        ENTRIES-1:0] ent_writing,
    input logic [        ENTRIES-1:0] ent_busy,
    input logic [        ENTRIES-1:0] ent_kept,
    input logic [        ENTRIES-1:0] ent_leaving,
    input logic                       s2_wants_entry,
    input logic [                2:0] mode,
    input logic                       need_evict_q,
    input logic                       pick_wb,
    input logic                       pick_drop,
    input logic [$clog2(ENTRIES)-1:0] pick
);

  localparam logic [2:0] ModeEvict = 3'd3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic picked;
  logic lead_pick;
  int unsigned dropping;

  assign picked    = pick_wb || pick_drop;
  assign lead_pick = picked && (mode == ModeEvict) && !need_evict_q;
  assign dropping  = $countones(ent_leaving & ent_writing);

  // ===========================================================================
  // Victim state
  // ===========================================================================

  // Every mode picks a resident entry with no pin, no queued packet and no pinless hit-queue
  // packet. A filling entry and a kept poisoned tag are not resident.
  a_pick_resident_idle :
  assert property (picked |-> ent_resident[pick] && !ent_busy[pick] && !ent_kept[pick])
  else $error("victim entry %0d picked while pinned, queued, filling or kept", pick);

  // ===========================================================================
  // Eviction lead
  // ===========================================================================

  // An eviction for an entry alone starts only behind a cycle in which the head waited
  // with no free entry, and only while fewer than EVICT_LEAD dropping write-backs await
  // their responses
  a_lead_after_wait :
  assert property (lead_pick |-> $past(s2_wants_entry))
  else $error("eviction for an entry started although no packet waited for one");

  a_lead_bound :
  assert property (lead_pick |-> dropping < EVICT_LEAD)
  else $error("eviction for an entry started with %0d write-backs already dropping", dropping);

  c_lead_full :
  cover property (s2_wants_entry && dropping == EVICT_LEAD);

endmodule

bind wz_dc_tag_victim wz_dc_tag_victim_chk #(
    .ENTRIES   (ENTRIES),
    .EVICT_LEAD(EVICT_LEAD)
) u_dc_tag_victim_chk (.*);
