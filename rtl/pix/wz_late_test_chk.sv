// =============================================================================
// wz_late_test_chk.sv : Assertions on the late test ports
// =============================================================================

module wz_late_test_chk
  import wz_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic           [LANES-1:0] order_late_req_valid,
    input logic                       late_order_req_ready,
    input logic           [LANES-1:0] late_order_result_valid,
    input logic           [LANES-1:0] late_order_hz_dec_valid,
    input wz_hazard_req_t [LANES-1:0] late_order_hz_dec
);

  /* verilator lint_off SYNCASYNCNET */  // the reset only disables the assertions here
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_req_lane_order :
  assert property (order_late_req_valid[1] |-> order_late_req_valid[0]);
  a_result_lane_order :
  assert property (late_order_result_valid[1] |-> late_order_result_valid[0]);
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_hz_counted :
    assert property (late_order_hz_dec_valid[lane] |->
                                   late_order_hz_dec[lane].needs_tile && late_order_hz_dec[lane].late_update);
  end

  c_req_stall :
  cover property (order_late_req_valid[0] && !late_order_req_ready);
  c_two_results :
  cover property (late_order_result_valid == 2'b11);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_late_test wz_late_test_chk u_wz_late_test_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .order_late_req_valid   (order_late_req_valid),
    .late_order_req_ready   (late_order_req_ready),
    .late_order_result_valid(late_order_result_valid),
    .late_order_hz_dec_valid(late_order_hz_dec_valid),
    .late_order_hz_dec      (late_order_hz_dec)
);
