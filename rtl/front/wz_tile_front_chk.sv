// =============================================================================
// wz_tile_front_chk.sv : Tile front handshake and bookkeeping assertions
// =============================================================================

module wz_tile_front_chk
  import wz_pkg::*;
#(
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             rast_pkt_ready,
    input logic                                             ctrl_front_hold,
    input logic                                             front_hiz_desc_valid,
    input logic                                             hiz_front_desc_ready,
    input wz_desc_t                                         front_hiz_desc,
    input logic                                             split_front_store_rd_valid,
    input logic           [STORE_IDX_W-1:0]                 split_front_store_rd_idx,
    input logic                                             hiz_front_cull_valid,
    input logic           [STORE_IDX_W-1:0]                 hiz_front_cull_store_idx,
    input logic                                             store_cull_in_ready,
    input logic                                             store_write_s1,
    input logic                                             store_alloc_ready,
    input logic           [STORE_IDX_W-1:0]                 store_idx_s1,
    input logic                                             store_free_in_ready,
    input logic                                             out_push,
    input logic                                             out_in_ready,
    input logic                                             conv_lo_valid,
    input logic                                             conv_hi_valid,
    input logic                                             conv_expected_valid,
    input logic           [DRAW_STATES-1:0][          15:0] draw_count_q,
    input logic           [    2*LANES-1:0]                 release_valid,
    input logic           [    2*LANES-1:0][DRAW_IDX_W-1:0] release_draw,
    input wz_draw_state_t [DRAW_STATES-1:0]                 front_all_draw_state,
    input logic                                             front_cache_surf_inval_valid,
    input logic                                             front_ttab_surf_inval_valid,
    input logic                                             front_hiz_surf_inval_valid
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // Ports in reset and under hold
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !rast_pkt_ready && !front_hiz_desc_valid &&
                   !front_cache_surf_inval_valid && !front_ttab_surf_inval_valid && !front_hiz_surf_inval_valid)
  else $error("%m: port active in reset");

  a_hold_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_front_hold |-> !rast_pkt_ready)
  else $error("%m: rasterizer port ready under hold");

  // ===========================================================================
  // Descriptor stream
  // ===========================================================================

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_hiz_desc_valid && !hiz_front_desc_ready |=> front_hiz_desc_valid && $stable(
      front_hiz_desc
  ))
  else $error("%m: descriptor changed before it was taken");

  a_desc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_hiz_desc_valid && !front_hiz_desc.is_marker |->
      front_hiz_desc.quad_mask != '0 && front_hiz_desc.quad_count == QUAD_COUNT_W'($countones(
      front_hiz_desc.quad_mask
  )))
  else $error("%m: quad count does not match the quad mask");

  a_marker_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_hiz_desc_valid && front_hiz_desc.is_marker |->
      front_hiz_desc.quad_mask == '0 && front_hiz_desc.quad_count == QUAD_COUNT_W'(1))
  else $error("%m: marker descriptor malformed");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_in_ready)
  else $error("%m: descriptor queue pushed while full");

  // ===========================================================================
  // Range pipeline latency
  // ===========================================================================

  a_conv_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      conv_lo_valid == conv_expected_valid && conv_hi_valid == conv_expected_valid)
  else $error("%m: converter latency differs from the range pipeline");

  // ===========================================================================
  // Packet store
  // ===========================================================================

  logic [QUADS_IN_FLIGHT-1:0] allocated_q;

  a_store_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_write_s1 |-> store_alloc_ready)
  else $error("%m: store written with no free entry");

  a_store_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) split_front_store_rd_valid |-> store_free_in_ready)
  else $error("%m: free list full on a store read");

  a_cull_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_front_cull_valid |-> store_cull_in_ready)
  else $error("%m: cull free list full on a cull");

  a_cull_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_front_cull_valid |-> allocated_q[hiz_front_cull_store_idx])
  else $error("%m: cull of a store entry that is not allocated");

  a_cull_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      hiz_front_cull_valid && split_front_store_rd_valid |-> hiz_front_cull_store_idx != split_front_store_rd_idx)
  else $error("%m: store entry freed by a cull and a read at once");

  a_store_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_front_store_rd_valid |-> allocated_q[split_front_store_rd_idx])
  else $error("%m: store read of an entry that is not allocated");

  a_store_alloc_unused :
  assert property (@(posedge clk) disable iff (!rst_n) store_write_s1 |-> !allocated_q[store_idx_s1])
  else $error("%m: store entry allocated twice");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      if (split_front_store_rd_valid) begin
        allocated_q[split_front_store_rd_idx] <= 1'b0;
      end
      if (hiz_front_cull_valid) begin
        allocated_q[hiz_front_cull_store_idx] <= 1'b0;
      end
      if (store_write_s1) begin
        allocated_q[store_idx_s1] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Draw counts and commits
  // ===========================================================================

  for (genvar draw = 0; draw < DRAW_STATES; draw++) begin : g_draw
    int unsigned releases;

    always_comb begin
      releases = 0;
      for (int port = 0; port < 2 * LANES; port++) begin
        if (release_valid[port] && release_draw[port] == DRAW_IDX_W'(draw)) begin
          releases++;
        end
      end
    end

    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) int'(draw_count_q[draw]) >= releases)
    else $error("%m: more releases than quads in flight for draw state %0d", draw);

    a_copy_when_free :
    assert property (@(posedge clk) disable iff (!rst_n) front_all_draw_state[draw] != $past(
        front_all_draw_state[draw]
    ) |-> $past(
        draw_count_q[draw]
    ) == '0)
    else $error("%m: draw state %0d replaced with quads in flight", draw);
  end

  a_cache_inval_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) front_cache_surf_inval_valid |=> !front_cache_surf_inval_valid)
  else $error("%m: cache invalidate longer than one cycle");

  a_hiz_inval_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) front_hiz_surf_inval_valid |=> !front_hiz_surf_inval_valid)
  else $error("%m: HiZ invalidate longer than one cycle");

  a_ttab_inval_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) front_ttab_surf_inval_valid |=> !front_ttab_surf_inval_valid)
  else $error("%m: tile table invalidate longer than one cycle");

