// =============================================================================
// wz_order_tracker_chk.sv : Ordering tracker handshake and invariant assertions
// =============================================================================

module wz_order_tracker_chk
  import wz_pkg::*;
#(
    parameter  int unsigned QUADS_IN_FLIGHT = 512,
    localparam int unsigned RingEntries     = order_ring_entries(QUADS_IN_FLIGHT),
    localparam int unsigned RingW           = $clog2(RingEntries),
    localparam int unsigned SlotW           = $clog2(QUADS_IN_FLIGHT),
    localparam int unsigned HazardW         = $clog2(QUADS_IN_FLIGHT),
    localparam int unsigned CountW          = 3,
    localparam int unsigned PendingW        = HazardW + 1,
    localparam int unsigned DecPorts        = 3 * LANES,
    localparam int unsigned HazardEntries   = QUADS_IN_FLIGHT
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              cache_order_alloc_valid,
    input logic                                              order_cache_alloc_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // quad count, marker bit and tag bits only
    input wz_desc_t                                          cache_order_alloc_desc,
    input logic             [        TAG_W-1:0]              order_all_ring_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [        LANES-1:0]              split_order_hz_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the tag is checked
    input wz_hazard_req_t   [        LANES-1:0]              split_order_hz_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [        LANES-1:0]              order_split_hz_grant,
    input logic             [        LANES-1:0]              early_order_result_valid,
    input logic                                              order_early_result_ready,
    input wz_early_result_t [        LANES-1:0]              early_order_result,
    input logic                                              shd_issue_valid,
    input logic                                              shd_issue_ready,
    input logic             [        LANES-1:0]              shd_issue_lane_valid,
    input wz_shader_issue_t [        LANES-1:0]              shd_issue_quad,
    input logic                                              shd_return_ready,
    input logic             [        LANES-1:0]              order_late_req_valid,
    input logic                                              late_order_req_ready,
    input wz_late_req_t     [        LANES-1:0]              order_late_req,
    input logic                                              cbe_valid,
    input logic                                              cbe_ready,
    input logic             [        LANES-1:0]              cbe_lane_valid,
    input wz_cbe_quad_t     [        LANES-1:0]              cbe_quad,
    input logic                                              order_ctrl_fault_valid,
    input logic                                              ctrl_order_fault_ready,
    input wz_fault_rec_t                                     order_ctrl_fault,
    input logic                                              ctrl_all_abort_discard,
    input logic             [HazardEntries-1:0][ CountW-1:0] hazard_count,
    input logic             [HazardEntries-1:0]              hazard_parity,
    input logic             [        LANES-1:0]              hazard_grant_valid,
    input logic             [        LANES-1:0]              hazard_grant_counted,
    input logic             [        LANES-1:0][HazardW-1:0] hazard_grant_idx,
    input logic             [     DecPorts-1:0]              hazard_dec_valid,
    input logic             [     DecPorts-1:0][HazardW-1:0] hazard_dec_idx,
    input logic             [     PendingW-1:0]              hazard_pending,
    input logic             [        LANES-1:0]              late_done,
    input logic             [        LANES-1:0]              late_kind,
    input logic             [        LANES-1:0][  RingW-1:0] late_entry_tag,
    input logic             [        LANES-1:0][  RingW-1:0] late_result_tag,
    input logic             [        LANES-1:0][HazardW-1:0] hazard_req_idx,
    input logic                                              hazard_req_in_window,
    input logic                                              hazard_recovering
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !order_cache_alloc_ready && !order_early_result_ready &&
      !shd_return_ready && !shd_issue_valid && !cbe_valid && (order_late_req_valid == '0) &&
      (order_split_hz_grant == '0) && !order_ctrl_fault_valid)
  else $error("%m: handshake active in reset");

  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  a_return_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q |-> shd_return_ready)
  else $error("%m: shader return not ready outside reset");

  // ===========================================================================
  // Lane rules
  // ===========================================================================

  a_grant_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!order_split_hz_grant[1] || order_split_hz_grant[0]) &&
      ((order_split_hz_grant & ~split_order_hz_valid) == '0))
  else $error("%m: grant without request or lane 1 alone");

  // The oldest quad of the ring is never held, so the ring always drains
  a_head_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && split_order_hz_valid[0] &&
      (split_order_hz_req[0].tag[RingW-1:0] == order_all_ring_head[RingW-1:0]) |-> order_split_hz_grant[0])
  else $error("%m: ring head quad held");

  // Per-position order: a quad that needs the tile is granted past the table only as the ring
  // head, so its entry holds no count, applied or in flight, of an older late update. Lane 1
  // is granted only beside lane 0, whose increment of this cycle is older.
  for (genvar l = 0; l < LANES; l++) begin : g_position_order
    logic head;
    assign head = split_order_hz_req[l].tag[RingW-1:0] == order_all_ring_head[RingW-1:0];

    a_position_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_split_hz_grant[l] && split_order_hz_req[l].needs_tile && !head |->
        hazard_count[hazard_req_idx[l]] == '0 &&
        !((l == 1) && split_order_hz_req[0].late_update && hazard_req_idx[0] == hazard_req_idx[l]) &&
        !(hazard_grant_valid[0] && hazard_grant_idx[0] == hazard_req_idx[l]) &&
        !(hazard_grant_valid[1] && hazard_grant_idx[1] == hazard_req_idx[l]))
    else $error("%m: lane %0d passed a pending late update of its entry", l);
  end

  // Release bound: two cycles after the last late update with none pending, a request in the
  // slot window is granted
  logic [1:0] hazard_quiet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hazard_quiet_q <= '0;
    end else begin
      hazard_quiet_q <= {
        hazard_quiet_q[0],
        (hazard_pending == '0) && (hazard_dec_valid == '0) &&
                         (hazard_grant_valid == '0) && !(order_split_hz_grant[0] && split_order_hz_req[0].late_update) &&
                         !(order_split_hz_grant[1] && split_order_hz_req[1].late_update)
      };
    end
  end

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && hazard_quiet_q == 2'b11 && !hazard_recovering && split_order_hz_valid[0] &&
      hazard_req_in_window |-> order_split_hz_grant[0])
  else $error("%m: request held with no late update pending");

  a_issue_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) shd_issue_valid |-> shd_issue_lane_valid[0])
  else $error("%m: shader issue without lane 0");

  a_cbe_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) cbe_valid |-> cbe_lane_valid[0])
  else $error("%m: color back end transfer without lane 0");

  a_late_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) order_late_req_valid[1] |-> order_late_req_valid[0])
  else $error("%m: late request on lane 1 alone");

  for (genvar l = 0; l < LANES; l++) begin : g_result_slot
    logic [SlotW-1:0] slot;
    logic [SlotW-1:0] tag_slot;
    assign slot     = early_order_result[l].slot[SlotW-1:0];
    assign tag_slot = early_order_result[l].tag[SlotW-1:0];

    a_result_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        order_early_result_ready && early_order_result_valid[l] |-> slot == tag_slot)
    else $error("%m: early result slot does not match its tag");
  end

  // ===========================================================================
  // Handshake stability
  // ===========================================================================

  a_issue_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      shd_issue_valid && !shd_issue_ready |=> shd_issue_valid && $stable(
      shd_issue_lane_valid
  ) && $stable(
      shd_issue_quad
  ))
  else $error("%m: shader issue changed before it was taken");

  a_cbe_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cbe_valid && !cbe_ready |=> cbe_valid && $stable(
      cbe_lane_valid
  ) && $stable(
      cbe_quad
  ))
  else $error("%m: color back end transfer changed before it was taken");

  a_late_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (order_late_req_valid != '0) && !late_order_req_ready |=>
      $stable(
      order_late_req_valid
  ) && $stable(
      order_late_req
  ))
  else $error("%m: late request changed before it was taken");

  a_fault_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_ctrl_fault_valid && !ctrl_order_fault_ready |=> order_ctrl_fault_valid &&
      $stable(
      order_ctrl_fault
  ))
  else $error("%m: fault record changed before it was taken");

  // ===========================================================================
  // Abort in discard mode
  // ===========================================================================

  for (genvar l = 0; l < LANES; l++) begin : g_abort
    a_aborted_empty :
    assert property (@(posedge clk) disable iff (!rst_n) cbe_valid && cbe_lane_valid[l] && cbe_quad[l].aborted |->
                     cbe_quad[l].coverage == '0)
    else $error("%m: aborted quad reported with coverage");

    a_aborted_in_discard :
    assert property (@(posedge clk) disable iff (!rst_n) cbe_valid && cbe_lane_valid[l] && cbe_quad[l].aborted |->
                     ctrl_all_abort_discard)
    else $error("%m: aborted quad reported outside a discard");
  end

  // ===========================================================================
  // Tags: unique while outstanding, reported in ring order
  // ===========================================================================

  // Tags are compared as positions in the allocation stream, counted from reset
  logic [RingEntries-1:0]            outstanding_q;
  logic [           31:0]            alloc_total_q;
  logic                              cbe_seen_q;
  logic [           31:0]            cbe_last_q;
  logic                              late_seen_q;
  logic [           31:0]            late_last_q;
  logic                              issue_fire;
  logic                              cbe_fire;
  logic                              late_fire;
  logic [      LANES-1:0][RingW-1:0] issue_tag;
  logic [      LANES-1:0][RingW-1:0] cbe_tag;
  logic [      LANES-1:0][RingW-1:0] late_tag;
  logic [      LANES-1:0][     31:0] cbe_pos;
  logic [      LANES-1:0][     31:0] late_pos;
  logic [           31:0]            head_total_q;
  logic [      RingW-1:0]            head_last_q;
  logic [           31:0]            head_now;

  assign issue_fire = shd_issue_valid && shd_issue_ready;
  assign cbe_fire   = cbe_valid && cbe_ready;
  assign late_fire  = (order_late_req_valid != '0) && late_order_req_ready;

  assign head_now   = head_total_q + 32'(RingW'(order_all_ring_head[RingW-1:0] - head_last_q));

  function automatic logic [31:0] stream_pos(input logic [RingW-1:0] tag);
    logic [RingW-1:0] back;
    back = RingW'(alloc_total_q - 32'd1) - tag;
    return alloc_total_q - 32'd1 - 32'(back);
  endfunction

  for (genvar l = 0; l < LANES; l++) begin : g_tag
    assign issue_tag[l] = shd_issue_quad[l].tag[RingW-1:0];
    assign cbe_tag[l]   = cbe_quad[l].tag[RingW-1:0];
    assign late_tag[l]  = order_late_req[l].quad.tag[RingW-1:0];
    assign cbe_pos[l]   = stream_pos(cbe_tag[l]);
    assign late_pos[l]  = stream_pos(late_tag[l]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      alloc_total_q <= '0;
      cbe_seen_q    <= 1'b0;
      cbe_last_q    <= '0;
      late_seen_q   <= 1'b0;
      late_last_q   <= '0;
      head_total_q  <= '0;
      head_last_q   <= '0;
    end else begin
      head_last_q  <= order_all_ring_head[RingW-1:0];
      head_total_q <= head_now;
      if (cache_order_alloc_valid && order_cache_alloc_ready) begin
        alloc_total_q <= alloc_total_q + (cache_order_alloc_desc.is_marker ? 32'd1 :
            32'(cache_order_alloc_desc.quad_count));
      end
      for (int l = 0; l < LANES; l++) begin
        if (cbe_fire && cbe_lane_valid[l]) begin
          outstanding_q[cbe_tag[l]] <= 1'b0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (issue_fire && shd_issue_lane_valid[l]) begin
          outstanding_q[issue_tag[l]] <= 1'b1;
        end
      end
      if (cbe_fire) begin
        cbe_seen_q <= 1'b1;
        cbe_last_q <= cbe_lane_valid[1] ? cbe_pos[1] : cbe_pos[0];
      end
      if (late_fire) begin
        late_seen_q <= 1'b1;
        late_last_q <= order_late_req_valid[1] ? late_pos[1] : late_pos[0];
      end
    end
  end

  a_issue_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_fire |-> !outstanding_q[issue_tag[0]] &&
      !(shd_issue_lane_valid[1] && (outstanding_q[issue_tag[1]] || issue_tag[1] == issue_tag[0])))
  else $error("%m: tag issued twice while outstanding");

  a_cbe_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbe_fire |-> outstanding_q[cbe_tag[0]] && (!cbe_lane_valid[1] || outstanding_q[cbe_tag[1]]))
  else $error("%m: color back end transfer for a tag never issued");

  a_cbe_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbe_fire |-> (!cbe_seen_q || cbe_pos[0] > cbe_last_q) && (!cbe_lane_valid[1] || cbe_pos[1] > cbe_pos[0]))
  else $error("%m: color back end out of ring order (%0d %0d after %0d)", cbe_pos[0], cbe_pos[1], cbe_last_q);

  a_late_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_fire |-> (!late_seen_q || late_pos[0] > late_last_q) &&
      (!order_late_req_valid[1] || late_pos[1] > late_pos[0]))
  else $error("%m: late requests out of ring order");

  a_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cbe_fire |-> (cbe_lane_valid[1] ? cbe_pos[1] : cbe_pos[0]) < head_now)
  else $error("%m: quad reported before it left the ring");

  // Late results come back in request order, so each matches the entry it completes
  for (genvar l = 0; l < LANES; l++) begin : g_late_match
    a_late_result_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        late_done[l] && late_kind[l] |-> late_result_tag[l] == late_entry_tag[l])
    else $error("%m: late result does not match the entry it completes");
  end

  // ===========================================================================
  // Hazard counts
  // ===========================================================================

  // Decrements of one entry in a cycle never exceed its count plus the increments
  logic [DecPorts-1:0] underflow;

  always_comb begin
    for (int p = 0; p < DecPorts; p++) begin
      int unsigned decs;
      int unsigned incs;
      logic [HazardW-1:0] idx;
      idx  = hazard_dec_idx[p];
      decs = 0;
      incs = 0;
      for (int q = 0; q < DecPorts; q++) begin
        decs += 32'(hazard_dec_valid[q] && (hazard_dec_idx[q] == idx));
      end
      for (int l = 0; l < LANES; l++) begin
        incs += 32'(hazard_grant_valid[l] && hazard_grant_counted[l] && (hazard_grant_idx[l] == idx));
      end
      underflow[p] = hazard_dec_valid[p] && ((^hazard_count[idx]) == hazard_parity[idx]) &&
          (32'(hazard_count[idx]) + incs < decs);
    end
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) underflow == '0)
  else $error("%m: hazard count decremented below zero");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) hazard_pending <= PendingW'(QUADS_IN_FLIGHT))
  else $error("%m: more counted quads than slots");

  // An entry's count never passes the largest value of its field
  logic [HazardEntries-1:0] count_overflow;

  always_comb begin
    for (int e = 0; e < HazardEntries; e++) begin
      int unsigned incs;
      incs = 0;
      for (int l = 0; l < LANES; l++) begin
        incs += 32'(hazard_grant_valid[l] && hazard_grant_counted[l] && (32'(hazard_grant_idx[l]) == e));
      end
      count_overflow[e] = (32'(hazard_count[e]) + incs) > ((32'd1 << CountW) - 1);
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_overflow == '0)
  else $error("%m: hazard count beyond its field");

