// =============================================================================
// wz_early_test_chk.sv : Assertions on the early test ports
// =============================================================================

module wz_early_test_chk
  import wz_pkg::*;
#(
    parameter int unsigned INTERP_LAT = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         split_early_valid,
    input logic                         early_split_ready,
    input logic             [LANES-1:0] split_early_lane_valid,
    input logic                         early_interp_valid,
    input logic             [LANES-1:0] early_interp_lane_valid,
    input logic                         interp_early_valid,
    input logic             [LANES-1:0] interp_early_lane_valid,
    input logic             [LANES-1:0] early_order_result_valid,
    input logic                         order_early_result_ready,
    input wz_early_result_t [LANES-1:0] early_order_result,
    input logic             [LANES-1:0] early_front_release_valid,
    input logic                         test_valid,
    input logic                         result_in_ready
);

  /* verilator lint_off SYNCASYNCNET */  // the reset only disables the assertions here
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The interpolated depth arrives exactly when the group reaches the test stage
  a_interp_time :
  assert property (early_interp_valid |-> ##INTERP_LAT interp_early_valid && interp_early_lane_valid == $past(
      early_interp_lane_valid, INTERP_LAT
  ));
  a_interp_expected :
  assert property (interp_early_valid |-> $past(early_interp_valid, INTERP_LAT));

  // Results
  a_result_lane_order :
  assert property (early_order_result_valid[1] |-> early_order_result_valid[0]);
  a_result_stable :
  assert property (early_order_result_valid != '0 && !order_early_result_ready |=> $stable(
      early_order_result_valid
  ) && $stable(
      early_order_result
  ));
  a_result_killed :
  assert property (early_order_result_valid[0] && early_order_result[0].killed |->
                                    early_order_result[0].coverage == '0 && !early_order_result[0].needs_late);
  // Credits keep room in the result queue for every group in the pipeline
  a_result_room :
  assert property (test_valid |-> result_in_ready);
  a_input_lanes :
  assert property (split_early_valid |-> split_early_lane_valid[0]);
  c_input_pair :
  cover property (split_early_valid && split_early_lane_valid[1]);

  c_killed :
  cover property (early_order_result_valid[0] && order_early_result_ready && early_order_result[0].killed);
  c_backpressure :
  cover property (early_order_result_valid[0] && !order_early_result_ready);
  c_input_stall :
  cover property (split_early_valid && !early_split_ready);
  c_release :
  cover property (early_front_release_valid != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_early_test wz_early_test_chk #(
    .INTERP_LAT(INTERP_LAT)
) u_wz_early_test_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .split_early_valid        (split_early_valid),
    .early_split_ready        (early_split_ready),
    .split_early_lane_valid   (split_early_lane_valid),
    .early_interp_valid       (early_interp_valid),
    .early_interp_lane_valid  (early_interp_lane_valid),
    .interp_early_valid       (interp_early_valid),
    .interp_early_lane_valid  (interp_early_lane_valid),
    .early_order_result_valid (early_order_result_valid),
    .order_early_result_ready (order_early_result_ready),
    .early_order_result       (early_order_result),
    .early_front_release_valid(early_front_release_valid),
    .test_valid               (test_valid),
    .result_in_ready          (result_in_ready)
);
