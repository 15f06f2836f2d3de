// =============================================================================
// wz_order_ring.sv : Order ring pointers, markers and per-slot quad state
// =============================================================================

module wz_order_ring
  import wz_pkg::*;
#(
    parameter  int unsigned QUADS_IN_FLIGHT = 512,
    localparam int unsigned RingEntries     = order_ring_entries(QUADS_IN_FLIGHT),
    localparam int unsigned RingW           = $clog2(RingEntries),
    localparam int unsigned SlotW           = $clog2(QUADS_IN_FLIGHT),
    localparam int unsigned HazardW         = $clog2(QUADS_IN_FLIGHT)
) (
    input logic clk,
    input logic rst_n,
    input logic active,

    // Allocation at the tag stage
    input  logic                 cache_order_alloc_valid,
    output logic                 order_cache_alloc_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // only the marker fields and quad count are kept
    input  wz_desc_t             cache_order_alloc_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [TAG_W-1:0] order_cache_alloc_tag,

    // Pointers
    output logic [RingW:0] ring_head,
    output logic [RingW:0] ring_tail,
    input  logic [    1:0] retire_count,
    input  logic [    1:0] retire_held,

    // Marker queue, in ring order
    output logic                  marker_valid,
    output logic      [RingW-1:0] marker_tag,
    output wz_event_e             marker_code,
    output logic                  marker_flag,
    output logic      [     31:0] marker_arg,
    input  logic                  marker_pop,

    // Grant
    input logic [LANES-1:0]              grant_valid,
    input logic [LANES-1:0][  RingW-1:0] grant_tag,
    input logic [LANES-1:0]              grant_counted,
    input logic [LANES-1:0][HazardW-1:0] grant_hazard_idx,

    // Early result taken
    input  logic [LANES-1:0]              result_valid,
    input  logic [LANES-1:0][  SlotW-1:0] result_slot,
    input  logic [LANES-1:0]              result_killed,
    output logic [LANES-1:0]              result_counted,
    output logic [LANES-1:0][HazardW-1:0] result_hazard_idx,

    // Shader issue and return
    input  logic [LANES-1:0]            issue_valid,
    input  logic [LANES-1:0][SlotW-1:0] issue_slot,
    input  logic [LANES-1:0]            return_valid,
    input  logic [LANES-1:0][RingW-1:0] return_tag,
    output logic [LANES-1:0]            return_good,

    // Retirement scan of two consecutive slots
    input  logic [LANES-1:0][  SlotW-1:0] scan_slot,
    output logic [LANES-1:0]              scan_granted,
    output logic [LANES-1:0]              scan_result,
    output logic [LANES-1:0]              scan_killed,
    output logic [LANES-1:0]              scan_returned,
    output logic [LANES-1:0]              scan_return_lane,
    output logic [LANES-1:0]              scan_counted,
    output logic [LANES-1:0][HazardW-1:0] scan_hazard_idx,

    // Watchdog query
    input  logic [LANES-1:0][RingW-1:0] watch_tag,
    output logic [LANES-1:0]            watch_outstanding
);

  localparam int unsigned Slots = QUADS_IN_FLIGHT;
  localparam int unsigned MaxAlloc = TILE_QUADS;

  typedef struct packed {
    logic [RingW-1:0] tag;
    wz_event_e        code;
    logic             flag;
    logic [31:0]      arg;
  } marker_t;

  // ===========================================================================
  // Pointers and allocation
  // ===========================================================================

  logic    [RingW:0] head_q;
  logic    [RingW:0] tail_q;
  logic    [RingW:0] occupancy;
  logic              alloc_fire;
  logic    [RingW:0] alloc_count;
  logic              marker_in_ready;
  logic              marker_out_valid;
  marker_t           marker_in;
  marker_t           marker_out;

  // Tags waiting in the color back end register are not yet free
  assign occupancy = tail_q - head_q + (RingW + 1)'(retire_held);
  assign alloc_fire = cache_order_alloc_valid && order_cache_alloc_ready;
  assign alloc_count = cache_order_alloc_desc.is_marker ? (RingW + 1)'(1) :
      (RingW + 1)'(cache_order_alloc_desc.quad_count);

  // Room for the largest packet keeps ready independent of the descriptor
  assign order_cache_alloc_ready = active && (occupancy <= (RingW + 1)'(RingEntries - MaxAlloc)) &&
      marker_in_ready;
  assign order_cache_alloc_tag = TAG_W'(tail_q[RingW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      if (alloc_fire) begin
        tail_q <= tail_q + alloc_count;
      end
      if (retire_count != 2'd0) begin
        head_q <= head_q + (RingW + 1)'(retire_count);
      end
    end
  end

  assign ring_head = head_q;
  assign ring_tail = tail_q;

  // Marker queue
  assign marker_in.tag = tail_q[RingW-1:0];
  assign marker_in.code = cache_order_alloc_desc.marker_code;
  assign marker_in.flag = cache_order_alloc_desc.marker_flag;
  assign marker_in.arg = cache_order_alloc_desc.marker_arg;

  wz_fifo #(
      .WIDTH($bits(marker_t)),
      .DEPTH(8)
  ) u_marker_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (alloc_fire && cache_order_alloc_desc.is_marker),
      .fifo_in_ready (marker_in_ready),
      .fifo_in_data  (marker_in),
      .fifo_out_valid(marker_out_valid),
      .fifo_out_ready(marker_pop),
      .fifo_out_data (marker_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .fifo_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign marker_valid = marker_out_valid;
  assign marker_tag   = marker_out.tag;
  assign marker_code  = marker_out.code;
  assign marker_flag  = marker_out.flag;
  assign marker_arg   = marker_out.arg;

  // ===========================================================================
  // Per-slot state
  // ===========================================================================

  // Slot s holds the quad whose tag is s modulo QUADS_IN_FLIGHT. A quad is only
  // granted while its tag lies within QUADS_IN_FLIGHT of the ring head, so the
  // slot is never held by the quad half a ring older or younger.

  logic [Slots-1:0]              granted_q;
  logic [Slots-1:0]              result_q;
  logic [Slots-1:0]              killed_q;
  logic [Slots-1:0]              issued_q;
  logic [Slots-1:0]              returned_q;
  logic [Slots-1:0]              lap_q;
  logic [Slots-1:0]              counted_q;
  logic [Slots-1:0]              return_lane_q;
  logic [Slots-1:0][HazardW-1:0] hazard_idx_q;
  logic [LANES-1:0][  SlotW-1:0] retire_slot;
  logic [LANES-1:0][  SlotW-1:0] grant_slot;
  logic [LANES-1:0][  SlotW-1:0] return_slot;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_slot
    assign retire_slot[l] = SlotW'(head_q[RingW-1:0] + RingW'(l));
    assign grant_slot[l]  = grant_tag[l][SlotW-1:0];
    assign return_slot[l] = return_tag[l][SlotW-1:0];
  end

  // Control flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q  <= '0;
      result_q   <= '0;
      killed_q   <= '0;
      issued_q   <= '0;
      returned_q <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (retire_count > 2'(l)) begin
          granted_q[retire_slot[l]] <= 1'b0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (grant_valid[l]) begin
          granted_q[grant_slot[l]]  <= 1'b1;
          result_q[grant_slot[l]]   <= 1'b0;
          killed_q[grant_slot[l]]   <= 1'b0;
          issued_q[grant_slot[l]]   <= 1'b0;
          returned_q[grant_slot[l]] <= 1'b0;
        end
        if (result_valid[l]) begin
          result_q[result_slot[l]] <= 1'b1;
          killed_q[result_slot[l]] <= result_killed[l];
        end
        if (issue_valid[l]) begin
          issued_q[issue_slot[l]] <= 1'b1;
        end
        if (return_good[l]) begin
          returned_q[return_slot[l]] <= 1'b1;
        end
      end
    end
  end

  // Slot data, qualified by the flags
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (grant_valid[l]) begin
        lap_q[grant_slot[l]]        <= grant_tag[l][RingW-1];
        counted_q[grant_slot[l]]    <= grant_counted[l];
        hazard_idx_q[grant_slot[l]] <= grant_hazard_idx[l];
      end
      if (return_good[l]) begin
        return_lane_q[return_slot[l]] <= 1'(l);
      end
    end
  end

  // ===========================================================================
  // Queries
  // ===========================================================================

  function automatic logic outstanding(input logic [RingW-1:0] tag);
    logic [SlotW-1:0] slot;
    slot = tag[SlotW-1:0];
    return granted_q[slot] && issued_q[slot] && !returned_q[slot] && (lap_q[slot] == tag[RingW-1]);
  endfunction

  // A second return of one tag in the same transfer is refused
  assign return_good[0] = return_valid[0] && outstanding(return_tag[0]);
  assign return_good[1] = return_valid[1] && outstanding(
      return_tag[1]
  ) && !(return_good[0] && (return_tag[0] == return_tag[1]));

  for (genvar l = 0; l < LANES; l++) begin : g_query
    assign result_counted[l]    = counted_q[result_slot[l]];
    assign result_hazard_idx[l] = hazard_idx_q[result_slot[l]];

    assign scan_granted[l]      = granted_q[scan_slot[l]];
    assign scan_result[l]       = result_q[scan_slot[l]];
    assign scan_killed[l]       = killed_q[scan_slot[l]];
    assign scan_returned[l]     = returned_q[scan_slot[l]];
    assign scan_return_lane[l]  = return_lane_q[scan_slot[l]];
    assign scan_counted[l]      = counted_q[scan_slot[l]];
    assign scan_hazard_idx[l]   = hazard_idx_q[scan_slot[l]];

    assign watch_outstanding[l] = outstanding(watch_tag[l]);
  end

endmodule
