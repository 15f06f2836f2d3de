// =============================================================================
// wz_quad_split_chk.sv : Assertions on the data-stage split
// =============================================================================

module wz_quad_split_chk
  import wz_pkg::*;
#(
    parameter int unsigned RING_W = TAG_W,
    parameter int unsigned QUEUES = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic           [            LANES-1:0] cache_split_head_valid,
    input logic           [            LANES-1:0] split_cache_head_pop,
    input logic                                   split_front_store_rd_valid,
    input logic           [            LANES-1:0] split_order_hz_valid,
    input wz_hazard_req_t [            LANES-1:0] split_order_hz_req,
    input logic           [            LANES-1:0] order_split_hz_grant,
    input logic                                   split_early_valid,
    input logic                                   early_split_ready,
    input logic           [            LANES-1:0] split_early_lane_valid,
    input wz_quad_t       [            LANES-1:0] split_early_quad,
    input logic                                   split_ctrl_culled_tile,
    input logic           [TILE_SAMPLE_CNT_W-1:0] split_ctrl_culled_samples,
    input logic                                   ctrl_all_abort_discard,
    input logic           [           QUEUES-1:0] split_here,
    input logic           [           QUEUES-1:0] advance,
    input wz_grant_t      [           QUEUES-1:0] front_grant,
    input logic           [           QUEUES-1:0] front_data_bad,
    input logic                                   select_queue,
    input logic           [            LANES-1:0] lane_granted,
    input wz_quad_t       [            LANES-1:0] out_quad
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

  // Provisional culls. The checker keeps its own note of each front packet's decision, taken
  // at its first granted quad from the refusal causes of that cycle.
  logic [           QUEUES-1:0] started_q;
  logic [           QUEUES-1:0] confirmed_q;
  logic [           QUEUES-1:0] counted_q;
  logic [           QUEUES-1:0] clean_now;
  logic [           QUEUES-1:0] confirmed_now;
  logic [           QUEUES-1:0] counted_now;
  logic                         count_expected;
  logic [TILE_SAMPLE_CNT_W-1:0] select_samples;

  assign select_samples = front_grant[select_queue].desc.sample_count;
  assign count_expected = (split_here != '0) && !started_q[select_queue] && clean_now[select_queue];

  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      clean_now[queue] = front_grant[queue].desc.cull_pending && !front_grant[queue].desc.poisoned &&
          !front_grant[queue].tile_poisoned && !front_data_bad[queue];
      confirmed_now[queue] = started_q[queue] ? confirmed_q[queue] : clean_now[queue];
      counted_now[queue] = counted_q[queue] || (split_here[queue] && count_expected);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= '0;
      confirmed_q <= '0;
      counted_q   <= '0;
    end else begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        if (advance[queue]) begin
          started_q[queue]   <= 1'b0;
          confirmed_q[queue] <= 1'b0;
          counted_q[queue]   <= 1'b0;
        end else if (split_here[queue]) begin
          started_q[queue]   <= 1'b1;
          confirmed_q[queue] <= confirmed_now[queue];
          counted_q[queue]   <= counted_now[queue];
        end
      end
    end
  end

  // Quads of a pending packet hold no pin and use no hazard count, whatever the decision
  for (genvar lane = 0; lane < LANES; lane++) begin : g_pending_lane
    a_pending_no_tile :
    assert property (lane_granted[lane] && front_grant[select_queue].desc.cull_pending |->
                     !out_quad[lane].needs_tile && !split_order_hz_req[lane].needs_tile &&
                     !split_order_hz_req[lane].late_update);
    a_confirmed_killed :
    assert property (lane_granted[lane] && front_grant[select_queue].desc.cull_pending &&
                     confirmed_now[select_queue] |-> out_quad[lane].coverage == '0);
    a_refused_poisoned :
    assert property (lane_granted[lane] && front_grant[select_queue].desc.cull_pending &&
                     !confirmed_now[select_queue] |-> out_quad[lane].poisoned);
  end

  // Each confirmed packet is counted once, at its first granted quad, with its samples
  a_count_once :
  assert property (split_ctrl_culled_tile == $past(count_expected));
  a_count_samples :
  assert property (split_ctrl_culled_tile |-> split_ctrl_culled_samples == $past(select_samples));
  a_count_idle :
  assert property (!split_ctrl_culled_tile |-> split_ctrl_culled_samples == '0);
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_pending_queue
    a_counted_at_exit :
    assert property (advance[queue] && front_grant[queue].desc.cull_pending |->
                     counted_now[queue] == confirmed_now[queue]);
  end

  c_two_lanes :
  cover property (split_early_valid && early_split_ready && split_early_lane_valid == 2'b11);
  c_refused :
  cover property (split_order_hz_valid[0] && !order_split_hz_grant[0]);
  c_both_heads :
  cover property (cache_split_head_valid == 2'b11);
  c_cull_confirmed :
  cover property (split_ctrl_culled_tile);
  c_cull_refused :
  cover property (lane_granted[0] && front_grant[select_queue].desc.cull_pending && !confirmed_now[select_queue]);
  c_cull_in_abort :
  cover property (split_ctrl_culled_tile && ctrl_all_abort_discard);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_quad_split wz_quad_split_chk #(
    .RING_W(RingW),
    .QUEUES(Queues)
) u_wz_quad_split_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cache_split_head_valid    (cache_split_head_valid),
    .split_cache_head_pop      (split_cache_head_pop),
    .split_front_store_rd_valid(split_front_store_rd_valid),
    .split_order_hz_valid      (split_order_hz_valid),
    .split_order_hz_req        (split_order_hz_req),
    .order_split_hz_grant      (order_split_hz_grant),
    .split_early_valid         (split_early_valid),
    .early_split_ready         (early_split_ready),
    .split_early_lane_valid    (split_early_lane_valid),
    .split_early_quad          (split_early_quad),
    .split_ctrl_culled_tile    (split_ctrl_culled_tile),
    .split_ctrl_culled_samples (split_ctrl_culled_samples),
    .ctrl_all_abort_discard    (ctrl_all_abort_discard),
    .split_here                (split_here),
    .advance                   (advance),
    .front_grant               (front_grant),
    .front_data_bad            (front_data_bad),
    .select_queue              (select_queue),
    .lane_granted              (lane_granted),
    .out_quad                  (out_quad)
);
