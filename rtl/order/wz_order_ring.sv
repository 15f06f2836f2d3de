// =============================================================================
// wz_order_ring.sv : Order ring pointers, markers and per-slot quad state
// =============================================================================

module wz_order_ring
  import wz_pkg::*;
#(
    parameter  int unsigned QUADS_IN_FLIGHT = 512,
    localparam int unsigned RingEntries     = order_ring_entries(QUADS_IN_FLIGHT),
    localparam int unsigned RingW           = $clog2(RingEntries),
    localparam int unsigned SlotW           = $clog2(QUADS_IN_FLIGHT)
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

    // Early result taken
    input  logic [LANES-1:0]              result_valid,
    input  logic [LANES-1:0][  SlotW-1:0] result_slot,
    input  logic [LANES-1:0]              result_killed,
    output logic [LANES-1:0]              result_counted,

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

    // Watchdog query
    input  logic [LANES-1:0][RingW-1:0] watch_tag,
    output logic [LANES-1:0]            watch_outstanding,

    // Slot word rewritten from its vote
    output logic ring_fixed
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

  typedef struct packed {
    logic return_lane;
    logic counted;
    logic lap;
    logic returned;
    logic issued;
    logic killed;
    logic result;
    logic granted;
  } slot_state_t;

  localparam int unsigned StateW = $bits(slot_state_t);
  localparam int unsigned Copies = 3;
  localparam int unsigned Fields = (SlotW + 2) / 3;

  logic [LANES-1:0][SlotW-1:0] retire_slot;
  logic [LANES-1:0][SlotW-1:0] grant_slot;
  logic [LANES-1:0][SlotW-1:0] return_slot;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_slot
    assign retire_slot[l] = SlotW'(head_q[RingW-1:0] + RingW'(l));
    assign grant_slot[l]  = grant_tag[l][SlotW-1:0];
    assign return_slot[l] = return_tag[l][SlotW-1:0];
  end

  // Each port's slot is decoded once, in 3-bit fields, so that a slot costs one AND per port
  function automatic logic [Slots-1:0] slot_select(input logic valid, input logic [SlotW-1:0] slot);
    logic [Fields-1:0][7:0] field_hot;
    logic [ Slots-1:0]      select;
    for (int f = 0; f < Fields; f++) begin
      field_hot[f] = '0;
      field_hot[f][3'(slot>>(3*f))] = 1'b1;
    end
    for (int s = 0; s < Slots; s++) begin
      logic [SlotW-1:0] position;
      position  = s[SlotW-1:0];
      select[s] = valid;
      for (int f = 0; f < Fields; f++) begin
        select[s] = select[s] && field_hot[f][3'(position>>(3*f))];
      end
    end
    return select;
  endfunction

  logic [LANES-1:0][Slots-1:0] retire_select;
  logic [LANES-1:0][Slots-1:0] grant_select;
  logic [LANES-1:0][Slots-1:0] result_select;
  logic [LANES-1:0][Slots-1:0] issue_select;
  logic [LANES-1:0][Slots-1:0] return_select;

  for (genvar l = 0; l < LANES; l++) begin : g_select
    assign retire_select[l] = slot_select(retire_count > 2'(l), retire_slot[l]);
    assign grant_select[l]  = slot_select(grant_valid[l], grant_slot[l]);
    assign result_select[l] = slot_select(result_valid[l], result_slot[l]);
    assign issue_select[l]  = slot_select(issue_valid[l], issue_slot[l]);
    assign return_select[l] = slot_select(return_good[l], return_slot[l]);
  end

  // Every slot word is held three times and read through a bitwise vote, because it is
  // written at up to ten slots per cycle and read at eight, which leaves no room for a
  // check stage. A slot whose copies disagree is rewritten from the vote in the next cycle.
  slot_state_t [Copies-1:0][Slots-1:0] copy_q;
  slot_state_t [ Slots-1:0]            state;
  logic        [ Slots-1:0]            state_fixed;
  logic                                fixed_q;

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    slot_state_t diff_first;
    slot_state_t diff_second;
    slot_state_t state_next;
    logic        state_write;

    assign diff_first = copy_q[0][s] ^ copy_q[1][s];
    assign diff_second = copy_q[0][s] ^ copy_q[2][s];
    assign state[s] = copy_q[0][s] ^ (diff_first & diff_second);
    assign state_fixed[s] = (diff_first | diff_second) != '0;

    always_comb begin
      state_next  = state[s];
      state_write = state_fixed[s];
      for (int l = 0; l < LANES; l++) begin
        if (retire_select[l][s]) begin
          state_next.granted = 1'b0;
          state_write        = 1'b1;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (grant_select[l][s]) begin
          state_next         = '0;
          state_next.granted = 1'b1;
          state_next.lap     = grant_tag[l][RingW-1];
          state_next.counted = grant_counted[l];
          state_write        = 1'b1;
        end
        if (result_select[l][s]) begin
          state_next.result = 1'b1;
          state_next.killed = result_killed[l];
          state_write       = 1'b1;
        end
        if (issue_select[l][s]) begin
          state_next.issued = 1'b1;
          state_write       = 1'b1;
        end
        if (return_select[l][s]) begin
          state_next.returned    = 1'b1;
          state_next.return_lane = 1'(l);
          state_write            = 1'b1;
        end
      end
    end

    // Synthesis would merge the copies, which share every input, unless they are kept
    for (genvar c = 0; c < Copies; c++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          copy_q[c][s] <= '0;
        end else if (state_write) begin
          copy_q[c][s] <= state_next;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_q <= 1'b0;
    end else begin
      fixed_q <= state_fixed != '0;
    end
  end

  assign ring_fixed = fixed_q;

  // ===========================================================================
  // Queries
  // ===========================================================================

  // Each port reads only the flags it needs, so the slot multiplexers stay narrow
  logic [Slots-1:0] state_granted;
  logic [Slots-1:0] state_result;
  logic [Slots-1:0] state_killed;
  logic [Slots-1:0] state_issued;
  logic [Slots-1:0] state_returned;
  logic [Slots-1:0] state_lap;
  logic [Slots-1:0] state_counted;
  logic [Slots-1:0] state_return_lane;

  for (genvar s = 0; s < Slots; s++) begin : g_field
    assign state_granted[s]     = state[s].granted;
    assign state_result[s]      = state[s].result;
    assign state_killed[s]      = state[s].killed;
    assign state_issued[s]      = state[s].issued;
    assign state_returned[s]    = state[s].returned;
    assign state_lap[s]         = state[s].lap;
    assign state_counted[s]     = state[s].counted;
    assign state_return_lane[s] = state[s].return_lane;
  end

  function automatic logic outstanding(input logic [RingW-1:0] tag);
    logic [SlotW-1:0] slot;
    slot = tag[SlotW-1:0];
    return state_granted[slot] && state_issued[slot] && !state_returned[slot] && (state_lap[slot] == tag[RingW-1]);
  endfunction

  // A second return of one tag in the same transfer is refused
  assign return_good[0] = return_valid[0] && outstanding(return_tag[0]);
  assign return_good[1] = return_valid[1] && outstanding(
      return_tag[1]
  ) && !(return_good[0] && (return_tag[0] == return_tag[1]));

  for (genvar l = 0; l < LANES; l++) begin : g_query
    assign result_counted[l]    = state_counted[result_slot[l]];
    assign scan_granted[l]      = state_granted[scan_slot[l]];
    assign scan_result[l]       = state_result[scan_slot[l]];
    assign scan_killed[l]       = state_killed[scan_slot[l]];
    assign scan_returned[l]     = state_returned[scan_slot[l]];
    assign scan_return_lane[l]  = state_return_lane[scan_slot[l]];
    assign scan_counted[l]      = state_counted[scan_slot[l]];
    assign watch_outstanding[l] = outstanding(watch_tag[l]);
  end

  // ===========================================================================
  // Testbench access
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic void inject_error(input int unsigned copy, input int unsigned slot,
                                       input logic [StateW-1:0] flip_mask);
    if (copy < Copies && slot < Slots) begin
      copy_q[copy][slot] = copy_q[copy][slot] ^ flip_mask;
    end else begin
      $error("%m: inject_error copy %0d slot %0d outside the ring", copy, slot);
    end
  endfunction
`endif

endmodule