endmodule

bind wz_tile_front wz_tile_front_chk #(
    .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
) u_tile_front_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .rast_pkt_ready              (rast_pkt_ready),
    .ctrl_front_hold             (ctrl_front_hold),
    .front_hiz_desc_valid        (front_hiz_desc_valid),
    .hiz_front_desc_ready        (hiz_front_desc_ready),
    .front_hiz_desc              (front_hiz_desc),
    .split_front_store_rd_valid  (split_front_store_rd_valid),
    .split_front_store_rd_idx    (split_front_store_rd_idx),
    .hiz_front_cull_valid        (hiz_front_cull_valid),
    .hiz_front_cull_store_idx    (hiz_front_cull_store_idx),
    .store_cull_in_ready         (u_packet_store.cull_in_ready),
    .store_write_s1              (store_write_s1),
    .store_alloc_ready           (store_alloc_ready),
    .store_idx_s1                (store_idx_s1),
    .store_free_in_ready         (u_packet_store.free_in_ready),
    .out_push                    (range_valid),
    .out_in_ready                (out_in_ready),
    .conv_lo_valid               (u_tile_range.conv_lo_valid),
    .conv_hi_valid               (u_tile_range.conv_hi_valid),
    .conv_expected_valid         (u_tile_range.conv_due),
    .draw_count_q                (draw_count_q),
    .release_valid               (release_valid),
    .release_draw                (release_draw),
    .front_all_draw_state        (front_all_draw_state),
    .front_cache_surf_inval_valid(front_cache_surf_inval_valid),
    .front_ttab_surf_inval_valid (front_ttab_surf_inval_valid),
    .front_hiz_surf_inval_valid  (front_hiz_surf_inval_valid)
);
