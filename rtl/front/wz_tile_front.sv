// =============================================================================
// wz_tile_front.sv : Tile front, packet store, range and descriptors
// =============================================================================

module wz_tile_front
  import wz_pkg::*;
#(
    parameter int unsigned MSAA_MAX        = MSAA_MAX_DEFAULT,
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              reset_done,
    input  logic                                              rast_pkt_valid,
    output logic                                              rast_pkt_ready,
    input  wz_raster_pkt_t                                    rast_pkt,
    input  wz_draw_state_t  [DRAW_STATES-1:0]                 ctrl_front_draw_staging,
    input  wz_surface_t     [   SURFACES-1:0]                 ctrl_front_surf_staging,
    input  logic                                              ctrl_front_hold,
    output wz_draw_state_t  [DRAW_STATES-1:0]                 front_all_draw_state,
    output wz_surface_t     [   SURFACES-1:0]                 front_all_surface,
    output logic                                              front_hiz_desc_valid,
    input  logic                                              hiz_front_desc_ready,
    output wz_desc_t                                          front_hiz_desc,
    output logic                                              front_hiz_range_valid,
    output wz_desc_range_t                                    front_hiz_range,
    input  logic                                              hiz_front_range_pop,
    input  logic                                              hiz_front_cull_valid,
    input  logic            [STORE_IDX_W-1:0]                 hiz_front_cull_store_idx,
    input  logic            [ DRAW_IDX_W-1:0]                 hiz_front_cull_draw,
    input  logic                                              split_front_store_rd_valid,
    input  logic            [STORE_IDX_W-1:0]                 split_front_store_rd_idx,
    output wz_store_entry_t                                   front_split_store_rd_data,
    output logic                                              front_split_store_rd_poisoned,
    output logic                                              front_split_store_fwd_valid,
    output wz_store_entry_t                                   front_split_store_fwd_data,
    input  logic            [      LANES-1:0]                 early_front_release_valid,
    input  logic            [      LANES-1:0][DRAW_IDX_W-1:0] early_front_release_draw,
    input  logic            [      LANES-1:0]                 order_front_release_valid,
    input  logic            [      LANES-1:0][DRAW_IDX_W-1:0] order_front_release_draw,
    output logic                                              front_cache_surf_inval_valid,
    output logic            [ SURF_IDX_W-1:0]                 front_cache_surf_inval_idx,
    input  logic                                              cache_front_surf_inval_done,
    output logic                                              front_ttab_surf_inval_valid,
    output logic            [ SURF_IDX_W-1:0]                 front_ttab_surf_inval_idx,
    input  logic                                              ttab_front_surf_inval_done,
    output logic                                              front_hiz_surf_inval_valid,
    output logic            [ SURF_IDX_W-1:0]                 front_hiz_surf_inval_idx,
    input  logic                                              hiz_front_surf_inval_done,
    output logic                                              front_cache_clear_valid,
    input  logic                                              cache_front_clear_ready,
    output wz_clear_cmd_t                                     front_cache_clear,
    input  logic                                              cache_front_clear_done,
    output logic                                              front_hiz_clear_valid,
    input  logic                                              hiz_front_clear_ready,
    output wz_clear_cmd_t                                     front_hiz_clear,
    input  logic                                              hiz_front_clear_done,
    output logic                                              front_ttab_clear_valid,
    input  logic                                              ttab_front_clear_ready,
    output wz_clear_cmd_t                                     front_ttab_clear,
    input  logic                                              ttab_front_clear_done,
    output logic                                              front_ctrl_fault_valid,
    input  logic                                              ctrl_front_fault_ready,
    output wz_fault_rec_t                                     front_ctrl_fault,
    output logic            [CORRECTED_W-1:0]                 front_ctrl_ecc_corrected,
    output logic                                              front_ctrl_idle
);

  /* verilator lint_off UNUSEDPARAM */  // read latency of the store port, kept equal to the split's
  localparam int unsigned STORE_RD_LAT = 2;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned OutDepth = 16;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned RangeDepth = 32;
  localparam int unsigned RangeCountW = $clog2(RangeDepth + 1);
  localparam int unsigned StoreCountW = $clog2(QUADS_IN_FLIGHT + 1);
  localparam int unsigned DrawCountW = 16;
  localparam int unsigned ReleasePorts = 2 * LANES;
  localparam int unsigned PixelSamples = MAX_SAMPLES;
  localparam int unsigned SampleCounts = 4;

  if (!(MSAA_MAX == 1 || MSAA_MAX == 2 || MSAA_MAX == 4 || MSAA_MAX == 8)) begin : g_bad_msaa
    $error("wz_tile_front: MSAA_MAX %0d not supported", MSAA_MAX);
  end

  if (QUADS_IN_FLIGHT > (1 << STORE_IDX_W)) begin : g_bad_store
    $error("wz_tile_front: store index too narrow for %0d entries", QUADS_IN_FLIGHT);
  end

  // Descriptor fields known before the range is formed
  typedef struct packed {
    logic                    is_marker;
    wz_event_e               marker_code;
    logic                    marker_flag;
    logic [31:0]             marker_arg;
    logic [STORE_IDX_W-1:0]  store_idx;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [SURF_IDX_W-1:0]   surface;
    logic [DRAW_IDX_W-1:0]   draw_idx;
    wz_format_e              format;
    logic [1:0]              samples_log2;
    logic [TILE_QUADS-1:0]   quad_mask;
    logic [QUAD_COUNT_W-1:0] quad_count;
    logic [TILE_SAMPLE_CNT_W-1:0] sample_count;
    wz_test_mode_e           test_mode;
    logic                    back_facing;
    logic                    full_cover;
    logic                    writes_depth;
    logic                    writes_stencil;
    logic                    stencil_test;
    logic                    needs_tile;
  } front_side_t;

  // Fields that travel beside the range pipeline
  typedef struct packed {
    logic                         is_marker;
    logic [TILE_SAMPLE_CNT_W-1:0] sample_count;
  } range_side_t;

  // ===========================================================================
  // Input port
  // ===========================================================================

  logic                            accept_stall_q;
  logic                            out_valid;
  logic                            accept;
  logic                            accept_commit;
  logic                            accept_clear;
  logic                            accept_tile;
  logic          [  OutCountW-1:0] out_credit_q;
  logic          [  OutCountW-1:0] out_credit_next;
  logic          [StoreCountW-1:0] store_credit_q;
  logic          [StoreCountW-1:0] store_credit_next;
  logic          [RangeCountW-1:0] range_credit_q;
  logic          [RangeCountW-1:0] range_credit_next;
  logic                            commit_busy_next;
  logic                            out_pop;
  logic                            drop_s1;
  logic                            drop_tile_s1;

  assign rast_pkt_ready = reset_done && !accept_stall_q && !ctrl_front_hold;
  assign accept = rast_pkt_valid && rast_pkt_ready;
  assign accept_commit  = accept && rast_pkt.is_event &&
      (rast_pkt.event_pkt.code == EVT_DRAW_COMMIT || rast_pkt.event_pkt.code == EVT_SURF_COMMIT);
  assign accept_clear = accept && rast_pkt.is_event && (rast_pkt.event_pkt.code == EVT_FAST_CLEAR);
  assign accept_tile = accept && !rast_pkt.is_event;

  // Output slots and store entries are reserved at the port, so nothing behind it stalls
  always_comb begin
    out_credit_next = out_credit_q;
    if (accept && !accept_commit) begin
      out_credit_next = out_credit_next - 1'b1;
    end
    if (out_pop) begin
      out_credit_next = out_credit_next + 1'b1;
    end
    if (drop_s1) begin
      out_credit_next = out_credit_next + 1'b1;
    end
  end

  // A range waits for HiZ to test its descriptor, so its slot is freed by the test
  always_comb begin
    range_credit_next = range_credit_q;
    if (accept && !accept_commit) begin
      range_credit_next = range_credit_next - 1'b1;
    end
    if (hiz_front_range_pop) begin
      range_credit_next = range_credit_next + 1'b1;
    end
    if (drop_s1) begin
      range_credit_next = range_credit_next + 1'b1;
    end
  end

  always_comb begin
    store_credit_next = store_credit_q;
    if (accept_tile) begin
      store_credit_next = store_credit_next - 1'b1;
    end
    if (split_front_store_rd_valid) begin
      store_credit_next = store_credit_next + 1'b1;
    end
    if (drop_tile_s1) begin
      store_credit_next = store_credit_next + 1'b1;
    end
    if (hiz_front_cull_valid) begin
      store_credit_next = store_credit_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_stall_q <= 1'b0;
      out_credit_q   <= OutCountW'(OutDepth);
      store_credit_q <= StoreCountW'(QUADS_IN_FLIGHT);
      range_credit_q <= RangeCountW'(RangeDepth);
    end else begin
      accept_stall_q <= (out_credit_next == '0) || (store_credit_next == '0) || (range_credit_next == '0) ||
          accept_commit || accept_clear || commit_busy_next;
      out_credit_q <= out_credit_next;
      store_credit_q <= store_credit_next;
      range_credit_q <= range_credit_next;
    end
  end

  // ===========================================================================
  // Stage 1: decode, table lookup, quad mask, store write
  // ===========================================================================

  logic           valid_s1;
  wz_raster_pkt_t pkt_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= accept && !accept_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !accept_commit) begin
      pkt_s1 <= rast_pkt;
    end
  end

  // Quad mask and full coverage per sample count
  logic [  TILE_QUADS-1:0] quad_mask_s1;
  logic [SampleCounts-1:0] full_by_samples_s1;
  logic [  TILE_COV_W-1:0] coverage_s1;

  assign coverage_s1 = pkt_s1.tile.coverage;

  for (genvar quad = 0; quad < TILE_QUADS; quad++) begin : g_quad_mask
    assign quad_mask_s1[quad] = |coverage_s1[quad*QUAD_COV_W+:QUAD_COV_W];
  end

  for (genvar count = 0; count < SampleCounts; count++) begin : g_full
    logic [TILE_PIXELS-1:0] pixel_full;
    for (genvar pixel = 0; pixel < TILE_PIXELS; pixel++) begin : g_pixel
      assign pixel_full[pixel] = &coverage_s1[pixel*PixelSamples+:(1<<count)];
    end
    assign full_by_samples_s1[count] = &pixel_full;
  end

  // Event and drop decisions
  logic is_marker_s1;
  logic tile_empty_s1;
  logic store_write_s1;

  assign is_marker_s1 = pkt_s1.is_event && (pkt_s1.event_pkt.code == EVT_QUERY_BEGIN ||
      pkt_s1.event_pkt.code == EVT_QUERY_END || pkt_s1.event_pkt.code == EVT_FENCE ||
      pkt_s1.event_pkt.code == EVT_FAST_CLEAR);
  assign tile_empty_s1 = (quad_mask_s1 == '0);
  assign drop_tile_s1 = valid_s1 && !pkt_s1.is_event && tile_empty_s1;
  assign drop_s1 = drop_tile_s1 || (valid_s1 && pkt_s1.is_event && !is_marker_s1);
  assign store_write_s1 = valid_s1 && !pkt_s1.is_event && !tile_empty_s1;

  // Draw state and surface of the packet
  wz_draw_state_t       draw_state_s1;
  wz_format_e           format_s1;
  logic           [1:0] samples_log2_s1;

  assign draw_state_s1   = front_all_draw_state[pkt_s1.tile.draw_idx];
  assign format_s1       = front_all_surface[draw_state_s1.surface].format;
  assign samples_log2_s1 = front_all_surface[draw_state_s1.surface].samples_log2;

  wz_test_mode_e mode_s1;
  logic          writes_depth_s1;
  logic          writes_stencil_s1;
  logic          stencil_test_s1;
  logic          needs_tile_s1;

  wz_test_mode u_test_mode (
      .mode_draw_state    (draw_state_s1),
      .mode_back_facing   (pkt_s1.tile.back_facing),
      .mode_test_mode     (mode_s1),
      .mode_writes_depth  (writes_depth_s1),
      .mode_writes_stencil(writes_stencil_s1),
      .mode_stencil_test  (stencil_test_s1),
      .mode_needs_tile    (needs_tile_s1)
  );

  // Packet store
  logic            [STORE_IDX_W-1:0] store_idx_s1;
  /* verilator lint_off UNUSED */  // observed by the checker, reserved entries keep it set
  logic                              store_alloc_ready;
  /* verilator lint_on UNUSED */
  wz_store_entry_t                   store_entry_s1;
  logic                              store_rd_single;
  logic                              store_rd_double;

  assign store_entry_s1.coverage = pkt_s1.tile.coverage;
  assign store_entry_s1.plane_a  = pkt_s1.tile.plane_a;
  assign store_entry_s1.plane_b  = pkt_s1.tile.plane_b;
  assign store_entry_s1.plane_c  = pkt_s1.tile.plane_c;

  wz_packet_store #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_packet_store (
      .clk              (clk),
      .rst_n            (rst_n),
      .store_alloc_valid(store_write_s1),
      .store_alloc_idx  (store_idx_s1),
      .store_alloc_ready(store_alloc_ready),
      .store_alloc_data (store_entry_s1),
      .store_rd_valid   (split_front_store_rd_valid),
      .store_rd_idx     (split_front_store_rd_idx),
      .store_rd_data    (front_split_store_rd_data),
      .store_rd_single  (store_rd_single),
      .store_rd_double  (store_rd_double),
      .store_fwd_valid  (front_split_store_fwd_valid),
      .store_fwd_data   (front_split_store_fwd_data),
      .store_free_valid (hiz_front_cull_valid),
      .store_free_idx   (hiz_front_cull_store_idx)
  );

  // Covered samples, for the culled-sample counter
  logic [TILE_COV_W-1:0] sample_mask_s1;

  for (genvar pixel = 0; pixel < TILE_PIXELS; pixel++) begin : g_sample_mask
    assign sample_mask_s1[pixel*MAX_SAMPLES+:MAX_SAMPLES] = MAX_SAMPLES'((1 << (1 << samples_log2_s1)) - 1);
  end

  // Descriptor fields
  front_side_t side_s1;

  always_comb begin
    side_s1 = '0;
    if (pkt_s1.is_event) begin
      side_s1.is_marker   = 1'b1;
      side_s1.marker_code = pkt_s1.event_pkt.code;
      side_s1.marker_flag = pkt_s1.event_pkt.flag;
      side_s1.marker_arg  = pkt_s1.event_pkt.arg;
      side_s1.quad_count  = QUAD_COUNT_W'(1);
    end else begin
      side_s1.store_idx      = store_idx_s1;
      side_s1.tile_x         = pkt_s1.tile.tile_x;
      side_s1.tile_y         = pkt_s1.tile.tile_y;
      side_s1.surface        = draw_state_s1.surface;
      side_s1.draw_idx       = pkt_s1.tile.draw_idx;
      side_s1.format         = format_s1;
      side_s1.samples_log2   = samples_log2_s1;
      side_s1.quad_mask      = quad_mask_s1;
      side_s1.quad_count     = QUAD_COUNT_W'($countones(quad_mask_s1));
      side_s1.sample_count   = TILE_SAMPLE_CNT_W'($countones(coverage_s1 & sample_mask_s1));
      side_s1.test_mode      = mode_s1;
      side_s1.back_facing    = pkt_s1.tile.back_facing;
      side_s1.full_cover     = full_by_samples_s1[samples_log2_s1];
      side_s1.writes_depth   = writes_depth_s1;
      side_s1.writes_stencil = writes_stencil_s1;
      side_s1.stencil_test   = stencil_test_s1;
      side_s1.needs_tile     = needs_tile_s1;
    end
  end

  // ===========================================================================
  // Packet-store errors
  // ===========================================================================

  // The tile and draw state of each entry are kept beside it for the fault record, and
  // read with the entry so that they line up with its decode two cycles later
  typedef struct packed {
    logic [SURF_IDX_W-1:0]   surface;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [DRAW_IDX_W-1:0]   draw_idx;
  } store_owner_t;

  localparam int unsigned OwnerAddrW = $clog2(QUADS_IN_FLIGHT);
  localparam int unsigned FaultDepth = 4;

  store_owner_t                             owner_s1;
  store_owner_t                             owner_rdata;
  store_owner_t                             owner_q;
  logic                                     owner_read_q;
  wz_fault_rec_t                            store_fault;
  /* verilator lint_off UNUSEDSIGNAL */  // observed by the checker
  logic                                     store_fault_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [$clog2(FaultDepth+1)-1:0] store_fault_count;

  assign owner_s1.surface  = draw_state_s1.surface;
  assign owner_s1.tile_x   = pkt_s1.tile.tile_x;
  assign owner_s1.tile_y   = pkt_s1.tile.tile_y;
  assign owner_s1.draw_idx = pkt_s1.tile.draw_idx;

  // Side RAMs are written a cycle after the store allocation, like the store itself, so
  // the new index drives no macro address pins on its way to the descriptor
  logic                    side_write_q;
  logic [ OwnerAddrW-1:0]  side_waddr_q;
  store_owner_t            side_owner_q;
  logic [QUAD_COUNT_W-1:0] side_quad_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_write_q <= 1'b0;
    end else begin
      side_write_q <= store_write_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (store_write_s1) begin
      side_waddr_q      <= store_idx_s1[OwnerAddrW-1:0];
      side_owner_q      <= owner_s1;
      side_quad_count_q <= side_s1.quad_count;
    end
  end

  wz_ram_1r1w #(
      .DEPTH(QUADS_IN_FLIGHT),
      .WIDTH($bits(store_owner_t))
  ) u_owner_ram (
      .clk      (clk),
      .ram_write(side_write_q),
      .ram_waddr(side_waddr_q),
      .ram_wdata(side_owner_q),
      .ram_read (split_front_store_rd_valid),
      .ram_raddr(split_front_store_rd_idx[OwnerAddrW-1:0]),
      .ram_rdata(owner_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_read_q <= 1'b0;
    end else begin
      owner_read_q <= split_front_store_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (owner_read_q) begin
      owner_q <= owner_rdata;
    end
  end

  // The packet store is not a memory object, so the record's address is 0
  assign store_fault.cause    = FAULT_ECC_STORE;
  assign store_fault.addr     = '0;
  assign store_fault.surface  = owner_q.surface;
  assign store_fault.tile_x   = owner_q.tile_x;
  assign store_fault.tile_y   = owner_q.tile_y;
  assign store_fault.draw_idx = owner_q.draw_idx;

  wz_fifo #(
      .WIDTH($bits(wz_fault_rec_t)),
      .DEPTH(FaultDepth)
  ) u_fault_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (store_rd_double),
      .fifo_in_ready (store_fault_room),
      .fifo_in_data  (store_fault),
      .fifo_out_valid(front_ctrl_fault_valid),
      .fifo_out_ready(ctrl_front_fault_ready),
      .fifo_out_data (front_ctrl_fault),
      .fifo_count    (store_fault_count)
  );

  assign front_split_store_rd_poisoned = store_rd_double;

  // ===========================================================================
  // Conservative range pipeline
  // ===========================================================================

  logic                         range_valid;
  logic        [HIZ_CODE_W-1:0] range_lo;
  logic        [HIZ_CODE_W-1:0] range_hi;
  range_side_t                  range_side_in;
  range_side_t                  range_side;
  logic                         range_busy;

  assign range_side_in.is_marker    = side_s1.is_marker;
  assign range_side_in.sample_count = side_s1.sample_count;

  wz_tile_range #(
      .SIDE_W($bits(range_side_t))
  ) u_tile_range (
      .clk                (clk),
      .rst_n              (rst_n),
      .range_load_in      (accept && !accept_commit),
      .range_plane_a_in   (rast_pkt.tile.plane_a),
      .range_plane_b_in   (rast_pkt.tile.plane_b),
      .range_plane_c_in   (rast_pkt.tile.plane_c),
      .range_valid_in     (valid_s1 && !drop_s1),
      .range_vertex_min_in(pkt_s1.tile.z_vertex_min),
      .range_vertex_max_in(pkt_s1.tile.z_vertex_max),
      .range_format_in    (format_s1),
      .range_side_in      (range_side_in),
      .range_valid_out    (range_valid),
      .range_lo_out       (range_lo),
      .range_hi_out       (range_hi),
      .range_side_out     (range_side),
      .range_busy         (range_busy)
  );

  // ===========================================================================
  // Descriptor output queue
  // ===========================================================================

  // The descriptor leaves in the packet's first cycle so that the HiZ lookup runs beside
  // the range pipeline. Its range follows through the range queue below.
  logic                              probe_valid;
  wz_desc_t                          out_desc;
  wz_desc_t                          out_queued;
  logic                              out_bypass;
  logic                              out_push;
  /* verilator lint_off UNUSED */  // observed by the checker, reserved slots keep it set
  logic                              out_in_ready;
  /* verilator lint_on UNUSED */
  logic     [$clog2(OutDepth+1)-1:0] out_count;

  assign probe_valid = valid_s1 && !drop_s1;

  always_comb begin
    out_desc                = '0;
    out_desc.is_marker      = side_s1.is_marker;
    out_desc.marker_code    = side_s1.marker_code;
    out_desc.marker_flag    = side_s1.marker_flag;
    out_desc.marker_arg     = side_s1.marker_arg;
    out_desc.store_idx      = side_s1.store_idx;
    out_desc.tile_x         = side_s1.tile_x;
    out_desc.tile_y         = side_s1.tile_y;
    out_desc.surface        = side_s1.surface;
    out_desc.draw_idx       = side_s1.draw_idx;
    out_desc.format         = side_s1.format;
    out_desc.samples_log2   = side_s1.samples_log2;
    out_desc.quad_mask      = side_s1.quad_mask;
    out_desc.quad_count     = side_s1.quad_count;
    out_desc.test_mode      = side_s1.test_mode;
    out_desc.back_facing    = side_s1.back_facing;
    out_desc.full_cover     = side_s1.full_cover;
    out_desc.writes_depth   = side_s1.writes_depth;
    out_desc.writes_stencil = side_s1.writes_stencil;
    out_desc.stencil_test   = side_s1.stencil_test;
    out_desc.needs_tile     = side_s1.needs_tile;
  end

  wz_fifo_ram #(
      .WIDTH($bits(wz_desc_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (out_push),
      .fifo_in_ready (out_in_ready),
      .fifo_in_data  (out_desc),
      .fifo_out_valid(out_valid),
      .fifo_out_ready(hiz_front_desc_ready && out_valid),
      .fifo_out_data (out_queued),
      .fifo_count    (out_count)
  );

  // A new descriptor passes the empty queue in the cycle it is formed, and is queued
  // only when it is not taken at once
  assign out_bypass           = probe_valid && (out_count == '0);
  assign out_push             = probe_valid && !(out_bypass && hiz_front_desc_ready);
  assign front_hiz_desc_valid = out_valid || out_bypass;
  assign front_hiz_desc       = out_valid ? out_queued : out_desc;
  assign out_pop              = front_hiz_desc_valid && hiz_front_desc_ready;

  // ===========================================================================
  // Range queue
  // ===========================================================================

  wz_desc_range_t                        range_out;
  wz_desc_range_t                        range_queued;
  logic                                  range_queue_valid;
  logic                                  range_push;
  /* verilator lint_off UNUSED */  // observed by the checker, reserved slots keep it set
  logic                                  range_in_ready;
  /* verilator lint_on UNUSED */
  logic           [$clog2(RangeDepth+1)-1:0] range_count;

  assign range_out.range_lo     = range_side.is_marker ? '0 : range_lo;
  assign range_out.range_hi     = range_side.is_marker ? '0 : range_hi;
  assign range_out.sample_count = range_side.sample_count;

  wz_fifo #(
      .WIDTH($bits(wz_desc_range_t)),
      .DEPTH(RangeDepth)
  ) u_range_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (range_push),
      .fifo_in_ready (range_in_ready),
      .fifo_in_data  (range_out),
      .fifo_out_valid(range_queue_valid),
      .fifo_out_ready(hiz_front_range_pop && range_queue_valid),
      .fifo_out_data (range_queued),
      .fifo_count    (range_count)
  );

  // The HiZ test can meet a range in the cycle it leaves the pipeline
  assign range_push            = range_valid && !(range_count == '0 && hiz_front_range_pop);
  assign front_hiz_range_valid = range_queue_valid || range_valid;
  assign front_hiz_range       = range_queue_valid ? range_queued : range_out;

  // ===========================================================================
  // Quads in flight per draw state
  // ===========================================================================

  // A culled packet's quads never reach a release port, so its quad count is kept
  // beside the store entry and subtracted a cycle after the cull
  localparam int unsigned StoreAddrW = $clog2(QUADS_IN_FLIGHT);

  logic                    cull_valid_q;
  logic [  DRAW_IDX_W-1:0] cull_draw_q;
  logic [QUAD_COUNT_W-1:0] cull_quads;

  wz_ram_1r1w #(
      .DEPTH(QUADS_IN_FLIGHT),
      .WIDTH(QUAD_COUNT_W)
  ) u_quad_count_ram (
      .clk      (clk),
      .ram_write(side_write_q),
      .ram_waddr(side_waddr_q[StoreAddrW-1:0]),
      .ram_wdata(side_quad_count_q),
      .ram_read (hiz_front_cull_valid),
      .ram_raddr(hiz_front_cull_store_idx[StoreAddrW-1:0]),
      .ram_rdata(cull_quads)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cull_valid_q <= 1'b0;
    end else begin
      cull_valid_q <= hiz_front_cull_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (hiz_front_cull_valid) begin
      cull_draw_q <= hiz_front_cull_draw;
    end
  end

  logic [ DRAW_STATES-1:0][DrawCountW-1:0] draw_count_q;
  logic [ReleasePorts-1:0]                 release_valid;
  logic [ReleasePorts-1:0][DRAW_IDX_W-1:0] release_draw;

  assign release_valid = {order_front_release_valid, early_front_release_valid};
  assign release_draw  = {order_front_release_draw, early_front_release_draw};

  for (genvar draw = 0; draw < DRAW_STATES; draw++) begin : g_draw_count
    logic [ReleasePorts-1:0] release_hit;
    logic                    count_add;
    logic                    count_cull;

    for (genvar port = 0; port < ReleasePorts; port++) begin : g_port
      assign release_hit[port] = release_valid[port] && (release_draw[port] == DRAW_IDX_W'(draw));
    end

    assign count_add = probe_valid && !side_s1.is_marker && (side_s1.draw_idx == DRAW_IDX_W'(draw));
    assign count_cull = cull_valid_q && (cull_draw_q == DRAW_IDX_W'(draw));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        draw_count_q[draw] <= '0;
      end else if (count_add || count_cull || (release_hit != '0)) begin
        draw_count_q[draw] <= draw_count_q[draw] + (count_add ? DrawCountW'(side_s1.quad_count) : '0)
            - (count_cull ? DrawCountW'(cull_quads) : '0) - DrawCountW'($countones(release_hit));
      end
    end
  end

  // Surfaces referenced by a draw state with quads in flight
  logic [SURFACES-1:0] surface_busy;

  always_comb begin
    surface_busy = '0;
    for (int draw = 0; draw < DRAW_STATES; draw++) begin
      if (draw_count_q[draw] != '0) begin
        surface_busy[front_all_draw_state[draw].surface] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Commits, fast clears and active tables
  // ===========================================================================

  logic                   pipe_empty;
  logic                   all_retired;
  logic [DRAW_STATES-1:0] draw_busy;
  logic                   commit_idle;
  logic [CORRECTED_W-1:0] commit_fixed_count;

  assign pipe_empty  = !valid_s1 && !range_busy;
  assign all_retired = pipe_empty && (draw_count_q == '0) && !cull_valid_q;

  always_comb begin
    for (int draw = 0; draw < DRAW_STATES; draw++) begin
      draw_busy[draw] = (draw_count_q[draw] != '0);
    end
  end

  assign front_ctrl_ecc_corrected = CORRECTED_W'(store_rd_single) + commit_fixed_count;

  wz_front_commit u_commit (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .commit_start_valid          (accept_commit || accept_clear),
      .commit_start_code           (rast_pkt.event_pkt.code),
      .commit_start_arg            (rast_pkt.event_pkt.arg[DRAW_IDX_W-1:0]),
      .commit_pipe_empty           (pipe_empty),
      .commit_all_retired          (all_retired),
      .commit_draw_busy            (draw_busy),
      .commit_surface_busy         (surface_busy),
      .commit_busy_next            (commit_busy_next),
      .commit_idle                 (commit_idle),
      .commit_fixed_count          (commit_fixed_count),
      .ctrl_front_draw_staging     (ctrl_front_draw_staging),
      .ctrl_front_surf_staging     (ctrl_front_surf_staging),
      .front_all_draw_state        (front_all_draw_state),
      .front_all_surface           (front_all_surface),
      .front_cache_surf_inval_valid(front_cache_surf_inval_valid),
      .front_cache_surf_inval_idx  (front_cache_surf_inval_idx),
      .cache_front_surf_inval_done (cache_front_surf_inval_done),
      .front_ttab_surf_inval_valid (front_ttab_surf_inval_valid),
      .front_ttab_surf_inval_idx   (front_ttab_surf_inval_idx),
      .ttab_front_surf_inval_done  (ttab_front_surf_inval_done),
      .front_hiz_surf_inval_valid  (front_hiz_surf_inval_valid),
      .front_hiz_surf_inval_idx    (front_hiz_surf_inval_idx),
      .hiz_front_surf_inval_done   (hiz_front_surf_inval_done),
      .front_cache_clear_valid     (front_cache_clear_valid),
      .cache_front_clear_ready     (cache_front_clear_ready),
      .front_cache_clear           (front_cache_clear),
      .cache_front_clear_done      (cache_front_clear_done),
      .front_hiz_clear_valid       (front_hiz_clear_valid),
      .hiz_front_clear_ready       (hiz_front_clear_ready),
      .front_hiz_clear             (front_hiz_clear),
      .hiz_front_clear_done        (hiz_front_clear_done),
      .front_ttab_clear_valid      (front_ttab_clear_valid),
      .ttab_front_clear_ready      (ttab_front_clear_ready),
      .front_ttab_clear            (front_ttab_clear),
      .ttab_front_clear_done       (ttab_front_clear_done)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================

  assign front_ctrl_idle = pipe_empty && (out_count == '0) && (range_count == '0) &&
      commit_idle && !cull_valid_q && (store_fault_count == '0);

endmodule
