// =============================================================================
// wz_order_retire.sv : In-order retirement, late requests and color back end
// =============================================================================

module wz_order_retire
  import wz_pkg::*;
#(
    parameter  int unsigned QUADS_IN_FLIGHT = 512,
    localparam int unsigned RingEntries     = order_ring_entries(QUADS_IN_FLIGHT),
    localparam int unsigned RingW           = $clog2(RingEntries),
    localparam int unsigned SlotW           = $clog2(QUADS_IN_FLIGHT),
    localparam int unsigned BankW           = SlotW - 1,
    localparam int unsigned ReturnW         = QUAD_PIXELS * FLOAT_W + QUAD_PIXELS
) (
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic ctrl_all_abort_discard,

    // Ring
    input  logic      [  RingW:0] ring_head,
    input  logic      [  RingW:0] ring_tail,
    output logic      [      1:0] retire_count,
    output logic      [      1:0] retire_held,
    input  logic                  marker_valid,
    input  logic      [RingW-1:0] marker_tag,
    input  wz_event_e             marker_code,
    input  logic                  marker_flag,
    input  logic      [     31:0] marker_arg,
    output logic                  marker_pop,

    // Slot flags of the two scanned entries
    output logic [LANES-1:0][SlotW-1:0] scan_slot,
    input  logic [LANES-1:0]            scan_granted,
    input  logic [LANES-1:0]            scan_result,
    input  logic [LANES-1:0]            scan_killed,
    input  logic [LANES-1:0]            scan_returned,
    input  logic [LANES-1:0]            scan_return_lane,
    input  logic [LANES-1:0]            scan_counted,

    // Slot storage reads
    output logic             [1:0]                         bank_read,
    output logic             [1:0][BankW-1:0]              bank_addr,
    input  wz_early_result_t [1:0]                         bank_result,
    input  logic             [1:0]                         bank_result_ok,
    input  wz_slot_ident_t   [1:0]                         bank_ident,
    input  logic             [1:0]                         bank_ident_ok,
    input  logic             [1:0][LANES-1:0][ReturnW-1:0] bank_return,
    input  logic             [1:0][LANES-1:0]              bank_return_ok,

    // Late test
    output logic            [LANES-1:0] order_late_req_valid,
    input  logic                        late_order_req_ready,
    output wz_late_req_t    [LANES-1:0] order_late_req,
    input  logic            [LANES-1:0] late_order_result_valid,
    input  wz_late_result_t [LANES-1:0] late_order_result,

    // Color back end
    output logic                     cbe_valid,
    input  logic                     cbe_ready,
    output logic         [LANES-1:0] cbe_lane_valid,
    output wz_cbe_quad_t [LANES-1:0] cbe_quad,

    // Tile front and control
    output logic      [LANES-1:0]                 order_front_release_valid,
    output logic      [LANES-1:0][DRAW_IDX_W-1:0] order_front_release_draw,
    output logic                                  order_ctrl_marker_valid,
    output wz_event_e                             order_ctrl_marker_code,
    output logic                                  order_ctrl_marker_flag,
    output logic      [     31:0]                 order_ctrl_marker_arg,
    output logic                                  order_ctrl_passed_valid,
    output logic      [      6:0]                 order_ctrl_passed_samples,

    // Parity failures
    output logic           [LANES-1:0] skip_dec_valid,
    output wz_hazard_req_t [LANES-1:0] skip_dec,
    output logic                       parity_fault_valid,
    output wz_fault_rec_t              parity_fault,
    input  logic                       parity_fault_ready,
    output logic                       retire_idle
);

  localparam int unsigned CompDepth = 16;
  localparam int unsigned LateDepth = 16;
  localparam int unsigned LateCredits = 2 * LateDepth;
  localparam int unsigned CreditW = $clog2(LateCredits + 1);
  localparam int unsigned ScanLimit = QUADS_IN_FLIGHT - 2;

  if (2 * CompDepth + 4 > ScanLimit) begin : g_depth_error
    $error("wz_order_retire: completion queue too deep for %0d quads in flight", QUADS_IN_FLIGHT);
  end

  typedef enum logic [1:0] {
    ItemKilled = 2'd0,
    ItemMarker = 2'd1,
    ItemQuad   = 2'd2
  } item_kind_e;

  typedef enum logic [1:0] {
    CompSilent = 2'd0,
    CompMarker = 2'd1,
    CompReport = 2'd2,
    CompLate   = 2'd3
  } comp_kind_e;

  typedef struct packed {
    item_kind_e       kind;
    logic [RingW-1:0] tag;
    logic             return_lane;
    logic             counted;
    wz_event_e        marker_code;
    logic             marker_flag;
    logic [31:0]      marker_arg;
  } item_t;

  // Coverage holds the marker argument for a marker entry
  typedef struct packed {
    comp_kind_e            kind;
    logic [RingW-1:0]      tag;
    logic [QUAD_COV_W-1:0] coverage;
    logic                  poisoned;
    logic                  aborted;
    logic [DRAW_IDX_W-1:0] draw_idx;
    wz_event_e             marker_code;
    logic                  marker_flag;
  } comp_t;

  // ===========================================================================
  // Scan
  // ===========================================================================

  // Entries leave the ring in three steps: a scan takes up to two consecutive
  // finished entries and reads their slots, the read stage sends late requests
  // and queues every entry in ring order, and the completion step matches late
  // results and reports to the color back end, control and the tile front.

  logic  [  RingW:0]            scan_q;
  logic  [  RingW:0]            scan_avail;
  logic  [  RingW:0]            scan_ahead;
  logic  [LANES-1:0][RingW-1:0] scan_tag;
  logic  [LANES-1:0]            scan_is_marker;
  logic  [LANES-1:0]            scan_ready;
  logic  [LANES-1:0]            scan_take;
  logic                         read_valid_any;
  logic                         read_move;
  logic                         read_load;
  item_t [LANES-1:0]            scan_item;

  assign scan_avail = ring_tail - scan_q;
  assign scan_ahead = scan_q - ring_head;

  for (genvar l = 0; l < LANES; l++) begin : g_scan
    assign scan_tag[l]  = scan_q[RingW-1:0] + RingW'(l);
    assign scan_slot[l] = scan_tag[l][SlotW-1:0];
  end

  // One marker per cycle: the queue head names the next marker tag
  assign scan_is_marker[0] = marker_valid && (marker_tag == scan_tag[0]);
  assign scan_is_marker[1] = !scan_is_marker[0] && marker_valid && (marker_tag == scan_tag[1]);

  assign scan_ready[0] = (scan_avail != '0) && (scan_ahead < (RingW + 1)'(ScanLimit)) &&
      (scan_is_marker[0] || (scan_granted[0] && scan_result[0] && (scan_killed[0] || scan_returned[0])));
  assign scan_ready[1] = scan_ready[0] && (scan_avail > (RingW + 1)'(1)) && (scan_is_marker[1] ||
      (!scan_is_marker[0] && scan_granted[1] && scan_result[1] && (scan_killed[1] || scan_returned[1])));

  assign read_load = !read_valid_any || read_move;
  assign scan_take[0] = scan_ready[0] && read_load;
  assign scan_take[1] = scan_ready[1] && read_load;
  assign marker_pop = (scan_take[0] && scan_is_marker[0]) || (scan_take[1] && scan_is_marker[1]);

  for (genvar l = 0; l < LANES; l++) begin : g_item
    always_comb begin
      scan_item[l].kind = scan_is_marker[l] ? ItemMarker : (scan_killed[l] ? ItemKilled : ItemQuad);
      scan_item[l].tag = scan_tag[l];
      scan_item[l].return_lane = scan_return_lane[l];
      scan_item[l].counted = scan_counted[l];
      scan_item[l].marker_code = marker_code;
      scan_item[l].marker_flag = marker_flag;
      scan_item[l].marker_arg = marker_arg;
    end
  end

  // Consecutive tags fall in different banks
  always_comb begin
    bank_read = '0;
    bank_addr = '0;
    for (int l = 0; l < LANES; l++) begin
      if (scan_take[l] && (scan_item[l].kind == ItemQuad)) begin
        bank_read[scan_tag[l][0]] = 1'b1;
        bank_addr[scan_tag[l][0]] = scan_slot[l][SlotW-1:1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + (RingW + 1)'(scan_take[0]) + (RingW + 1)'(scan_take[1]);
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  logic             [  LANES-1:0]              read_valid_q;
  item_t            [  LANES-1:0]              read_item_q;
  wz_early_result_t [  LANES-1:0]              read_result;
  logic             [  LANES-1:0][ReturnW-1:0] read_return;
  logic             [  LANES-1:0]              read_bad;
  logic             [  LANES-1:0]              read_abort;
  logic             [  LANES-1:0]              read_late;
  wz_slot_ident_t   [  LANES-1:0]              read_ident;
  logic             [  LANES-1:0]              read_ident_ok;
  wz_early_result_t [  LANES-1:0]              read_late_quad;
  comp_t            [  LANES-1:0]              read_comp;
  logic             [        1:0]              late_count;
  logic                                        late_space;
  logic                                        comp_space;
  logic                                        fault_space;
  logic             [CreditW-1:0]              credit_q;
  logic             [CreditW-1:0]              credit_release;
  logic             [  LANES-1:0]              late_valid_q;
  wz_late_req_t     [  LANES-1:0]              late_req_q;
  logic                                        late_fire;
  logic             [  LANES-1:0]              fault_valid_q;
  wz_fault_rec_t    [  LANES-1:0]              fault_q;
  logic             [  LANES-1:0]              comp_in_ready;

  assign read_valid_any = read_valid_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else if (read_load) begin
      read_valid_q <= scan_take;
    end
  end

  always_ff @(posedge clk) begin
    if (read_load) begin
      read_item_q <= scan_item;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_read
    logic bank;
    logic result_ok;
    logic return_ok;

    assign bank = read_item_q[l].tag[0];
    assign read_result[l] = bank_result[bank];
    assign read_return[l] = bank_return[bank][read_item_q[l].return_lane];
    assign result_ok = bank_result_ok[bank];
    assign return_ok = bank_return_ok[bank][read_item_q[l].return_lane];

    assign read_bad[l]  = read_valid_q[l] && (read_item_q[l].kind == ItemQuad) &&
        (!result_ok || (read_result[l].needs_late && !return_ok));
    // The discard decision is taken here once and goes with the quad to the late test, so a
    // quad reported normally always gets its late update. An aborted quad still goes to the
    // late test, which makes no update but unpins the tile and releases the hazard count.
    assign read_abort[l] = read_valid_q[l] && (read_item_q[l].kind == ItemQuad) && ctrl_all_abort_discard;

    // Tile identity from the result word, or from its copy when the result word is bad
    always_comb begin
      if (result_ok) begin
        read_ident[l].needs_late  = read_result[l].needs_late;
        read_ident[l].pinned      = read_result[l].pinned;
        read_ident[l].cache_entry = read_result[l].cache_entry;
        read_ident[l].surface     = read_result[l].surface;
        read_ident[l].tile_x      = read_result[l].tile_x;
        read_ident[l].tile_y      = read_result[l].tile_y;
        read_ident[l].draw_idx    = read_result[l].draw_idx;
        read_ident[l].quad_idx    = read_result[l].quad_idx;
      end else begin
        read_ident[l] = bank_ident[bank];
      end
      read_ident_ok[l] = result_ok || bank_ident_ok[bank];
      if (!read_ident_ok[l]) begin
        read_ident[l] = '0;
      end
    end

    // A bad quad that holds a late pin still goes to the late test, poisoned and with no
    // coverage, so that the test unpins its tile and writes nothing. Its mode is sent as
    // early so that the late test leaves the hazard count alone, because the skip decrement
    // below releases it from the ring's own copy of the index.
    assign read_late[l] = read_valid_q[l] && (read_item_q[l].kind == ItemQuad) &&
        (read_bad[l] ? (read_ident_ok[l] && read_ident[l].needs_late) : read_result[l].needs_late);

    always_comb begin
      read_late_quad[l] = read_result[l];
      if (read_bad[l]) begin
        read_late_quad[l]             = '0;
        read_late_quad[l].tag         = TAG_W'(read_item_q[l].tag);
        read_late_quad[l].slot        = SLOT_W'(read_item_q[l].tag[SlotW-1:0]);
        read_late_quad[l].needs_late  = 1'b1;
        read_late_quad[l].pinned      = read_ident[l].pinned;
        read_late_quad[l].cache_entry = read_ident[l].cache_entry;
        read_late_quad[l].surface     = read_ident[l].surface;
        read_late_quad[l].tile_x      = read_ident[l].tile_x;
        read_late_quad[l].tile_y      = read_ident[l].tile_y;
        read_late_quad[l].draw_idx    = read_ident[l].draw_idx;
        read_late_quad[l].test_mode   = MODE_EARLY;
        read_late_quad[l].poisoned    = 1'b1;
      end
    end

    always_comb begin
      read_comp[l]             = '0;
      read_comp[l].tag         = read_item_q[l].tag;
      read_comp[l].marker_code = read_item_q[l].marker_code;
      read_comp[l].marker_flag = read_item_q[l].marker_flag;
      read_comp[l].draw_idx    = read_ident[l].draw_idx;
      case (read_item_q[l].kind)
        ItemKilled: read_comp[l].kind = CompSilent;
        ItemMarker: begin
          read_comp[l].kind     = CompMarker;
          read_comp[l].coverage = read_item_q[l].marker_arg;
        end
        default: begin
          if (read_bad[l]) begin
            read_comp[l].kind     = read_late[l] ? CompLate : CompReport;
            read_comp[l].poisoned = 1'b1;
            read_comp[l].aborted  = read_abort[l];
          end else begin
            read_comp[l].kind     = read_late[l] ? CompLate : CompReport;
            read_comp[l].coverage = read_abort[l] ? '0 : read_result[l].coverage;
            read_comp[l].poisoned = read_result[l].poisoned;
            read_comp[l].aborted  = read_abort[l];
          end
        end
      endcase
    end
  end

  // Room for one and for two late requests is worked out from flops, so that the words
  // just read only select it. The scan's read enable waits on this check.
  logic late_free;
  logic late_room_one;
  logic late_room_two;

  assign late_free            = !(late_valid_q != '0) || late_order_req_ready;
  assign late_room_one        = late_free && ((credit_q + CreditW'(1)) <= CreditW'(LateCredits));
  assign late_room_two        = late_free && ((credit_q + CreditW'(2)) <= CreditW'(LateCredits));

  assign late_count           = 2'(read_late[0]) + 2'(read_late[1]);
  assign late_space           = late_count[1] ? late_room_two : (!late_count[0] || late_room_one);
  assign comp_space           = comp_in_ready == '1;
  assign fault_space          = (read_bad == '0) || (fault_valid_q == '0);
  assign read_move            = read_valid_any && late_space && comp_space && fault_space;

  // Late request register
  assign late_fire            = (late_valid_q != '0) && late_order_req_ready;
  assign order_late_req_valid = active ? late_valid_q : '0;
  assign order_late_req       = late_req_q;

  function automatic wz_late_req_t late_req_of(input wz_early_result_t result, input logic aborted,
                                               input logic [ReturnW-1:0] return_data);
    wz_late_req_t req;
    req.quad         = result;
    req.aborted      = aborted;
    req.discard      = return_data[QUAD_PIXELS-1:0];
    req.shader_depth = return_data[ReturnW-1:QUAD_PIXELS];
    return req;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= '0;
    end else if (read_move && (late_count != '0)) begin
      late_valid_q <= (late_count == 2'd2) ? 2'b11 : 2'b01;
    end else if (late_fire) begin
      late_valid_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_move && (late_count != '0)) begin
      late_req_q[0] <= read_late[0] ? late_req_of(
          read_late_quad[0], read_abort[0], read_return[0]
      ) : late_req_of(
          read_late_quad[1], read_abort[1], read_return[1]
      );
      late_req_q[1] <= late_req_of(read_late_quad[1], read_abort[1], read_return[1]);
    end
  end

  // Parity failures: fault records and the hazard count the late test would have released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= '0;
    end else if (read_move && (read_bad != '0)) begin
      fault_valid_q <= read_bad;
    end else if (parity_fault_ready && fault_valid_q[0]) begin
      fault_valid_q[0] <= 1'b0;
    end else if (parity_fault_ready && fault_valid_q[1]) begin
      fault_valid_q[1] <= 1'b0;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_fault
    wz_fault_rec_t record;
    assign record.cause    = FAULT_PARITY_ORDER;
    assign record.addr     = ADDR_W'(read_item_q[l].tag);
    assign record.surface  = read_ident[l].surface;
    assign record.tile_x   = read_ident[l].tile_x;
    assign record.tile_y   = read_ident[l].tile_y;
    assign record.draw_idx = read_ident[l].draw_idx;

    always_ff @(posedge clk) begin
      if (read_move && (read_bad != '0)) begin
        fault_q[l] <= record;
      end
    end

    assign skip_dec_valid[l] = read_move && read_bad[l] && read_item_q[l].counted;
    always_comb begin
      skip_dec[l]          = '0;
      skip_dec[l].surface  = read_ident[l].surface;
      skip_dec[l].tile_x   = read_ident[l].tile_x;
      skip_dec[l].tile_y   = read_ident[l].tile_y;
      skip_dec[l].quad_idx = read_ident[l].quad_idx;
    end
  end

  assign parity_fault_valid = fault_valid_q != '0;
  assign parity_fault       = fault_valid_q[0] ? fault_q[0] : fault_q[1];

  // ===========================================================================
  // Completion and late result queues, alternating banks in ring order
  // ===========================================================================

  logic                        comp_wsel_q;
  logic                        comp_rsel_q;
  logic            [LANES-1:0] comp_push;
  comp_t           [LANES-1:0] comp_push_data;
  logic            [LANES-1:0] comp_out_valid;
  comp_t           [LANES-1:0] comp_out;
  logic            [LANES-1:0] comp_pop;
  logic                        late_wsel_q;
  logic                        late_rsel_q;
  logic            [LANES-1:0] late_push;
  wz_late_result_t [LANES-1:0] late_push_data;
  logic            [LANES-1:0] late_out_valid;
  wz_late_result_t [LANES-1:0] late_out;
  logic            [LANES-1:0] late_pop;

  // Bank inputs: the first entry of a cycle goes to the write-select bank
  always_comb begin
    comp_push      = '0;
    comp_push_data = '0;
    late_push      = '0;
    late_push_data = '0;
    if (read_move) begin
      comp_push[comp_wsel_q]       = read_valid_q[0] || read_valid_q[1];
      comp_push_data[comp_wsel_q]  = read_valid_q[0] ? read_comp[0] : read_comp[1];
      comp_push[!comp_wsel_q]      = read_valid_q[0] && read_valid_q[1];
      comp_push_data[!comp_wsel_q] = read_comp[1];
    end
    late_push[late_wsel_q]       = late_order_result_valid[0];
    late_push_data[late_wsel_q]  = late_order_result[0];
    late_push[!late_wsel_q]      = late_order_result_valid[1];
    late_push_data[!late_wsel_q] = late_order_result[1];
  end

  for (genvar b = 0; b < 2; b++) begin : g_queue
    wz_fifo_ram #(
        .WIDTH($bits(comp_t)),
        .DEPTH(CompDepth)
    ) u_comp_fifo (
        .clk           (clk),
        .rst_n         (rst_n),
        .fifo_in_valid (comp_push[b]),
        .fifo_in_ready (comp_in_ready[b]),
        .fifo_in_data  (comp_push_data[b]),
        .fifo_out_valid(comp_out_valid[b]),
        .fifo_out_ready(comp_pop[b]),
        .fifo_out_data (comp_out[b]),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
        .fifo_count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // Late credits keep this queue from filling, so its ready is not needed
    wz_fifo_ram #(
        .WIDTH($bits(wz_late_result_t)),
        .DEPTH(LateDepth)
    ) u_late_fifo (
        .clk           (clk),
        .rst_n         (rst_n),
        .fifo_in_valid (late_push[b]),
        /* verilator lint_off PINCONNECTEMPTY */  // never full, see above
        .fifo_in_ready (),
        /* verilator lint_on PINCONNECTEMPTY */
        .fifo_in_data  (late_push_data[b]),
        .fifo_out_valid(late_out_valid[b]),
        .fifo_out_ready(late_pop[b]),
        .fifo_out_data (late_out[b]),
        /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
        .fifo_count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  comp_t           [LANES-1:0] head_comp;
  logic            [LANES-1:0] head_valid;
  wz_late_result_t [LANES-1:0] head_late;
  logic            [LANES-1:0] head_late_valid;
  logic            [LANES-1:0] head_cbe;
  logic            [LANES-1:0] done;
  logic                        cbe_free;
  logic            [      1:0] late_used;
  logic                        lane1_late_ok;
  logic                        cbe_valid_q;
  logic            [      1:0] cbe_held_q;
  logic            [LANES-1:0] cbe_lane_q;
  wz_cbe_quad_t    [LANES-1:0] cbe_quad_q;
  wz_cbe_quad_t    [LANES-1:0] done_quad;

  assign head_comp[0]       = comp_out[comp_rsel_q];
  assign head_comp[1]       = comp_out[!comp_rsel_q];
  assign head_valid[0]      = comp_out_valid[comp_rsel_q];
  assign head_valid[1]      = comp_out_valid[!comp_rsel_q];
  assign head_late[0]       = late_out[late_rsel_q];
  assign head_late[1]       = late_out[!late_rsel_q];
  assign head_late_valid[0] = late_out_valid[late_rsel_q];
  assign head_late_valid[1] = late_out_valid[!late_rsel_q];

  for (genvar l = 0; l < LANES; l++) begin : g_head
    assign head_cbe[l] = (head_comp[l].kind == CompReport) || (head_comp[l].kind == CompLate);
  end

  assign cbe_free = !cbe_valid_q || cbe_ready;
  assign lane1_late_ok = (head_comp[0].kind == CompLate) ? head_late_valid[1] : head_late_valid[0];

  // Nothing retires past a waiting transfer, so the ring can count the tags
  // still held by the color back end register
  assign done[0] = head_valid[0] && ((head_comp[0].kind != CompLate) || head_late_valid[0]) && cbe_free;

  // A marker in lane 0 retires alone. Control adds the samples of a cycle to the
  // queries before it applies that cycle's marker, so a quad behind the marker
  // must wait for the next cycle.
  assign done[1] = done[0] && head_valid[1] && ((head_comp[1].kind != CompLate) || lane1_late_ok) &&
      (head_comp[0].kind != CompMarker);

  assign late_used = 2'(done[0] && (head_comp[0].kind == CompLate)) +
      2'(done[1] && (head_comp[1].kind == CompLate));

  always_comb begin
    comp_pop               = '0;
    late_pop               = '0;
    comp_pop[comp_rsel_q]  = done[0];
    comp_pop[!comp_rsel_q] = done[1];
    late_pop[late_rsel_q]  = late_used != '0;
    late_pop[!late_rsel_q] = late_used == 2'd2;
  end
  assign retire_count   = 2'(done[0]) + 2'(done[1]);
  assign credit_release = CreditW'(late_used);

  // Final coverage of each completing entry
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic late_lane;
      late_lane            = (l == 1) && (head_comp[0].kind == CompLate);
      done_quad[l].tag     = TAG_W'(head_comp[l].tag);
      done_quad[l].aborted = head_comp[l].aborted;
      if (head_comp[l].kind == CompLate) begin
        done_quad[l].coverage = head_comp[l].aborted ? '0 : head_late[late_lane].coverage;
        done_quad[l].poisoned = head_late[late_lane].poisoned || head_comp[l].poisoned;
      end else begin
        done_quad[l].coverage = head_comp[l].coverage;
        done_quad[l].poisoned = head_comp[l].poisoned;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_wsel_q <= 1'b0;
      comp_rsel_q <= 1'b0;
      late_wsel_q <= 1'b0;
      late_rsel_q <= 1'b0;
      credit_q    <= '0;
    end else begin
      if (read_move) begin
        comp_wsel_q <= comp_wsel_q ^ read_valid_q[0] ^ read_valid_q[1];
      end
      comp_rsel_q <= comp_rsel_q ^ (done[0] && !done[1]);
      late_wsel_q <= late_wsel_q ^ late_order_result_valid[0] ^ late_order_result_valid[1];
      late_rsel_q <= late_rsel_q ^ (late_used == 2'd1);
      credit_q    <= credit_q + (read_move ? CreditW'(late_count) : '0) - credit_release;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic [LANES-1:0] report;
  logic             marker_done;
  logic             marker_lane;

  assign report[0] = done[0] && head_cbe[0];
  assign report[1] = done[1] && head_cbe[1];
  assign marker_done = (done[0] && (head_comp[0].kind == CompMarker)) ||
      (done[1] && (head_comp[1].kind == CompMarker));
  assign marker_lane = !(done[0] && (head_comp[0].kind == CompMarker));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbe_valid_q               <= 1'b0;
      cbe_held_q                <= '0;
      cbe_lane_q                <= '0;
      order_front_release_valid <= '0;
      order_ctrl_marker_valid   <= 1'b0;
      order_ctrl_passed_valid   <= 1'b0;
    end else begin
      if (report != '0) begin
        cbe_valid_q <= 1'b1;
        cbe_held_q  <= retire_count;
        cbe_lane_q  <= report[0] ? report : 2'b01;
      end else if (cbe_ready) begin
        cbe_valid_q <= 1'b0;
        cbe_held_q  <= '0;
        cbe_lane_q  <= '0;
      end
      order_front_release_valid <= report;
      order_ctrl_marker_valid   <= marker_done;
      order_ctrl_passed_valid   <= report != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (report != '0) begin
      cbe_quad_q[0] <= report[0] ? done_quad[0] : done_quad[1];
      cbe_quad_q[1] <= done_quad[1];
    end
    for (int l = 0; l < LANES; l++) begin
      order_front_release_draw[l] <= head_comp[l].draw_idx;
    end
    order_ctrl_marker_code <= head_comp[marker_lane].marker_code;
    order_ctrl_marker_flag <= head_comp[marker_lane].marker_flag;
    order_ctrl_marker_arg <= head_comp[marker_lane].coverage;
    order_ctrl_passed_samples <= (report[0] ? 7'($countones(
        done_quad[0].coverage
    )) : 7'd0) + (report[1] ? 7'($countones(
        done_quad[1].coverage
    )) : 7'd0);
  end

  assign retire_held = cbe_held_q;
  assign cbe_valid = active && cbe_valid_q;
  assign cbe_lane_valid = cbe_lane_q;
  assign cbe_quad = cbe_quad_q;

  assign retire_idle = !read_valid_any && (comp_out_valid == '0) && (late_valid_q == '0) &&
      (credit_q == '0) && !cbe_valid_q && (fault_valid_q == '0);

endmodule
