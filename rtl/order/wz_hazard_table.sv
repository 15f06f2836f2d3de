// =============================================================================
// wz_hazard_table.sv : Per-position hazard counts and data-stage grant
// =============================================================================

module wz_hazard_table
  import wz_pkg::*;
#(
    parameter  int unsigned QUADS_IN_FLIGHT = 512,
    localparam int unsigned RingEntries     = order_ring_entries(QUADS_IN_FLIGHT),
    localparam int unsigned RingW           = $clog2(RingEntries),
    localparam int unsigned HazardW         = $clog2(QUADS_IN_FLIGHT),
    localparam int unsigned CountW          = 3,
    localparam int unsigned PendingW        = HazardW + 1,
    localparam int unsigned DecPorts        = 3 * LANES
) (
    input logic             clk,
    input logic             rst_n,
    input logic             active,
    input logic [RingW-1:0] ring_head,

    // Requests from the data stage
    input  logic           [LANES-1:0] split_order_hz_valid,
    input  wz_hazard_req_t [LANES-1:0] split_order_hz_req,
    output logic           [LANES-1:0] order_split_hz_grant,

    // Granted quads for the ring
    output logic [LANES-1:0]              grant_valid,
    output logic [LANES-1:0][  RingW-1:0] grant_tag,
    output logic [LANES-1:0]              grant_counted,

    // Decrements: late updates, killed quads, parity-failed quads
    /* verilator lint_off UNUSEDSIGNAL */  // the position alone selects the entry
    input logic           [LANES-1:0] late_order_hz_dec_valid,
    input wz_hazard_req_t [LANES-1:0] late_order_hz_dec,
    input logic           [LANES-1:0] killed_dec_valid,
    input wz_hazard_req_t [LANES-1:0] killed_dec,
    input logic           [LANES-1:0] skip_dec_valid,
    input wz_hazard_req_t [LANES-1:0] skip_dec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Parity fault after recovery
    output logic          hazard_fault_valid,
    output wz_fault_rec_t hazard_fault,
    input  logic          hazard_fault_ready,
    output logic          hazard_idle
);

  localparam int unsigned Entries = QUADS_IN_FLIGHT;
  localparam int unsigned KeyW = SURF_IDX_W + 2 * TILE_COORD_W + QUAD_IDX_W;

  typedef enum logic [1:0] {
    HzNormal = 2'd0,
    HzDrain  = 2'd1
  } hazard_state_e;

  // ===========================================================================
  // Position hash
  // ===========================================================================

  // Quad index in the low bits, then the tile coordinates interleaved, folded by XOR
  function automatic logic [HazardW-1:0] position_hash(
      input logic [SURF_IDX_W-1:0] surface, input logic [TILE_COORD_W-1:0] tile_x,
      input logic [TILE_COORD_W-1:0] tile_y, input logic [QUAD_IDX_W-1:0] quad_idx);
    logic [KeyW-1:0] key;
    logic [HazardW-1:0] hash;
    key[QUAD_IDX_W-1:0] = quad_idx;
    for (int b = 0; b < TILE_COORD_W; b++) begin
      key[QUAD_IDX_W+2*b]   = tile_x[b];
      key[QUAD_IDX_W+2*b+1] = tile_y[b];
    end
    key[KeyW-1-:SURF_IDX_W] = surface;
    hash = '0;
    for (int b = 0; b < KeyW; b++) begin
      hash[b%HazardW] = hash[b%HazardW] ^ key[b];
    end
    return hash;
  endfunction

  // ===========================================================================
  // Table
  // ===========================================================================

  logic          [Entries-1:0][ CountW-1:0] count_q;
  logic          [Entries-1:0]              parity_q;
  logic                                     clear_all;

  // Entry flags ahead of the read. A failing entry holds its quad like a count, so the
  // grant reads one bit per lane and the parity error only feeds the recovery.
  logic          [Entries-1:0]              entry_nonzero;
  logic          [Entries-1:0]              entry_bad;
  logic          [Entries-1:0]              entry_hold;

  for (genvar e = 0; e < Entries; e++) begin : g_entry_flags
    assign entry_nonzero[e] = (count_q[e] != '0);
    assign entry_bad[e]     = (^count_q[e]) != parity_q[e];
    assign entry_hold[e]    = entry_nonzero[e] || entry_bad[e];
  end

  // ===========================================================================
  // Grant
  // ===========================================================================

  hazard_state_e                            state_q;
  logic          [  LANES-1:0][  RingW-1:0] req_tag;
  logic          [  LANES-1:0][  RingW-1:0] req_age;
  logic          [  LANES-1:0][HazardW-1:0] req_idx;
  logic          [  LANES-1:0]              req_nonzero;
  logic          [  LANES-1:0]              req_hold;
  logic          [  LANES-1:0]              req_stop;
  logic          [  LANES-1:0]              req_in_window;
  logic          [  LANES-1:0]              req_is_head;
  logic          [  LANES-1:0]              req_checked;
  logic          [  LANES-1:0]              req_parity_error;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the unit testbench against the grant
  logic          [  LANES-1:0]              req_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     lane1_forward;
  logic                                     any_parity_error;

  for (genvar l = 0; l < LANES; l++) begin : g_lookup
    assign req_tag[l] = split_order_hz_req[l].tag[RingW-1:0];
    assign req_age[l] = req_tag[l] - ring_head;
    assign req_in_window[l] = !req_age[l][RingW-1];
    assign req_is_head[l] = (req_age[l] == '0);
    assign req_idx[l] = position_hash(
        split_order_hz_req[l].surface,
        split_order_hz_req[l].tile_x,
        split_order_hz_req[l].tile_y,
        split_order_hz_req[l].quad_idx
    );
    assign req_nonzero[l] = entry_nonzero[req_idx[l]];
    assign req_hold[l] = entry_hold[req_idx[l]];
    assign req_checked[l]   = split_order_hz_valid[l] &&
        (split_order_hz_req[l].needs_tile || split_order_hz_req[l].late_update);
    assign req_parity_error[l] = req_checked[l] && entry_bad[req_idx[l]];
  end

  // Increments reach the table a cycle after the grant. Last cycle's increments
  // and lane 0's increment of this cycle are seen by index compares.
  logic [LANES-1:0]              inc_valid_q;
  logic [LANES-1:0][HazardW-1:0] inc_idx_q;
  logic [LANES-1:0]              req_recent;

  for (genvar l = 0; l < LANES; l++) begin : g_recent
    assign req_recent[l] = (inc_valid_q[0] && (inc_idx_q[0] == req_idx[l])) ||
        (inc_valid_q[1] && (inc_idx_q[1] == req_idx[l]));
  end

  // A quad that raises a count waits like one that needs the tile. An entry then holds at
  // most the count of one quad granted at zero and of ring heads, which keeps it within
  // CountW bits.
  logic [LANES-1:0] req_waits;

  for (genvar l = 0; l < LANES; l++) begin : g_waits
    assign req_waits[l] = split_order_hz_req[l].needs_tile || split_order_hz_req[l].late_update;
  end

  // Lane 1 is granted only with lane 0, so its forward check leaves out lane 0's grant
  assign lane1_forward = grant_counted[0] && (req_idx[0] == req_idx[1]);
  assign req_busy[0]   = req_waits[0] && (req_nonzero[0] || req_recent[0]) && !req_is_head[0];
  assign req_busy[1]   = req_waits[1] && (req_nonzero[1] || req_recent[1] || lane1_forward) &&
      !req_is_head[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_valid_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        inc_valid_q[l] <= grant_valid[l] && grant_counted[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    inc_idx_q <= req_idx;
  end

  assign any_parity_error = |req_parity_error;

  // During recovery only the ring head is granted, because younger counted quads
  // retire behind it and the drain would never finish otherwise. In the cycle of
  // detection lane 0 is held by its own entry only. It is the older quad and its entry
  // read correctly, and its count joins the pending total that the drain waits for.
  assign req_stop[0] = ((state_q != HzNormal) ||
      (req_waits[0] && (req_hold[0] || req_recent[0]))) && !req_is_head[0];
  assign req_stop[1] = ((state_q != HzNormal) || req_parity_error[0] ||
      (req_waits[1] && (req_hold[1] || req_recent[1] || lane1_forward))) && !req_is_head[1];

  assign order_split_hz_grant[0] = active && split_order_hz_valid[0] && req_in_window[0] && !req_stop[0];
  assign order_split_hz_grant[1] = order_split_hz_grant[0] && split_order_hz_valid[1] &&
      req_in_window[1] && !req_stop[1];

  for (genvar l = 0; l < LANES; l++) begin : g_grant
    assign grant_valid[l]      = order_split_hz_grant[l];
    assign grant_tag[l]        = req_tag[l];
    assign grant_counted[l]    = split_order_hz_req[l].late_update;
  end

  // ===========================================================================
  // Decrements, one cycle late
  // ===========================================================================

  logic [DecPorts-1:0]              dec_valid_q;
  logic [DecPorts-1:0][HazardW-1:0] dec_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        dec_valid_q[l]         <= late_order_hz_dec_valid[l];
        dec_valid_q[LANES+l]   <= killed_dec_valid[l];
        dec_valid_q[2*LANES+l] <= skip_dec_valid[l];
      end
    end
  end

  wz_hazard_req_t [DecPorts-1:0] dec_req;

  for (genvar l = 0; l < LANES; l++) begin : g_dec_req
    assign dec_req[l]         = late_order_hz_dec[l];
    assign dec_req[LANES+l]   = killed_dec[l];
    assign dec_req[2*LANES+l] = skip_dec[l];
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < DecPorts; p++) begin
      dec_idx_q[p] <= position_hash(dec_req[p].surface, dec_req[p].tile_x, dec_req[p].tile_y, dec_req[p].quad_idx);
    end
  end

  // ===========================================================================
  // Count update
  // ===========================================================================

  // The stored parity is updated by the change of parity, so a corrupted entry
  // stays detectable after increments and decrements
  logic [Entries-1:0][CountW-1:0] count_next;
  logic [Entries-1:0]             parity_next;
  logic [Entries-1:0]             entry_change;

  // Each port's index is decoded once into an entry select, so that an entry costs one AND
  // per port rather than a full index compare
  localparam int unsigned Fields = (HazardW + 2) / 3;

  function automatic logic [Entries-1:0] entry_select(input logic valid,
                                                      input logic [HazardW-1:0] idx);
    logic [Fields-1:0][7:0] field_hot;
    logic [ Entries-1:0]    select;
    for (int f = 0; f < Fields; f++) begin
      field_hot[f] = '0;
      field_hot[f][3'(idx>>(3*f))] = 1'b1;
    end
    // The entry number is taken as an unsigned vector, because a size cast of the
    // signed loop index would make field values 4 to 7 negative selects
    for (int e = 0; e < Entries; e++) begin
      logic [HazardW-1:0] position;
      position  = e[HazardW-1:0];
      select[e] = valid;
      for (int f = 0; f < Fields; f++) begin
        select[e] = select[e] && field_hot[f][3'(position>>(3*f))];
      end
    end
    return select;
  endfunction

  logic [   LANES-1:0][Entries-1:0] inc_select;
  logic [DecPorts-1:0][Entries-1:0] dec_select;

  for (genvar l = 0; l < LANES; l++) begin : g_inc_select
    assign inc_select[l] = entry_select(inc_valid_q[l], inc_idx_q[l]);
  end

  for (genvar p = 0; p < DecPorts; p++) begin : g_dec_select
    assign dec_select[p] = entry_select(dec_valid_q[p], dec_idx_q[p]);
  end

  // The per-entry sum is built for two increment and six decrement ports
  if (LANES != 2) begin : g_bad_lanes
    $error("wz_hazard_table: the count update is built for 2 lanes, not %0d", LANES);
  end

  function automatic logic [1:0] ones_of_three(input logic [2:0] bits);
    return {(bits[0] && bits[1]) || (bits[0] && bits[2]) || (bits[1] && bits[2]), ^bits};
  endfunction

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    logic [DecPorts-1:0] dec_bits;
    logic [         1:0] inc;
    logic [         2:0] dec;
    logic [         3:0] delta;
    logic [  CountW+1:0] sum;

    for (genvar p = 0; p < DecPorts; p++) begin : g_dec_bit
      assign dec_bits[p] = dec_select[p][e];
    end

    // Net change of the entry, from -6 to +2
    assign inc = {inc_select[0][e] && inc_select[1][e], inc_select[0][e] ^ inc_select[1][e]};
    assign dec = 3'(ones_of_three(dec_bits[2:0])) + 3'(ones_of_three(dec_bits[5:3]));
    assign delta = 4'(inc) - 4'(dec);

    assign sum = (CountW + 2)'(count_q[e]) + {{(CountW - 2) {delta[3]}}, delta};
    assign count_next[e] = sum[CountW+1] ? '0 : sum[CountW-1:0];
    assign parity_next[e] = parity_q[e] ^ (^count_q[e]) ^ (^count_next[e]);
    assign entry_change[e] = (delta != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      parity_q <= '0;
    end else if (clear_all) begin
      count_q  <= '0;
      parity_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (entry_change[e]) begin
          count_q[e]  <= count_next[e];
          parity_q[e] <= parity_next[e];
        end
      end
    end
  end

  // ===========================================================================
  // Pending late updates and parity recovery
  // ===========================================================================

  logic           [PendingW-1:0] pending_q;
  logic           [       2:0] pending_inc;
  logic           [       2:0] pending_dec;
  /* verilator lint_off UNUSEDSIGNAL */  // the record takes the position only
  wz_hazard_req_t              fault_req;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_fault_rec_t               fault_q;

  always_comb begin
    pending_inc = '0;
    pending_dec = '0;
    for (int l = 0; l < LANES; l++) begin
      pending_inc = pending_inc + 3'(inc_valid_q[l]);
    end
    for (int p = 0; p < DecPorts; p++) begin
      pending_dec = pending_dec + 3'(dec_valid_q[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(pending_inc) - PendingW'(pending_dec);
    end
  end

  // Every count is zero once no late update is pending, so the whole table is cleared
  assign clear_all = (state_q == HzDrain) && (pending_q == '0) && (pending_inc == '0) &&
      (dec_valid_q == '0) && !(grant_valid[0] && grant_counted[0]) && !(grant_valid[1] && grant_counted[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= HzNormal;
    end else begin
      case (state_q)
        HzNormal: if (any_parity_error) state_q <= HzDrain;
        HzDrain:  if (clear_all) state_q <= HzNormal;
        default:  state_q <= HzNormal;
      endcase
    end
  end

  // The record leaves at detection, while the drain runs, so that it meets the fault deadline
  // however long the late updates take. A second error found during the drain is the same
  // recovery and is not logged again.
  logic fault_pending_q;
  logic fault_detect;

  assign fault_detect = (state_q == HzNormal) && any_parity_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_pending_q <= 1'b0;
    end else if (fault_detect) begin
      fault_pending_q <= 1'b1;
    end else if (hazard_fault_ready) begin
      fault_pending_q <= 1'b0;
    end
  end

  // The record names the quad that read the entry, with its quad index in the address field
  assign fault_req = req_parity_error[0] ? split_order_hz_req[0] : split_order_hz_req[1];

  always_ff @(posedge clk) begin
    if (fault_detect) begin
      fault_q.cause    <= FAULT_PARITY_HAZARD;
      fault_q.addr     <= ADDR_W'(fault_req.quad_idx);
      fault_q.surface  <= fault_req.surface;
      fault_q.tile_x   <= fault_req.tile_x;
      fault_q.tile_y   <= fault_req.tile_y;
      fault_q.draw_idx <= '0;
    end
  end

  assign hazard_fault_valid = fault_pending_q;
  assign hazard_fault = fault_q;
  assign hazard_idle        = (state_q == HzNormal) && !fault_pending_q && (pending_q == '0) &&
      (dec_valid_q == '0) && (inc_valid_q == '0);

  // ===========================================================================
  // Testbench access
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic void inject_error(input logic [HazardW-1:0] idx);
    parity_q[idx] = !parity_q[idx];
  endfunction

  function automatic logic [CountW-1:0] peek_count(input logic [HazardW-1:0] idx);
    return count_q[idx];
  endfunction

  function automatic logic peek_parity_ok(input logic [HazardW-1:0] idx);
    return (^count_q[idx]) == parity_q[idx];
  endfunction
`endif

endmodule
