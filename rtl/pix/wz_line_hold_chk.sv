// =============================================================================
// wz_line_hold_chk.sv : Assertions on the held lines and park slots
// =============================================================================

module wz_line_hold_chk #(
    parameter int unsigned PARKS = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PARKS-1:0] park_valid_q,
    input logic [  PARKS:0] cand_valid,
    input logic [  PARKS:0] cand_blocked,
    input logic [  PARKS:0] cand_leave,
    input logic             hold_start_ready,
    input logic             hold_leave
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

  // A younger group leaves while an older one stays parked
  c_pass :
  cover property (park_valid_q[0] && !cand_leave[0] && hold_leave);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_line_hold wz_line_hold_chk #(
    .PARKS(PARKS)
) u_wz_line_hold_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .park_valid_q    (park_valid_q),
    .cand_valid      (cand_valid),
    .cand_blocked    (cand_blocked),
    .cand_leave      (cand_leave),
    .hold_start_ready(hold_start_ready),
    .hold_leave      (hold_leave)
);