endmodule

bind wz_order_tracker wz_order_tracker_chk #(
    .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
) u_order_tracker_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cache_order_alloc_valid(cache_order_alloc_valid),
    .order_cache_alloc_ready(order_cache_alloc_ready),
    .cache_order_alloc_desc(cache_order_alloc_desc),
    .order_all_ring_head(order_all_ring_head),
    .split_order_hz_valid(split_order_hz_valid),
    .split_order_hz_req(split_order_hz_req),
    .order_split_hz_grant(order_split_hz_grant),
    .early_order_result_valid(early_order_result_valid),
    .order_early_result_ready(order_early_result_ready),
    .early_order_result(early_order_result),
    .shd_issue_valid(shd_issue_valid),
    .shd_issue_ready(shd_issue_ready),
    .shd_issue_lane_valid(shd_issue_lane_valid),
    .shd_issue_quad(shd_issue_quad),
    .shd_return_ready(shd_return_ready),
    .order_late_req_valid(order_late_req_valid),
    .late_order_req_ready(late_order_req_ready),
    .order_late_req(order_late_req),
    .cbe_valid(cbe_valid),
    .cbe_ready(cbe_ready),
    .cbe_lane_valid(cbe_lane_valid),
    .cbe_quad(cbe_quad),
    .order_ctrl_fault_valid(order_ctrl_fault_valid),
    .ctrl_order_fault_ready(ctrl_order_fault_ready),
    .order_ctrl_fault(order_ctrl_fault),
    .ctrl_all_abort_discard(ctrl_all_abort_discard),
    .hazard_count(u_hazard.count_q),
    .hazard_parity(u_hazard.parity_q),
    .hazard_grant_valid(u_hazard.inc_valid_q),
    .hazard_grant_counted(u_hazard.inc_valid_q),
    .hazard_grant_idx(u_hazard.inc_idx_q),
    .hazard_dec_valid(u_hazard.dec_valid_q),
    .hazard_dec_idx(u_hazard.dec_idx_q),
    .hazard_pending(u_hazard.pending_q),
    .late_done(u_retire.done),
    .late_kind({u_retire.head_comp[1].kind == 2'd3, u_retire.head_comp[0].kind == 2'd3}),
    .late_entry_tag({u_retire.head_comp[1].tag, u_retire.head_comp[0].tag}),
    .late_result_tag({
      (u_retire.head_comp[0].kind == 2'd3) ? u_retire.head_late[1].tag[RingW-1:0] :
                               u_retire.head_late[0].tag[RingW-1:0],
      u_retire.head_late[0].tag[RingW-1:0]
    }),
    .hazard_req_idx(u_hazard.req_idx),
    .hazard_req_in_window(u_hazard.req_in_window[0]),
    .hazard_recovering((u_hazard.state_q != 2'd0) || u_hazard.any_parity_error)
);
