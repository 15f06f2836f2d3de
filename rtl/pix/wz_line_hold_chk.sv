// =============================================================================
// wz_line_hold_chk.sv : Assertions on the held lines and park slots
// =============================================================================

module wz_line_hold_chk
  import wz_pkg::*;
#(
    parameter  int unsigned PARKS = 1,
    parameter  int unsigned SLOTS = 6,
    parameter  int unsigned ENTRIES = 16,
    localparam int unsigned EntryW = $clog2(ENTRIES),
    localparam int unsigned SlotW = $clog2(SLOTS),
    localparam int unsigned CandW = $clog2(PARKS + 1)
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic            [PARKS-1:0]                       park_valid_q,
    input logic            [  PARKS:0]                       cand_valid,
    input logic            [  PARKS:0]                       cand_blocked,
    input logic            [  PARKS:0]                       cand_leave,
    input logic                                              hold_start_valid,
    input logic                                              hold_start_ready,
    input logic                                              hold_leave,
    input logic            [LANES-1:0]                       hold_pair_valid,
    input logic            [LANES-1:0][SlotW-1:0]            hold_pair_first,
    input logic            [LANES-1:0][SlotW-1:0]            hold_pair_second,
    input logic            [SLOTS-1:0]                       slot_new,
    input logic            [  PARKS:0][SLOTS-1:0]            cand_pending,
    input logic            [  PARKS:0][SLOTS-1:0]            cand_pending_next,
    input logic            [  PARKS:0][SLOTS-1:0]            cand_lead,
    input logic            [  PARKS:0][SLOTS-1:0]            cand_wait,
    input logic            [  PARKS:0][SLOTS-1:0][SlotW-1:0] cand_partner,
    input logic            [  PARKS:0][SLOTS-1:0][SlotW-1:0] cand_wait_slot,
    input wz_line_addr_t   [  PARKS:0][SLOTS-1:0]            cand_addr,
    input logic            [LANES-1:0]                       port_accept,
    input logic            [LANES-1:0][CandW-1:0]            port_cand,
    input logic            [LANES-1:0][SlotW-1:0]            port_slot,
    input wz_line_rd_req_t [LANES-1:0]                       hold_cache_rd_req,
    input logic            [LANES-1:0]                       cache_hold_rd_ready,
    input logic            [LANES-1:0]                       reread_show,
    input logic            [LANES-1:0][EntryW-1:0]           reread_entry,
    input logic            [  PARKS:0]                       cand_away,
    input logic            [ENTRIES-1:0]                     give_up
);

  /* verilator lint_off SYNCASYNCNET */  // the reset only disables the assertions here
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // One group leaves per cycle, never one that waits behind an older group of its tile
  a_one_leave :
  assert property ($onehot0(cand_leave) && (hold_leave == (cand_leave != '0)));
  a_leave_unblocked :
  assert property ((cand_leave & cand_blocked) == '0);
  a_leave_valid :
  assert property ((cand_leave & ~cand_valid) == '0);

  // Park slots fill from slot 0, and a full set takes no fresh group
  for (genvar park = 1; park < PARKS; park++) begin : g_packed
    a_packed :
    assert property (park_valid_q[park] |-> park_valid_q[park-1]);
  end
  a_full_refuses :
  assert property ((&park_valid_q) |-> !hold_start_ready);

  // A quad whose depth line holds other quad positions never holds one of its depth and
  // stencil locks without the other. Its lines enter either both held or both new.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_pair_entry
    a_pair_whole_entry :
    assert property (hold_start_valid && hold_start_ready && hold_pair_valid[lane] |->
                     slot_new[hold_pair_first[lane]] == slot_new[hold_pair_second[lane]]);
  end

  // The lead read carries the partner line and the partner is not taken before it
  for (genvar port = 0; port < LANES; port++) begin : g_pair_port
    a_pair_lead :
    assert property (port_accept[port] && cand_lead[port_cand[port]][port_slot[port]] |->
                     hold_cache_rd_req[port].pair && hold_cache_rd_req[port].lock
                     && hold_cache_rd_req[port].pair_addr
                        == cand_addr[port_cand[port]][cand_partner[port_cand[port]][port_slot[port]]]
                     && cand_pending[port_cand[port]][cand_partner[port_cand[port]][port_slot[port]]]);
    a_pair_only_lead :
    assert property (port_accept[port] && hold_cache_rd_req[port].pair |-> cand_lead[port_cand[port]][port_slot[port]]);
    c_pair_grant :
    cover property (port_accept[port] && hold_cache_rd_req[port].pair);
  end

  for (genvar cand = 0; cand <= PARKS; cand++) begin : g_pair_cand
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_partner_after_lead :
      assert property (cand_valid[cand] && cand_wait[cand][slot] && cand_pending[cand][cand_wait_slot[cand][slot]]
                       |-> cand_pending_next[cand][slot]);
    end
  end

  // A line given up to the late test is read again with a plain locked read, and no group
  // that holds it leaves before that read is accepted
  for (genvar port = 0; port < LANES; port++) begin : g_reread
    a_reread_plain :
    assert property (reread_show[port] |-> hold_cache_rd_req[port].lock && !hold_cache_rd_req[port].pair
                     && !port_accept[port]);
    a_reread_stable :
    assert property (reread_show[port] && !cache_hold_rd_ready[port] |=> reread_show[port]
                     && $stable(reread_entry[port]));
  end
  a_leave_present :
  assert property ((cand_leave & cand_away) == '0);
  c_give_up :
  cover property (give_up != '0);

  // A younger group leaves while an older one stays parked
  c_pass :
  cover property (park_valid_q[0] && !cand_leave[0] && hold_leave);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_line_hold wz_line_hold_chk #(
    .PARKS  (PARKS),
    .SLOTS  (SLOTS),
    .ENTRIES(LINE_ENTRIES)
) u_wz_line_hold_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .park_valid_q     (park_valid_q),
    .cand_valid       (cand_valid),
    .cand_blocked     (cand_blocked),
    .cand_leave       (cand_leave),
    .hold_start_valid (hold_start_valid),
    .hold_start_ready (hold_start_ready),
    .hold_leave       (hold_leave),
    .hold_pair_valid  (hold_pair_valid),
    .hold_pair_first  (hold_pair_first),
    .hold_pair_second (hold_pair_second),
    .slot_new         (slot_new),
    .cand_pending     (cand_pending),
    .cand_pending_next(cand_pending_next),
    .cand_lead        (cand_lead),
    .cand_wait        (cand_wait),
    .cand_partner     (cand_partner),
    .cand_wait_slot   (cand_wait_slot),
    .cand_addr        (cand_addr),
    .port_accept      (port_accept),
    .port_cand        (port_cand),
    .port_slot        (port_slot),
    .hold_cache_rd_req(hold_cache_rd_req),
    .cache_hold_rd_ready(cache_hold_rd_ready),
    .reread_show      (reread_show),
    .reread_entry     (reread_entry),
    .cand_away        (cand_away),
    .give_up          (give_up)
);
