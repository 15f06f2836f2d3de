// =============================================================================
// wz_order_formal.sv : Hazard table order and release bound proof harness
// =============================================================================

// The table sees four quad positions. Positions 0 and 1 share a table entry, so
// the proof covers the aliased case. Shadow counts per exact position stand for
// the counted quads granted and not yet released by the late test.
module wz_order_formal
  import wz_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [LANES-1:0]      req_valid,
    input logic [LANES-1:0][1:0] req_position,
    input logic [LANES-1:0][3:0] req_tag,
    input logic [LANES-1:0]      req_needs_tile,
    input logic [LANES-1:0]      req_late_update,
    input logic [      3:0]      ring_head,
    input logic [LANES-1:0]      dec_valid,
    input logic [LANES-1:0][1:0] dec_position
);

  localparam int unsigned QuadsInFlight = 8;
  localparam int unsigned HazardW = 3;
  localparam int unsigned Positions = 4;

  // Quad indices 0 and 9 differ in key bits 0 and 3, which fold together
  function automatic wz_hazard_req_t position_req(input logic [1:0] position);
    wz_hazard_req_t req;
    req = '0;
    case (position)
      2'd0: req.quad_idx = 4'd0;
      2'd1: req.quad_idx = 4'd9;
      2'd2: req.quad_idx = 4'd1;
      default: req.tile_x = 12'd1;
    endcase
    return req;
  endfunction

  // ===========================================================================
  // Design under proof
  // ===========================================================================

  wz_hazard_req_t [LANES-1:0] split_req;
  wz_hazard_req_t [LANES-1:0] dec_req;
  logic           [LANES-1:0] grant;

  for (genvar l = 0; l < LANES; l++) begin : g_req
    always_comb begin
      split_req[l]             = position_req(req_position[l]);
      split_req[l].tag         = TAG_W'(req_tag[l]);
      split_req[l].needs_tile  = req_needs_tile[l];
      split_req[l].late_update = req_late_update[l];
      dec_req[l]               = position_req(dec_position[l]);
    end
  end

  wz_hazard_table #(
      .QUADS_IN_FLIGHT(QuadsInFlight)
  ) u_hazard (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .active                 (1'b1),
      .ring_head              (ring_head),
      .split_order_hz_valid   (req_valid),
      .split_order_hz_req     (split_req),
      .order_split_hz_grant   (grant),
      .grant_valid            (),
      .grant_tag              (),
      .grant_counted          (),
      .late_order_hz_dec_valid(dec_valid),
      .late_order_hz_dec      (dec_req),
      .killed_dec_valid       ('0),
      .killed_dec             ('0),
      .skip_dec_valid         ('0),
      .skip_dec               ('0),
      .hazard_fault_valid     (),
      .hazard_fault           (),
      .hazard_fault_ready     (1'b1),
      .hazard_idle            ()
  );

  // ===========================================================================
  // Shadow counts
  // ===========================================================================

  logic [Positions-1:0][3:0] shadow_q;
  logic [Positions-1:0][3:0] shadow_next;
  logic [          5:0]      shadow_total;
  logic [          1:0]      quiet_q;
  logic                      counted_grant;
  // The harness starts in reset: formal initial value, not design state
  logic                      reset_done_q = 1'b0;

  assign counted_grant = (grant[0] && req_late_update[0]) || (grant[1] && req_late_update[1]);

  always_comb begin
    shadow_total = '0;
    for (int p = 0; p < Positions; p++) begin
      shadow_next[p] = shadow_q[p];
      for (int l = 0; l < LANES; l++) begin
        if (grant[l] && req_late_update[l] && req_position[l] == 2'(p))
          shadow_next[p] = shadow_next[p] + 4'd1;
        if (dec_valid[l] && dec_position[l] == 2'(p)) shadow_next[p] = shadow_next[p] - 4'd1;
      end
      shadow_total = shadow_total + 6'(shadow_q[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      quiet_q  <= '0;
    end else begin
      shadow_q <= shadow_next;
      quiet_q  <= {quiet_q[0], (shadow_total == '0) && (dec_valid == '0) && !counted_grant};
    end
  end

  always_ff @(posedge clk) begin
    reset_done_q <= 1'b1;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  always_comb begin
    assume (rst_n == reset_done_q);

    // Lane 1 moves only with lane 0, and the late test releases only counted quads
    assume (!req_valid[1] || req_valid[0]);
    assume (!dec_valid[0] || shadow_q[dec_position[0]] != '0);
    assume (!dec_valid[1] || (shadow_q[dec_position[1]] >
                              ((dec_valid[0] && dec_position[0] == dec_position[1]) ? 4'd1 : 4'd0)));

    // No more counted quads than slots
    assume (shadow_total < 6'd6 || req_late_update == '0);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [LANES-1:0] head_req;
  logic [LANES-1:0] in_window;
  logic [LANES-1:0] order_ok;

  for (genvar l = 0; l < LANES; l++) begin : g_prop
    assign head_req[l] = req_tag[l] == ring_head;
    assign in_window[l] = !(4'(req_tag[l] - ring_head) >= 4'd8);

    // A needs-tile quad never passes a pending counted quad of its own position,
    // including lane 0's grant in the same cycle, unless it is the ring head
    assign order_ok[l] = !(rst_n && grant[l] && req_needs_tile[l] && !head_req[l]) ||
        ((shadow_q[req_position[l]] == '0) &&
         !((l == 1) && grant[0] && req_late_update[0] && (req_position[0] == req_position[l])));
  end

  // Helper invariants: each table entry equals the shadow counts that hash to it,
  // less increments not yet applied and plus decrements not yet applied
  logic [7:0][4:0] expected;

  always_comb begin
    expected    = '0;
    expected[0] = 5'(shadow_q[0]) + 5'(shadow_q[1]);
    expected[1] = 5'(shadow_q[2]);
    expected[2] = 5'(shadow_q[3]);
    for (int l = 0; l < LANES; l++) begin
      if (u_hazard.inc_valid_q[l]) expected[u_hazard.inc_idx_q[l]] = expected[u_hazard.inc_idx_q[l]] - 5'd1;
    end
    for (int p = 0; p < 3 * LANES; p++) begin
      if (u_hazard.dec_valid_q[p]) expected[u_hazard.dec_idx_q[p]] = expected[u_hazard.dec_idx_q[p]] + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int e = 0; e < 8; e++) begin
        assert (5'(u_hazard.count_q[e]) == expected[e]);
        assert (u_hazard.parity_q[e] == ^u_hazard.count_q[e]);
      end
      assert (shadow_total <= 6'd8);
      for (int p = 0; p < Positions; p++) begin
        assert (shadow_q[p] <= 4'd8);
      end
      assert (u_hazard.state_q == 2'd0);
      for (int l = 0; l < LANES; l++) begin
        assert (!u_hazard.inc_valid_q[l] || u_hazard.inc_idx_q[l] <= 3'd2);
      end
      for (int p = 0; p < 3 * LANES; p++) begin
        assert (!u_hazard.dec_valid_q[p] || (p < LANES && u_hazard.dec_idx_q[p] <= 3'd2));
      end
      a_position_order : assert (order_ok == '1);

      // The ring head is never held
      a_head_release : assert (!(req_valid[0] && head_req[0]) || grant[0]);

      // Two cycles after the last release with nothing pending, every request is granted
      a_release_bound : assert (!(quiet_q == 2'b11 && req_valid[0] && in_window[0]) || grant[0]);
    end
  end

endmodule
