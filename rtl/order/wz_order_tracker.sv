// =============================================================================
// wz_order_tracker.sv : Ordering tracker between data stage and back end
// =============================================================================

module wz_order_tracker
  import wz_pkg::*;
#(
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic reset_done,

    // Order ring allocation
    input  logic                 cache_order_alloc_valid,
    output logic                 order_cache_alloc_ready,
    input  wz_desc_t             cache_order_alloc_desc,
    output logic     [TAG_W-1:0] order_cache_alloc_tag,
    output logic     [TAG_W-1:0] order_all_ring_head,

    // Hazard check and slot
    input  logic           [LANES-1:0]             split_order_hz_valid,
    input  wz_hazard_req_t [LANES-1:0]             split_order_hz_req,
    output logic           [LANES-1:0]             order_split_hz_grant,
    output logic           [LANES-1:0][SLOT_W-1:0] order_split_slot,

    // Early results
    input  logic             [LANES-1:0] early_order_result_valid,
    output logic                         order_early_result_ready,
    input  wz_early_result_t [LANES-1:0] early_order_result,

    // Shader issue and return
    output logic                          shd_issue_valid,
    input  logic                          shd_issue_ready,
    output logic              [LANES-1:0] shd_issue_lane_valid,
    output wz_shader_issue_t  [LANES-1:0] shd_issue_quad,
    input  logic                          shd_return_valid,
    output logic                          shd_return_ready,
    input  logic              [LANES-1:0] shd_return_lane_valid,
    input  wz_shader_return_t [LANES-1:0] shd_return_quad,

    // Late test
    output logic            [LANES-1:0] order_late_req_valid,
    input  logic                        late_order_req_ready,
    output wz_late_req_t    [LANES-1:0] order_late_req,
    input  logic            [LANES-1:0] late_order_result_valid,
    input  wz_late_result_t [LANES-1:0] late_order_result,
    input  logic            [LANES-1:0] late_order_hz_dec_valid,
    input  wz_hazard_req_t  [LANES-1:0] late_order_hz_dec,

    // Color back end
    output logic                     cbe_valid,
    input  logic                     cbe_ready,
    output logic         [LANES-1:0] cbe_lane_valid,
    output wz_cbe_quad_t [LANES-1:0] cbe_quad,

    // Tile front and control
    output logic          [LANES-1:0]                 order_front_release_valid,
    output logic          [LANES-1:0][DRAW_IDX_W-1:0] order_front_release_draw,
    output logic                                      order_ctrl_marker_valid,
    output wz_event_e                                 order_ctrl_marker_code,
    output logic                                      order_ctrl_marker_flag,
    output logic          [     31:0]                 order_ctrl_marker_arg,
    output logic                                      order_ctrl_passed_valid,
    output logic          [      6:0]                 order_ctrl_passed_samples,
    input  logic          [     31:0]                 ctrl_all_watchdog_bound,
    input  logic                                      ctrl_all_abort_discard,
    output logic                                      order_ctrl_fault_valid,
    input  logic                                      ctrl_order_fault_ready,
    output wz_fault_rec_t                             order_ctrl_fault,
    output logic          [      1:0]                 order_ctrl_fault_lost,
    output logic          [      7:0]                 order_ctrl_quads_issued,
    output logic                                      order_ctrl_ecc_corrected,
    output logic                                      order_ctrl_idle
);

  localparam int unsigned RingEntries = order_ring_entries(QUADS_IN_FLIGHT);
  localparam int unsigned RingW = $clog2(RingEntries);
  localparam int unsigned SlotW = $clog2(QUADS_IN_FLIGHT);
  localparam int unsigned BankW = SlotW - 1;
  localparam int unsigned ReturnW = QUAD_PIXELS * FLOAT_W + QUAD_PIXELS;

  if ((QUADS_IN_FLIGHT & (QUADS_IN_FLIGHT - 1)) != 0 || QUADS_IN_FLIGHT < 8) begin : g_size_error
    $error(
        "wz_order_tracker: QUADS_IN_FLIGHT %0d is not a power of two of at least 8", QUADS_IN_FLIGHT
    );
  end

  if (RingW > TAG_W || SlotW > SLOT_W) begin : g_width_error
    $error("wz_order_tracker: tag or slot field too narrow");
  end

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic             [  RingW:0]                           ring_head;
  logic             [  RingW:0]                           ring_tail;
  logic             [      1:0]                           retire_count;
  logic             [      1:0]                           retire_held;
  logic                                                   marker_valid;
  logic             [RingW-1:0]                           marker_tag;
  wz_event_e                                              marker_code;
  logic                                                   marker_flag;
  logic             [     31:0]                           marker_arg;
  logic                                                   marker_pop;

  logic             [LANES-1:0]                           grant_valid;
  logic             [LANES-1:0][  RingW-1:0]              grant_tag;
  logic             [LANES-1:0]                           grant_counted;

  logic             [LANES-1:0]                           result_valid;
  logic             [LANES-1:0][  SlotW-1:0]              result_slot;
  logic             [LANES-1:0]                           result_killed;
  wz_early_result_t [LANES-1:0]                           result_data;
  logic             [LANES-1:0]                           result_write;
  logic             [LANES-1:0]                           result_counted;

  logic             [LANES-1:0]                           issue_valid;
  logic             [LANES-1:0][  SlotW-1:0]              issue_slot;
  logic             [LANES-1:0]                           return_valid;
  logic             [LANES-1:0][  RingW-1:0]              return_tag;
  logic             [LANES-1:0]                           return_good;
  logic             [LANES-1:0][  SlotW-1:0]              return_slot;
  logic             [LANES-1:0][ReturnW-1:0]              return_data;

  logic             [LANES-1:0][  SlotW-1:0]              scan_slot;
  logic             [LANES-1:0]                           scan_granted;
  logic             [LANES-1:0]                           scan_result;
  logic             [LANES-1:0]                           scan_killed;
  logic             [LANES-1:0]                           scan_returned;
  logic             [LANES-1:0]                           scan_return_lane;
  logic             [LANES-1:0]                           scan_counted;
  logic                                                   ring_fixed;

  logic             [LANES-1:0][  RingW-1:0]              watch_tag;
  logic             [LANES-1:0]                           watch_outstanding;
  logic                                                   watch_fault_valid;
  wz_fault_rec_t                                          watch_fault;
  logic                                                   watch_fault_ready;

  logic             [      1:0]                           bank_read;
  logic             [      1:0][  BankW-1:0]              bank_addr;
  wz_early_result_t [      1:0]                           bank_result;
  logic             [      1:0]                           bank_result_ok;
  wz_slot_ident_t   [      1:0]                           bank_ident;
  logic             [      1:0]                           bank_ident_ok;
  logic             [      1:0][  LANES-1:0][ReturnW-1:0] bank_return;
  logic             [      1:0][  LANES-1:0]              bank_return_ok;

  logic             [LANES-1:0]                           killed_dec_valid;
  wz_hazard_req_t   [LANES-1:0]                           killed_dec;
  logic             [LANES-1:0]                           skip_dec_valid;
  wz_hazard_req_t   [LANES-1:0]                           skip_dec;
  logic                                                   parity_fault_valid;
  wz_fault_rec_t                                          parity_fault;
  logic                                                   parity_fault_ready;
  logic                                                   hazard_fault_valid;
  wz_fault_rec_t                                          hazard_fault;
  logic                                                   hazard_fault_ready;

  logic                                                   hazard_idle;
  logic                                                   issue_idle;
  logic                                                   retire_idle;

  assign order_all_ring_head = TAG_W'(ring_head[RingW-1:0]);

  for (genvar l = 0; l < LANES; l++) begin : g_slot_out
    assign order_split_slot[l] = SLOT_W'(split_order_hz_req[l].tag[SlotW-1:0]);
    assign killed_dec_valid[l] = result_valid[l] && result_killed[l] && result_counted[l];

    always_comb begin
      killed_dec[l]          = '0;
      killed_dec[l].surface  = result_data[l].surface;
      killed_dec[l].tile_x   = result_data[l].tile_x;
      killed_dec[l].tile_y   = result_data[l].tile_y;
      killed_dec[l].quad_idx = result_data[l].quad_idx;
    end
  end

  // ===========================================================================
  // Order ring
  // ===========================================================================

  wz_order_ring #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_ring (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .active                 (reset_done),
      .cache_order_alloc_valid(cache_order_alloc_valid),
      .order_cache_alloc_ready(order_cache_alloc_ready),
      .cache_order_alloc_desc (cache_order_alloc_desc),
      .order_cache_alloc_tag  (order_cache_alloc_tag),
      .ring_head              (ring_head),
      .ring_tail              (ring_tail),
      .retire_count           (retire_count),
      .retire_held            (retire_held),
      .marker_valid           (marker_valid),
      .marker_tag             (marker_tag),
      .marker_code            (marker_code),
      .marker_flag            (marker_flag),
      .marker_arg             (marker_arg),
      .marker_pop             (marker_pop),
      .grant_valid            (grant_valid),
      .grant_tag              (grant_tag),
      .grant_counted          (grant_counted),
      .result_valid           (result_valid),
      .result_slot            (result_slot),
      .result_killed          (result_killed),
      .result_counted         (result_counted),
      .issue_valid            (issue_valid),
      .issue_slot             (issue_slot),
      .return_valid           (return_valid),
      .return_tag             (return_tag),
      .return_good            (return_good),
      .scan_slot              (scan_slot),
      .scan_granted           (scan_granted),
      .scan_result            (scan_result),
      .scan_killed            (scan_killed),
      .scan_returned          (scan_returned),
      .scan_return_lane       (scan_return_lane),
      .scan_counted           (scan_counted),
      .watch_tag              (watch_tag),
      .watch_outstanding      (watch_outstanding),
      .ring_fixed             (ring_fixed)
  );

  // ===========================================================================
  // Hazard table and grant
  // ===========================================================================

  wz_hazard_table #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_hazard (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .active                 (reset_done),
      .ring_head              (ring_head[RingW-1:0]),
      .split_order_hz_valid   (split_order_hz_valid),
      .split_order_hz_req     (split_order_hz_req),
      .order_split_hz_grant   (order_split_hz_grant),
      .grant_valid            (grant_valid),
      .grant_tag              (grant_tag),
      .grant_counted          (grant_counted),
      .late_order_hz_dec_valid(late_order_hz_dec_valid),
      .late_order_hz_dec      (late_order_hz_dec),
      .killed_dec_valid       (killed_dec_valid),
      .killed_dec             (killed_dec),
      .skip_dec_valid         (skip_dec_valid),
      .skip_dec               (skip_dec),
      .hazard_fault_valid     (hazard_fault_valid),
      .hazard_fault           (hazard_fault),
      .hazard_fault_ready     (hazard_fault_ready),
      .hazard_idle            (hazard_idle)
  );

  // ===========================================================================
  // Tag epoch
  // ===========================================================================

  // The shader array keeps its quads through a reset of this block, so a return can name a
  // tag issued before the reset. The epoch is deliberately left out of reset, because only
  // a flop that keeps its value can tell those tags apart, and it steps once as reset ends.
  // Its power-up value is arbitrary.
  logic [TAG_EPOCH_W-1:0] epoch_q;
  logic                   epoch_stepped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_stepped_q <= 1'b0;
    end else if (reset_done) begin
      epoch_stepped_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reset_done && !epoch_stepped_q) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  // ===========================================================================
  // Early results, shader issue and watchdog
  // ===========================================================================

  wz_order_issue #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .active                  (reset_done),
      .tag_epoch               (epoch_q),
      .early_order_result_valid(early_order_result_valid),
      .order_early_result_ready(order_early_result_ready),
      .early_order_result      (early_order_result),
      .result_valid            (result_valid),
      .result_slot             (result_slot),
      .result_killed           (result_killed),
      .result_data             (result_data),
      .result_write            (result_write),
      .shd_issue_valid         (shd_issue_valid),
      .shd_issue_ready         (shd_issue_ready),
      .shd_issue_lane_valid    (shd_issue_lane_valid),
      .shd_issue_quad          (shd_issue_quad),
      .issue_valid             (issue_valid),
      .issue_slot              (issue_slot),
      .order_ctrl_quads_issued (order_ctrl_quads_issued),
      .ctrl_all_watchdog_bound (ctrl_all_watchdog_bound),
      .watch_tag               (watch_tag),
      .watch_outstanding       (watch_outstanding),
      .watch_fault_valid       (watch_fault_valid),
      .watch_fault             (watch_fault),
      .watch_fault_ready       (watch_fault_ready),
      .issue_idle              (issue_idle)
  );

  // ===========================================================================
  // Shader return
  // ===========================================================================

  // Returns are registered and always taken. A tag outside the ring or of an earlier epoch is refused.
  logic              [LANES-1:0] return_valid_q;
  wz_shader_return_t [LANES-1:0] return_q;
  logic              [LANES-1:0] return_bad;

  assign shd_return_ready = reset_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q <= shd_return_valid ? shd_return_lane_valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (shd_return_valid) begin
      return_q <= shd_return_quad;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_return
    logic tag_in_ring;
    logic tag_in_epoch;
    if (TAG_W > RingW) begin : g_tag_range
      assign tag_in_ring = (return_q[l].tag[TAG_W-1:RingW] == '0);
    end else begin : g_tag_full
      assign tag_in_ring = 1'b1;
    end
    assign tag_in_epoch    = return_q[l].tag[SHADER_TAG_W-1:TAG_W] == epoch_q;
    assign return_valid[l] = return_valid_q[l] && tag_in_ring && tag_in_epoch;
    assign return_tag[l]   = return_q[l].tag[RingW-1:0];
    assign return_slot[l]  = return_q[l].tag[SlotW-1:0];
    assign return_data[l]  = {return_q[l].depth, return_q[l].discard};
    assign return_bad[l]   = return_valid_q[l] && !return_good[l];
  end

  // ===========================================================================
  // Late slots
  // ===========================================================================

  wz_late_slots #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_slots (
      .clk           (clk),
      .result_write  (result_write),
      .result_slot   (result_slot),
      .result_data   (result_data),
      .return_write  (return_good),
      .return_slot   (return_slot),
      .return_data   (return_data),
      .bank_read     (bank_read),
      .bank_addr     (bank_addr),
      .bank_result   (bank_result),
      .bank_result_ok(bank_result_ok),
      .bank_ident    (bank_ident),
      .bank_ident_ok (bank_ident_ok),
      .bank_return   (bank_return),
      .bank_return_ok(bank_return_ok)
  );

  // ===========================================================================
  // Retirement
  // ===========================================================================

  wz_order_retire #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_retire (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .active                   (reset_done),
      .ctrl_all_abort_discard   (ctrl_all_abort_discard),
      .ring_head                (ring_head),
      .ring_tail                (ring_tail),
      .retire_count             (retire_count),
      .retire_held              (retire_held),
      .marker_valid             (marker_valid),
      .marker_tag               (marker_tag),
      .marker_code              (marker_code),
      .marker_flag              (marker_flag),
      .marker_arg               (marker_arg),
      .marker_pop               (marker_pop),
      .scan_slot                (scan_slot),
      .scan_granted             (scan_granted),
      .scan_result              (scan_result),
      .scan_killed              (scan_killed),
      .scan_returned            (scan_returned),
      .scan_return_lane         (scan_return_lane),
      .scan_counted             (scan_counted),
      .bank_read                (bank_read),
      .bank_addr                (bank_addr),
      .bank_result              (bank_result),
      .bank_result_ok           (bank_result_ok),
      .bank_ident               (bank_ident),
      .bank_ident_ok            (bank_ident_ok),
      .bank_return              (bank_return),
      .bank_return_ok           (bank_return_ok),
      .order_late_req_valid     (order_late_req_valid),
      .late_order_req_ready     (late_order_req_ready),
      .order_late_req           (order_late_req),
      .late_order_result_valid  (late_order_result_valid),
      .late_order_result        (late_order_result),
      .cbe_valid                (cbe_valid),
      .cbe_ready                (cbe_ready),
      .cbe_lane_valid           (cbe_lane_valid),
      .cbe_quad                 (cbe_quad),
      .order_front_release_valid(order_front_release_valid),
      .order_front_release_draw (order_front_release_draw),
      .order_ctrl_marker_valid  (order_ctrl_marker_valid),
      .order_ctrl_marker_code   (order_ctrl_marker_code),
      .order_ctrl_marker_flag   (order_ctrl_marker_flag),
      .order_ctrl_marker_arg    (order_ctrl_marker_arg),
      .order_ctrl_passed_valid  (order_ctrl_passed_valid),
      .order_ctrl_passed_samples(order_ctrl_passed_samples),
      .skip_dec_valid           (skip_dec_valid),
      .skip_dec                 (skip_dec),
      .parity_fault_valid       (parity_fault_valid),
      .parity_fault             (parity_fault),
      .parity_fault_ready       (parity_fault_ready),
      .retire_idle              (retire_idle)
  );

  // ===========================================================================
  // Fault records
  // ===========================================================================

  // Bad returns of one transfer enter a queue together and leave one per record. A transfer that
  // finds the queue full is dropped and its records are counted by control as overflow, because
  // shader returns are never refused and a rogue shader can return two bad tags every cycle.
  typedef struct packed {
    logic [LANES-1:0]                   lane_valid;
    logic [LANES-1:0][SHADER_TAG_W-1:0] tag;
  } bad_entry_t;

  bad_entry_t          bad_in;
  bad_entry_t          bad_out;
  logic                bad_out_valid;
  logic                bad_in_ready;
  logic                bad_pop;
  logic                bad_lane_q;
  logic                bad_lane;
  logic                bad_ready;
  logic                fault_load;
  logic                fault_valid_q;
  wz_fault_rec_t       fault_q;
  wz_fault_rec_t       fault_next;
  logic                fault_any;
  logic          [1:0] lost_q;

  always_comb begin
    bad_in = '0;
    for (int l = 0; l < LANES; l++) begin
      bad_in.lane_valid[l] = return_bad[l];
      bad_in.tag[l]        = return_q[l].tag;
    end
  end

  wz_fifo #(
      .WIDTH($bits(bad_entry_t)),
      .DEPTH(8)
  ) u_bad_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid ((return_bad != '0) && bad_in_ready),
      .fifo_in_ready (bad_in_ready),
      .fifo_in_data  (bad_in),
      .fifo_out_valid(bad_out_valid),
      .fifo_out_ready(bad_pop),
      .fifo_out_data (bad_out),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .fifo_count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Lane 0 of the head entry is sent first unless it is empty or already sent
  assign bad_lane = bad_lane_q || !bad_out.lane_valid[0];
  assign bad_pop = bad_ready && (bad_lane || !bad_out.lane_valid[1]);

  assign fault_load = !fault_valid_q || ctrl_order_fault_ready;

  // The four record sources take turns, so that a steady stream from one of them (a burst
  // of overdue quads, say) cannot hold a queued bad return past the logging deadline
  localparam int unsigned FaultKinds = 4;
  localparam int unsigned KindHazard = 0;
  localparam int unsigned KindParity = 1;
  localparam int unsigned KindWatch = 2;
  localparam int unsigned KindBad = 3;

  logic [FaultKinds-1:0] kind_valid;
  logic [           1:0] kind_last_q;
  logic [           1:0] kind_pick;

  assign kind_valid[KindHazard] = hazard_fault_valid;
  assign kind_valid[KindParity] = parity_fault_valid;
  assign kind_valid[KindWatch]  = watch_fault_valid;
  assign kind_valid[KindBad]    = bad_out_valid;

  always_comb begin
    kind_pick = kind_last_q;
    fault_any = 1'b0;
    for (int offset = FaultKinds; offset >= 1; offset--) begin
      logic [1:0] candidate;
      candidate = kind_last_q + 2'(offset);
      if (kind_valid[candidate]) begin
        kind_pick = candidate;
        fault_any = 1'b1;
      end
    end
  end

  always_comb begin
    fault_next         = '0;
    hazard_fault_ready = 1'b0;
    parity_fault_ready = 1'b0;
    watch_fault_ready  = 1'b0;
    bad_ready          = 1'b0;
    case (kind_pick)
      2'(KindHazard): begin
        fault_next         = hazard_fault;
        hazard_fault_ready = fault_load && fault_any;
      end
      2'(KindParity): begin
        fault_next         = parity_fault;
        parity_fault_ready = fault_load && fault_any;
      end
      2'(KindWatch): begin
        fault_next        = watch_fault;
        watch_fault_ready = fault_load && fault_any;
      end
      default: begin
        fault_next.cause = FAULT_BAD_RETURN;
        fault_next.addr  = ADDR_W'(bad_out.tag[bad_lane]);
        bad_ready        = fault_load && fault_any;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_last_q <= '0;
    end else if (fault_load && fault_any) begin
      kind_last_q <= kind_pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      bad_lane_q    <= 1'b0;
    end else begin
      if (fault_load) begin
        fault_valid_q <= fault_any;
      end
      if (bad_pop) begin
        bad_lane_q <= 1'b0;
      end else if (bad_ready) begin
        bad_lane_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fault_load) begin
      fault_q <= fault_next;
    end
  end

  assign order_ctrl_fault_valid = reset_done && fault_valid_q;
  assign order_ctrl_fault       = fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      lost_q <= bad_in_ready ? 2'd0 : 2'(return_bad[0]) + 2'(return_bad[1]);
    end
  end

  assign order_ctrl_fault_lost = lost_q;

  assign order_ctrl_ecc_corrected = ring_fixed;

  // ===========================================================================
  // Idle
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ctrl_idle <= 1'b0;
    end else begin
      order_ctrl_idle <= (ring_head == ring_tail) && hazard_idle && issue_idle && retire_idle &&
          (return_valid_q == '0) && !bad_out_valid && !fault_valid_q && (lost_q == '0);
    end
  end

endmodule
