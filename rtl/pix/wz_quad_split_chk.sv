// =============================================================================
// wz_quad_split_chk.sv : Assertions on the data-stage split
// =============================================================================

module wz_quad_split_chk
  import wz_pkg::*;
#(
    parameter int unsigned RING_W = TAG_W
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic     [LANES-1:0] cache_split_head_valid,
    input logic     [LANES-1:0] split_cache_head_pop,
    input logic                 split_front_store_rd_valid,
    input logic     [LANES-1:0] split_order_hz_valid,
    input logic     [LANES-1:0] order_split_hz_grant,
    input logic                 split_early_valid,
    input logic                 early_split_ready,
    input logic     [LANES-1:0] split_early_lane_valid,
    input wz_quad_t [LANES-1:0] split_early_quad
);

  /* verilator lint_off SYNCASYNCNET */  // the reset only disables the assertions here
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Output stream
  a_out_lane_order :
  assert property (split_early_valid |-> split_early_lane_valid[0]);
  a_out_stable :
  assert property (split_early_valid && !early_split_ready |=> split_early_valid && $stable(
      split_early_lane_valid
  ) && $stable(
      split_early_quad
  ));
  a_out_tags :
  assert property (split_early_valid && split_early_lane_valid[1] |->
                               split_early_quad[1].tag == TAG_W'(RING_W'(split_early_quad[0].tag + 1'b1)));
  a_out_eight :
  assert property (split_early_valid && split_early_quad[0].samples_log2 == 2'd3 |->
                                !split_early_lane_valid[1]);

  // Hazard requests
  a_hz_lane_order :
  assert property (split_order_hz_valid[1] |-> split_order_hz_valid[0]);
  a_hz_grant_valid :
  assert property ((split_order_hz_valid & order_split_hz_grant) == order_split_hz_grant
                                     || split_order_hz_valid == '0);

  // Heads and the packet store
  a_pop_valid :
  assert property ((split_cache_head_pop & ~cache_split_head_valid) == '0);
  a_read_head :
  assert property (split_front_store_rd_valid |-> cache_split_head_valid != '0);

  c_two_lanes :
  cover property (split_early_valid && early_split_ready && split_early_lane_valid == 2'b11);
  c_refused :
  cover property (split_order_hz_valid[0] && !order_split_hz_grant[0]);
  c_both_heads :
  cover property (cache_split_head_valid == 2'b11);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_quad_split wz_quad_split_chk #(
    .RING_W(RingW)
) u_wz_quad_split_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cache_split_head_valid    (cache_split_head_valid),
    .split_cache_head_pop      (split_cache_head_pop),
    .split_front_store_rd_valid(split_front_store_rd_valid),
    .split_order_hz_valid      (split_order_hz_valid),
    .order_split_hz_grant      (order_split_hz_grant),
    .split_early_valid         (split_early_valid),
    .early_split_ready         (early_split_ready),
    .split_early_lane_valid    (split_early_lane_valid),
    .split_early_quad          (split_early_quad)
);
