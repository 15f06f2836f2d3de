// =============================================================================
// wz_top.sv : Willemite-HiZ depth and stencil back end
// =============================================================================

module wz_top
  import wz_pkg::*;
#(
    parameter int unsigned MSAA_MAX        = MSAA_MAX_DEFAULT,
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT,
    parameter int unsigned DCACHE_KB       = DCACHE_KB_DEFAULT,
    parameter int unsigned HIZ_ENTRIES     = HIZ_ENTRIES_DEFAULT
) (
    input  logic                             clk,
    input  logic                             rst_n,

    // Rasterizer input
    input  logic                             rast_pkt_valid,
    output logic                             rast_pkt_ready,
    input  wz_raster_pkt_t                   rast_pkt,

    // Shader issue
    output logic                             shd_issue_valid,
    input  logic                             shd_issue_ready,
    output logic [LANES-1:0]                 shd_issue_lane_valid,
    output wz_shader_issue_t [LANES-1:0]     shd_issue_quad,

    // Shader return
    input  logic                             shd_return_valid,
    output logic                             shd_return_ready,
    input  logic [LANES-1:0]                 shd_return_lane_valid,
    input  wz_shader_return_t [LANES-1:0]    shd_return_quad,

    // Color back end
    output logic                             cbe_valid,
    input  logic                             cbe_ready,
    output logic [LANES-1:0]                 cbe_lane_valid,
    output wz_cbe_quad_t [LANES-1:0]         cbe_quad,

    // AXI4 master
    output logic [AXI_ID_W-1:0]              m_axi_awid,
    output logic [ADDR_W-1:0]                m_axi_awaddr,
    output logic [AXI_LEN_W-1:0]             m_axi_awlen,
    output logic [2:0]                       m_axi_awsize,
    output logic [1:0]                       m_axi_awburst,
    output logic                             m_axi_awlock,
    output logic [3:0]                       m_axi_awcache,
    output logic [2:0]                       m_axi_awprot,
    output logic [3:0]                       m_axi_awqos,
    output logic                             m_axi_awvalid,
    input  logic                             m_axi_awready,
    output logic [AXI_DATA_W-1:0]            m_axi_wdata,
    output logic [AXI_STRB_W-1:0]            m_axi_wstrb,
    output logic                             m_axi_wlast,
    output logic                             m_axi_wvalid,
    input  logic                             m_axi_wready,
    input  logic [AXI_ID_W-1:0]              m_axi_bid,
    input  logic [1:0]                       m_axi_bresp,
    input  logic                             m_axi_bvalid,
    output logic                             m_axi_bready,
    output logic [AXI_ID_W-1:0]              m_axi_arid,
    output logic [ADDR_W-1:0]                m_axi_araddr,
    output logic [AXI_LEN_W-1:0]             m_axi_arlen,
    output logic [2:0]                       m_axi_arsize,
    output logic [1:0]                       m_axi_arburst,
    output logic                             m_axi_arlock,
    output logic [3:0]                       m_axi_arcache,
    output logic [2:0]                       m_axi_arprot,
    output logic [3:0]                       m_axi_arqos,
    output logic                             m_axi_arvalid,
    input  logic                             m_axi_arready,
    input  logic [AXI_ID_W-1:0]              m_axi_rid,
    input  logic [AXI_DATA_W-1:0]            m_axi_rdata,
    input  logic [1:0]                       m_axi_rresp,
    input  logic                             m_axi_rlast,
    input  logic                             m_axi_rvalid,
    output logic                             m_axi_rready,

    // APB4 slave
    input  logic                             apb_psel,
    input  logic                             apb_penable,
    input  logic                             apb_pwrite,
    input  logic [APB_ADDR_W-1:0]            apb_paddr,
    input  logic [APB_DATA_W-1:0]            apb_pwdata,
    input  logic [APB_DATA_W/8-1:0]          apb_pstrb,
    input  logic [2:0]                       apb_pprot,
    output logic [APB_DATA_W-1:0]            apb_prdata,
    output logic                             apb_pready,
    output logic                             apb_pslverr,

    // Interrupt
    output logic                             irq
);

  // ===========================================================================
  // Build checks
  // ===========================================================================

  if (!build_params_legal(MSAA_MAX, QUADS_IN_FLIGHT, DCACHE_KB, HIZ_ENTRIES)) begin : g_bad_build
    $error("wz_top: build parameters outside the specified range");
  end

  if (dc_units(DCACHE_KB) > (1 << CACHE_ENTRY_W)) begin : g_bad_entries
    $error("wz_top: cache entry index too narrow");
  end

  if (order_ring_entries(QUADS_IN_FLIGHT) > (1 << TAG_W)) begin : g_bad_tag
    $error("wz_top: tag field too narrow for the order ring");
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_sync_n;
  logic reset_done;

  wz_sync_reset u_sync_reset (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n),
      .reset_done (reset_done)
  );

  // ===========================================================================
  // Shared tables and control
  // ===========================================================================

  wz_draw_state_t [DRAW_STATES-1:0] ctrl_front_draw_staging;
  wz_surface_t [SURFACES-1:0]       ctrl_front_surf_staging;
  wz_draw_state_t [DRAW_STATES-1:0] front_all_draw_state;
  wz_surface_t [SURFACES-1:0]       front_all_surface;
  logic [31:0]                      ctrl_all_watchdog_bound;
  logic                             ctrl_front_hold;

  logic                             ctrl_cache_flush_req;
  logic                             cache_ctrl_flush_done;
  logic                             ctrl_ttab_flush_req;
  logic                             ttab_ctrl_flush_done;

  logic                             front_ctrl_idle;
  logic                             front_hiz_ctrl_idle;
  logic                             cache_ctrl_idle;
  logic                             split_ctrl_idle;
  logic                             early_ctrl_idle;
  logic                             late_ctrl_idle;
  logic                             order_ctrl_idle;
  logic                             ttab_ctrl_idle;
  logic                             mem_ctrl_idle;

  logic                             order_ctrl_marker_valid;
  wz_event_e                        order_ctrl_marker_code;
  logic                             order_ctrl_marker_flag;
  logic [31:0]                      order_ctrl_marker_arg;
  logic                             order_ctrl_passed_valid;
  logic [6:0]                       order_ctrl_passed_samples;

  // Fault sources: 0 depth cache, 1 memory interface, 2 tile table, 3 ordering tracker, 4 HiZ,
  // 5 tile front
  localparam int unsigned FAULT_SOURCES = 6;
  logic [FAULT_SOURCES-1:0]         src_ctrl_fault_valid;
  logic [FAULT_SOURCES-1:0]         ctrl_src_fault_ready;
  wz_fault_rec_t [FAULT_SOURCES-1:0] src_ctrl_fault;

  // Counter increments, one byte per counter per cycle from the units, widened for control
  localparam int unsigned UNIT_INC_W = 8;
  logic [COUNTERS-1:0][UNIT_INC_W-1:0] unit_ctrl_count_inc;
  logic [COUNTERS-1:0][COUNT_INC_W-1:0] ctrl_count_inc;
  logic [TILE_SAMPLE_CNT_W-1:0]     hiz_ctrl_culled_samples;
  logic                             split_ctrl_culled_tile;
  logic [TILE_SAMPLE_CNT_W-1:0]     split_ctrl_culled_samples;
  logic [1:0]                       order_ctrl_fault_lost;

  // Flush and abort
  logic                             ctrl_hiz_flush_req;
  logic                             hiz_ctrl_flush_done;
  logic                             ctrl_cache_flush_inval;
  logic                             ctrl_all_abort_discard;
  logic                             ctrl_hiz_abort_mark;
  logic [SURFACES-1:0]              ttab_hiz_unreliable_mark;
  logic [CORRECTED_W-1:0]           cache_ctrl_ecc_corrected;
  logic [1:0]                       cache_ctrl_copy_corrected;
  logic                             mem_ctrl_ecc_corrected;
  logic                             order_ctrl_ecc_corrected;
  logic [1:0][CORRECTED_W-1:0]      mem_ctrl_req_corrected;
  logic                             ttab_ctrl_ecc_corrected;
  logic                             cache_ctrl_tile_filled;
  logic                             cache_ctrl_tile_written;
  logic                             cache_ctrl_dirty_parity;

  // ===========================================================================
  // Descriptor path
  // ===========================================================================

  logic                             front_hiz_desc_valid;
  logic                             hiz_front_desc_ready;
  wz_desc_t                         front_hiz_desc;
  logic                             front_hiz_range_valid;
  wz_desc_range_t                   front_hiz_range;
  logic                             hiz_front_range_pop;
  logic                             hiz_cache_desc_valid;
  logic                             cache_hiz_desc_ready;
  wz_desc_t                         hiz_cache_desc;
  logic                             hiz_cache_desc_direct;
  logic                             hiz_cache_peek_valid;
  wz_tile_ref_t                     hiz_cache_peek;
  logic [HIZ_SEQ_W-1:0]             hiz_cache_writer_count;

  logic                             hiz_front_cull_valid;
  logic [STORE_IDX_W-1:0]           hiz_front_cull_store_idx;
  logic [DRAW_IDX_W-1:0]            hiz_front_cull_draw;

  logic                             split_front_store_rd_valid;
  logic [STORE_IDX_W-1:0]           split_front_store_rd_idx;
  wz_store_entry_t                  front_split_store_rd_data;
  logic                             front_split_store_rd_poisoned;
  logic                             front_split_store_fwd_valid;
  wz_store_entry_t                  front_split_store_fwd_data;
  logic                             split_cache_poison_valid;
  logic                             cache_fault_valid;
  logic                             cache_fault_ready;
  wz_fault_rec_t                    cache_fault;
  logic                             cache_unit_idle;
  logic [CACHE_ENTRY_W-1:0]         split_cache_poison_entry;
  logic [CORRECTED_W-1:0]           front_ctrl_ecc_corrected;

  logic [LANES-1:0]                 early_front_release_valid;
  logic [LANES-1:0][DRAW_IDX_W-1:0] early_front_release_draw;
  logic [LANES-1:0]                 order_front_release_valid;
  logic [LANES-1:0][DRAW_IDX_W-1:0] order_front_release_draw;

  logic                             front_cache_surf_inval_valid;
  logic [SURF_IDX_W-1:0]            front_cache_surf_inval_idx;
  logic                             cache_front_surf_inval_done;
  logic                             front_ttab_surf_inval_valid;
  logic [SURF_IDX_W-1:0]            front_ttab_surf_inval_idx;
  logic                             ttab_front_surf_inval_done;
  logic                             front_hiz_surf_inval_valid;
  logic [SURF_IDX_W-1:0]            front_hiz_surf_inval_idx;
  logic                             hiz_front_surf_inval_done;

  logic                             front_cache_clear_valid;
  logic                             cache_front_clear_ready;
  wz_clear_cmd_t                    front_cache_clear;
  logic                             cache_front_clear_done;
  logic                             front_hiz_clear_valid;
  logic                             hiz_front_clear_ready;
  wz_clear_cmd_t                    front_hiz_clear;
  logic                             hiz_front_clear_done;
  logic                             front_ttab_clear_valid;
  logic                             ttab_front_clear_ready;
  wz_clear_cmd_t                    front_ttab_clear;
  logic                             ttab_front_clear_done;

  logic                             hiz_ttab_lookup_valid;
  logic                             ttab_hiz_lookup_ready;
  wz_hiz_ttab_lookup_t              hiz_ttab_lookup;
  logic                             ttab_hiz_state_valid;
  wz_hiz_ttab_state_t               ttab_hiz_state;
  logic                             hiz_ttab_update_valid;
  logic                             ttab_hiz_update_ready;
  wz_ttab_update_t                  hiz_ttab_update;

  logic                             cache_hiz_report_valid;
  logic                             hiz_cache_report_ready;
  wz_hiz_report_t                   cache_hiz_report;
  logic                             cache_hiz_poison_valid;
  logic                             hiz_cache_poison_ready;
  wz_hiz_poison_t                   cache_hiz_poison;

  // ===========================================================================
  // Order ring allocation and data stage
  // ===========================================================================

  logic                             cache_order_alloc_valid;
  logic                             order_cache_alloc_ready;
  wz_desc_t                         cache_order_alloc_desc;
  logic [TAG_W-1:0]                 order_cache_alloc_tag;
  logic [TAG_W-1:0]                 order_all_ring_head;

  logic [LANES-1:0]                 cache_split_head_valid;
  wz_grant_t [LANES-1:0]            cache_split_head;
  logic [LANES-1:0]                 split_cache_head_pop;
  logic                             split_cache_miss_done_valid;
  logic [CACHE_ENTRY_W-1:0]         split_cache_miss_done_entry;
  logic                             split_cache_hit_done_valid;
  logic [CACHE_ENTRY_W-1:0]         split_cache_hit_done_entry;

  logic [LANES-1:0]                 split_order_hz_valid;
  wz_hazard_req_t [LANES-1:0]       split_order_hz_req;
  logic [LANES-1:0]                 order_split_hz_grant;
  logic [LANES-1:0][SLOT_W-1:0]     order_split_slot;

  // ---------------------------------------------------------------------------
  // Pixel path wires between split, early test and interpolator
  // ---------------------------------------------------------------------------

  logic                             split_early_valid;
  logic                             early_split_ready;
  logic [LANES-1:0]                 split_early_lane_valid;
  wz_quad_t [LANES-1:0]             split_early_quad;

  logic                             early_interp_valid;
  logic [LANES-1:0]                 early_interp_lane_valid;
  wz_quad_t [LANES-1:0]             early_interp_quad;
  logic                             interp_early_valid;
  logic [LANES-1:0]                 interp_early_lane_valid;
  logic [LANES-1:0][QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] interp_early_depth;

  // ---------------------------------------------------------------------------
  // Early and late results
  // ---------------------------------------------------------------------------

  logic [LANES-1:0]                 early_order_result_valid;
  logic                             order_early_result_ready;
  wz_early_result_t [LANES-1:0]     early_order_result;

  logic [LANES-1:0]                 order_late_req_valid;
  logic                             late_order_req_ready;
  wz_late_req_t [LANES-1:0]         order_late_req;
  logic [LANES-1:0]                 late_order_result_valid;
  wz_late_result_t [LANES-1:0]      late_order_result;
  logic [LANES-1:0]                 late_order_hz_dec_valid;
  wz_hazard_req_t [LANES-1:0]       late_order_hz_dec;

  // ===========================================================================
  // Depth cache line access
  // ===========================================================================

  logic [LANES-1:0]                 early_cache_rd_valid;
  wz_line_rd_req_t [LANES-1:0]      early_cache_rd_req;
  logic [LANES-1:0]                 cache_early_rd_ready;
  logic [LANES-1:0]                 cache_early_rd_rsp_valid;
  wz_line_rd_rsp_t [LANES-1:0]      cache_early_rd_rsp;
  logic [LANES-1:0]                 early_cache_wr_valid;
  wz_line_wr_req_t [LANES-1:0]      early_cache_wr_req;
  logic [LANES-1:0]                 cache_early_wr_ready;
  logic [LANES-1:0]                 cache_early_yield_valid;
  wz_line_addr_t [LANES-1:0]        cache_early_yield_addr;

  logic [LANES-1:0]                 late_cache_rd_valid;
  wz_line_rd_req_t [LANES-1:0]      late_cache_rd_req;
  logic [LANES-1:0]                 cache_late_rd_ready;
  logic [LANES-1:0]                 cache_late_rd_rsp_valid;
  wz_line_rd_rsp_t [LANES-1:0]      cache_late_rd_rsp;
  logic [LANES-1:0]                 late_cache_wr_valid;
  wz_line_wr_req_t [LANES-1:0]      late_cache_wr_req;
  logic [LANES-1:0]                 cache_late_wr_ready;

  logic [LANES-1:0]                 early_cache_unpin_valid;
  logic [LANES-1:0][CACHE_ENTRY_W-1:0] early_cache_unpin_entry;
  logic [LANES-1:0]                 late_cache_unpin_valid;
  logic [LANES-1:0][CACHE_ENTRY_W-1:0] late_cache_unpin_entry;

  // ===========================================================================
  // Tile table and memory requests
  // ===========================================================================

  logic                             cache_ttab_lookup_valid;
  logic                             ttab_cache_lookup_ready;
  wz_ttab_lookup_t                  cache_ttab_lookup;
  logic                             ttab_cache_state_valid;
  wz_ttab_state_t                   ttab_cache_state;
  logic                             cache_ttab_update_valid;
  logic                             ttab_cache_update_ready;
  wz_ttab_update_t                  cache_ttab_update;

  logic                             cache_mem_rd_valid;
  logic                             mem_cache_rd_ready;
  wz_mem_req_t                      cache_mem_rd_req;
  logic                             mem_cache_rdata_valid;
  wz_mem_rdata_t                    mem_cache_rdata;
  logic                             cache_mem_wr_valid;
  logic                             mem_cache_wr_ready;
  wz_mem_req_t                      cache_mem_wr_req;
  logic                             cache_mem_wdata_valid;
  logic                             mem_cache_wdata_ready;
  wz_mem_wdata_t                    cache_mem_wdata;
  logic                             mem_cache_wresp_valid;
  wz_mem_wresp_t                    mem_cache_wresp;

  logic                             ttab_mem_rd_valid;
  logic                             mem_ttab_rd_ready;
  wz_mem_req_t                      ttab_mem_rd_req;
  logic                             mem_ttab_rdata_valid;
  wz_mem_rdata_t                    mem_ttab_rdata;
  logic                             ttab_mem_wr_valid;
  logic                             mem_ttab_wr_ready;
  wz_mem_req_t                      ttab_mem_wr_req;
  logic                             ttab_mem_wdata_valid;
  logic                             mem_ttab_wdata_ready;
  wz_mem_wdata_t                    ttab_mem_wdata;
  logic                             mem_ttab_wresp_valid;
  wz_mem_wresp_t                    mem_ttab_wresp;

  // HiZ memory client
  logic                             hiz_mem_rd_valid;
  logic                             mem_hiz_rd_ready;
  wz_mem_req_t                      hiz_mem_rd_req;
  logic                             mem_hiz_rdata_valid;
  wz_mem_rdata_t                    mem_hiz_rdata;
  logic                             hiz_mem_wr_valid;
  logic                             mem_hiz_wr_ready;
  wz_mem_req_t                      hiz_mem_wr_req;
  logic                             hiz_mem_wdata_valid;
  logic                             mem_hiz_wdata_ready;
  wz_mem_wdata_t                    hiz_mem_wdata;
  logic                             mem_hiz_wresp_valid;
  wz_mem_wresp_t                    mem_hiz_wresp;

  // ===========================================================================
  // Control and registers
  // ===========================================================================

  wz_control #(
      .MSAA_MAX       (MSAA_MAX),
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT),
      .DCACHE_KB      (DCACHE_KB),
      .HIZ_ENTRIES    (HIZ_ENTRIES),
      .FAULT_SOURCES  (FAULT_SOURCES)
  ) u_control (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .reset_ctrl_out_of_reset  (reset_done),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .irq                      (irq),
      .ctrl_front_draw_staging  (ctrl_front_draw_staging),
      .ctrl_front_surf_staging  (ctrl_front_surf_staging),
      .ctrl_all_watchdog_bound  (ctrl_all_watchdog_bound),
      .ctrl_front_hold          (ctrl_front_hold),
      .ctrl_cache_flush_req     (ctrl_cache_flush_req),
      .cache_ctrl_flush_done    (cache_ctrl_flush_done),
      .ctrl_ttab_flush_req      (ctrl_ttab_flush_req),
      .ttab_ctrl_flush_done     (ttab_ctrl_flush_done),
      .ctrl_hiz_flush_req       (ctrl_hiz_flush_req),
      .hiz_ctrl_flush_done      (hiz_ctrl_flush_done),
      .ctrl_cache_flush_inval   (ctrl_cache_flush_inval),
      .ctrl_all_abort_discard   (ctrl_all_abort_discard),
      .ctrl_hiz_abort_mark      (ctrl_hiz_abort_mark),
      .front_ctrl_idle          (front_hiz_ctrl_idle),
      .cache_ctrl_idle          (cache_ctrl_idle),
      .split_ctrl_idle          (split_ctrl_idle),
      .early_ctrl_idle          (early_ctrl_idle),
      .late_ctrl_idle           (late_ctrl_idle),
      .order_ctrl_idle          (order_ctrl_idle),
      .ttab_ctrl_idle           (ttab_ctrl_idle),
      .mem_ctrl_idle            (mem_ctrl_idle),
      .order_ctrl_marker_valid  (order_ctrl_marker_valid),
      .order_ctrl_marker_code   (order_ctrl_marker_code),
      .order_ctrl_marker_flag   (order_ctrl_marker_flag),
      .order_ctrl_marker_arg    (order_ctrl_marker_arg),
      .order_ctrl_passed_valid  (order_ctrl_passed_valid),
      .order_ctrl_passed_samples(order_ctrl_passed_samples),
      .src_ctrl_fault_valid     (src_ctrl_fault_valid),
      .ctrl_src_fault_ready     (ctrl_src_fault_ready),
      .src_ctrl_fault           (src_ctrl_fault),
      .order_ctrl_fault_lost    (order_ctrl_fault_lost),
      .unit_ctrl_count_inc      (ctrl_count_inc)
  );

  // HiZ and the data stage can each cull a tile of 512 samples in one cycle, so the culled
  // samples bypass the byte-wide increments
  if (COUNT_INC_W <= TILE_SAMPLE_CNT_W) begin : g_bad_count_inc
    $error("wz_top: COUNT_INC_W cannot hold two culled tiles");
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count_inc
    if (counter == CNT_CULLED_SAMPLES) begin : g_wide
      assign ctrl_count_inc[counter] = COUNT_INC_W'(hiz_ctrl_culled_samples) + COUNT_INC_W'(split_ctrl_culled_samples);
    end else begin : g_byte
      assign ctrl_count_inc[counter] = COUNT_INC_W'(unit_ctrl_count_inc[counter]);
    end
  end

  // ===========================================================================
  // Tile front
  // ===========================================================================

  wz_tile_front #(
      .MSAA_MAX       (MSAA_MAX),
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_tile_front (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .reset_done                  (reset_done),
      .rast_pkt_valid              (rast_pkt_valid),
      .rast_pkt_ready              (rast_pkt_ready),
      .rast_pkt                    (rast_pkt),
      .ctrl_front_draw_staging     (ctrl_front_draw_staging),
      .ctrl_front_surf_staging     (ctrl_front_surf_staging),
      .ctrl_front_hold             (ctrl_front_hold),
      .front_all_draw_state        (front_all_draw_state),
      .front_all_surface           (front_all_surface),
      .front_hiz_desc_valid        (front_hiz_desc_valid),
      .hiz_front_desc_ready        (hiz_front_desc_ready),
      .front_hiz_desc              (front_hiz_desc),
      .front_hiz_range_valid       (front_hiz_range_valid),
      .front_hiz_range             (front_hiz_range),
      .hiz_front_range_pop         (hiz_front_range_pop),
      .hiz_front_cull_valid        (hiz_front_cull_valid),
      .hiz_front_cull_store_idx    (hiz_front_cull_store_idx),
      .hiz_front_cull_draw         (hiz_front_cull_draw),
      .split_front_store_rd_valid  (split_front_store_rd_valid),
      .split_front_store_rd_idx    (split_front_store_rd_idx),
      .front_split_store_rd_data   (front_split_store_rd_data),
      .front_split_store_fwd_valid (front_split_store_fwd_valid),
      .front_split_store_fwd_data  (front_split_store_fwd_data),
      .front_split_store_rd_poisoned(front_split_store_rd_poisoned),
      .early_front_release_valid   (early_front_release_valid),
      .early_front_release_draw    (early_front_release_draw),
      .order_front_release_valid   (order_front_release_valid),
      .order_front_release_draw    (order_front_release_draw),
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
      .ttab_front_clear_done       (ttab_front_clear_done),
      .front_ctrl_fault_valid      (src_ctrl_fault_valid[5]),
      .ctrl_front_fault_ready      (ctrl_src_fault_ready[5]),
      .front_ctrl_fault            (src_ctrl_fault[5]),
      .front_ctrl_ecc_corrected    (front_ctrl_ecc_corrected),
      .front_ctrl_idle             (front_ctrl_idle)
  );

  // ===========================================================================
  // HiZ unit
  // ===========================================================================

  logic                             ttab_hiz_poison_valid;
  logic                             hiz_ttab_poison_ready;
  logic                             hiz_ctrl_culled_tile;
  logic                             hiz_ctrl_accepted_tile;
  logic                             hiz_ctrl_ecc_corrected;
  logic                             hiz_ctrl_idle;
  wz_hiz_poison_t                   ttab_hiz_poison;

  wz_hiz #(
      .HIZ_ENTRIES(HIZ_ENTRIES)
  ) u_hiz (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .front_all_draw_state      (front_all_draw_state),
      .front_all_surface         (front_all_surface),
      .front_hiz_desc_valid      (front_hiz_desc_valid),
      .hiz_front_desc_ready      (hiz_front_desc_ready),
      .front_hiz_desc            (front_hiz_desc),
      .front_hiz_range_valid     (front_hiz_range_valid),
      .front_hiz_range           (front_hiz_range),
      .hiz_front_range_pop       (hiz_front_range_pop),
      .hiz_cache_desc_valid      (hiz_cache_desc_valid),
      .cache_hiz_desc_ready      (cache_hiz_desc_ready),
      .hiz_cache_desc            (hiz_cache_desc),
      .hiz_cache_desc_direct     (hiz_cache_desc_direct),
      .hiz_cache_peek_valid      (hiz_cache_peek_valid),
      .hiz_cache_peek            (hiz_cache_peek),
      .hiz_cache_writer_count    (hiz_cache_writer_count),
      .hiz_front_cull_valid      (hiz_front_cull_valid),
      .hiz_front_cull_store_idx  (hiz_front_cull_store_idx),
      .hiz_front_cull_draw       (hiz_front_cull_draw),
      .front_hiz_surf_inval_valid(front_hiz_surf_inval_valid),
      .front_hiz_surf_inval_idx  (front_hiz_surf_inval_idx),
      .hiz_front_surf_inval_done (hiz_front_surf_inval_done),
      .front_hiz_clear_valid     (front_hiz_clear_valid),
      .hiz_front_clear_ready     (hiz_front_clear_ready),
      .front_hiz_clear           (front_hiz_clear),
      .hiz_front_clear_done      (hiz_front_clear_done),
      .hiz_ttab_lookup_valid     (hiz_ttab_lookup_valid),
      .ttab_hiz_lookup_ready     (ttab_hiz_lookup_ready),
      .hiz_ttab_lookup           (hiz_ttab_lookup),
      .ttab_hiz_state_valid      (ttab_hiz_state_valid),
      .ttab_hiz_state            (ttab_hiz_state),
      .hiz_ttab_update_valid     (hiz_ttab_update_valid),
      .ttab_hiz_update_ready     (ttab_hiz_update_ready),
      .hiz_ttab_update           (hiz_ttab_update),
      .cache_hiz_report_valid    (cache_hiz_report_valid),
      .hiz_cache_report_ready    (hiz_cache_report_ready),
      .cache_hiz_report          (cache_hiz_report),
      .cache_hiz_poison_valid    (cache_hiz_poison_valid),
      .hiz_cache_poison_ready    (hiz_cache_poison_ready),
      .cache_hiz_poison          (cache_hiz_poison),
      .ttab_hiz_poison_valid     (ttab_hiz_poison_valid),
      .hiz_ttab_poison_ready     (hiz_ttab_poison_ready),
      .ttab_hiz_poison           (ttab_hiz_poison),
      .ctrl_all_abort_discard    (ctrl_all_abort_discard),
      .ctrl_hiz_abort_mark       (ctrl_hiz_abort_mark),
      .ttab_hiz_unreliable_mark  (ttab_hiz_unreliable_mark),
      .ctrl_hiz_flush_req        (ctrl_hiz_flush_req),
      .hiz_ctrl_flush_done       (hiz_ctrl_flush_done),
      .hiz_ctrl_fault_valid      (src_ctrl_fault_valid[4]),
      .ctrl_hiz_fault_ready      (ctrl_src_fault_ready[4]),
      .hiz_ctrl_fault            (src_ctrl_fault[4]),
      .hiz_ctrl_culled_tile      (hiz_ctrl_culled_tile),
      .hiz_ctrl_culled_samples   (hiz_ctrl_culled_samples),
      .hiz_ctrl_accepted_tile    (hiz_ctrl_accepted_tile),
      .hiz_ctrl_ecc_corrected    (hiz_ctrl_ecc_corrected),
      .hiz_ctrl_idle             (hiz_ctrl_idle),
      .hiz_mem_rd_valid          (hiz_mem_rd_valid),
      .mem_hiz_rd_ready          (mem_hiz_rd_ready),
      .hiz_mem_rd_req            (hiz_mem_rd_req),
      .mem_hiz_rdata_valid       (mem_hiz_rdata_valid),
      .mem_hiz_rdata             (mem_hiz_rdata),
      .hiz_mem_wr_valid          (hiz_mem_wr_valid),
      .mem_hiz_wr_ready          (mem_hiz_wr_ready),
      .hiz_mem_wr_req            (hiz_mem_wr_req),
      .hiz_mem_wdata_valid       (hiz_mem_wdata_valid),
      .mem_hiz_wdata_ready       (mem_hiz_wdata_ready),
      .hiz_mem_wdata             (hiz_mem_wdata),
      .mem_hiz_wresp_valid       (mem_hiz_wresp_valid),
      .mem_hiz_wresp             (mem_hiz_wresp)
  );

  // HiZ idle is reported to control together with the tile front's
  assign front_hiz_ctrl_idle = front_ctrl_idle && hiz_ctrl_idle;

  // The split does not yet mark the quads of an entry read with an uncorrectable error
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Depth cache
  // ===========================================================================

  wz_depth_cache #(
      .MSAA_MAX       (MSAA_MAX),
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT),
      .DCACHE_KB      (DCACHE_KB)
  ) u_depth_cache (
      .clk                         (clk),
      .rst_n                       (rst_sync_n),
      .front_cache_desc_valid      (hiz_cache_desc_valid),
      .cache_front_desc_ready      (cache_hiz_desc_ready),
      .front_cache_desc            (hiz_cache_desc),
      .front_cache_desc_direct     (hiz_cache_desc_direct),
      .front_cache_peek_valid      (hiz_cache_peek_valid),
      .front_cache_peek            (hiz_cache_peek),
      .hiz_cache_writer_count      (hiz_cache_writer_count),
      .front_all_surface           (front_all_surface),
      .cache_order_alloc_valid     (cache_order_alloc_valid),
      .order_cache_alloc_ready     (order_cache_alloc_ready),
      .cache_order_alloc_desc      (cache_order_alloc_desc),
      .order_cache_alloc_tag       (order_cache_alloc_tag),
      .cache_split_head_valid      (cache_split_head_valid),
      .cache_split_head            (cache_split_head),
      .split_cache_head_pop        (split_cache_head_pop),
      .split_cache_miss_done_valid (split_cache_miss_done_valid),
      .split_cache_miss_done_entry (split_cache_miss_done_entry),
      .split_cache_hit_done_valid  (split_cache_hit_done_valid),
      .split_cache_hit_done_entry  (split_cache_hit_done_entry),
      .early_cache_rd_valid        (early_cache_rd_valid),
      .early_cache_rd_req          (early_cache_rd_req),
      .cache_early_rd_ready        (cache_early_rd_ready),
      .cache_early_rd_rsp_valid    (cache_early_rd_rsp_valid),
      .cache_early_rd_rsp          (cache_early_rd_rsp),
      .early_cache_wr_valid        (early_cache_wr_valid),
      .early_cache_wr_req          (early_cache_wr_req),
      .cache_early_wr_ready        (cache_early_wr_ready),
      .cache_early_yield_valid     (cache_early_yield_valid),
      .cache_early_yield_addr      (cache_early_yield_addr),
      .late_cache_rd_valid         (late_cache_rd_valid),
      .late_cache_rd_req           (late_cache_rd_req),
      .cache_late_rd_ready         (cache_late_rd_ready),
      .cache_late_rd_rsp_valid     (cache_late_rd_rsp_valid),
      .cache_late_rd_rsp           (cache_late_rd_rsp),
      .late_cache_wr_valid         (late_cache_wr_valid),
      .late_cache_wr_req           (late_cache_wr_req),
      .cache_late_wr_ready         (cache_late_wr_ready),
      .early_cache_unpin_valid     (early_cache_unpin_valid),
      .early_cache_unpin_entry     (early_cache_unpin_entry),
      .late_cache_unpin_valid      (late_cache_unpin_valid),
      .late_cache_unpin_entry      (late_cache_unpin_entry),
      .cache_ttab_lookup_valid     (cache_ttab_lookup_valid),
      .ttab_cache_lookup_ready     (ttab_cache_lookup_ready),
      .cache_ttab_lookup           (cache_ttab_lookup),
      .ttab_cache_state_valid      (ttab_cache_state_valid),
      .ttab_cache_state            (ttab_cache_state),
      .cache_ttab_update_valid     (cache_ttab_update_valid),
      .ttab_cache_update_ready     (ttab_cache_update_ready),
      .cache_ttab_update           (cache_ttab_update),
      .cache_mem_rd_valid          (cache_mem_rd_valid),
      .mem_cache_rd_ready          (mem_cache_rd_ready),
      .cache_mem_rd_req            (cache_mem_rd_req),
      .mem_cache_rdata_valid       (mem_cache_rdata_valid),
      .mem_cache_rdata             (mem_cache_rdata),
      .cache_mem_wr_valid          (cache_mem_wr_valid),
      .mem_cache_wr_ready          (mem_cache_wr_ready),
      .cache_mem_wr_req            (cache_mem_wr_req),
      .cache_mem_wdata_valid       (cache_mem_wdata_valid),
      .mem_cache_wdata_ready       (mem_cache_wdata_ready),
      .cache_mem_wdata             (cache_mem_wdata),
      .mem_cache_wresp_valid       (mem_cache_wresp_valid),
      .mem_cache_wresp             (mem_cache_wresp),
      .cache_hiz_report_valid      (cache_hiz_report_valid),
      .hiz_cache_report_ready      (hiz_cache_report_ready),
      .cache_hiz_report            (cache_hiz_report),
      .cache_hiz_poison_valid      (cache_hiz_poison_valid),
      .hiz_cache_poison_ready      (hiz_cache_poison_ready),
      .cache_hiz_poison            (cache_hiz_poison),
      .split_cache_poison_valid    (split_cache_poison_valid),
      .split_cache_poison_entry    (split_cache_poison_entry),
      .ctrl_cache_flush_req        (ctrl_cache_flush_req),
      .ctrl_cache_flush_inval      (ctrl_cache_flush_inval),
      .cache_ctrl_flush_done       (cache_ctrl_flush_done),
      .front_cache_clear_valid     (front_cache_clear_valid),
      .cache_front_clear_ready     (cache_front_clear_ready),
      .front_cache_clear           (front_cache_clear),
      .cache_front_clear_done      (cache_front_clear_done),
      .front_cache_surf_inval_valid(front_cache_surf_inval_valid),
      .front_cache_surf_inval_idx  (front_cache_surf_inval_idx),
      .cache_front_surf_inval_done (cache_front_surf_inval_done),
      .cache_ctrl_fault_valid      (cache_fault_valid),
      .ctrl_cache_fault_ready      (cache_fault_ready),
      .cache_ctrl_fault            (cache_fault),
      .cache_ctrl_ecc_corrected    (cache_ctrl_ecc_corrected),
      .cache_ctrl_copy_corrected   (cache_ctrl_copy_corrected),
      .cache_ctrl_tile_filled      (cache_ctrl_tile_filled),
      .cache_ctrl_tile_written     (cache_ctrl_tile_written),
      .cache_ctrl_dirty_parity     (cache_ctrl_dirty_parity),
      .cache_ctrl_idle             (cache_unit_idle)
  );

  // ===========================================================================
  // Depth-cache fault address
  // ===========================================================================

  // Depth-cache records name a tile, and the tile's byte address is filled in here by the
  // memory interface's address pipeline. Queue and packet-store records keep address 0.
  wz_mem_req_t                      cache_fault_req;
  wz_fault_rec_t                    cache_fault_out;
  logic          [ADDR_W-1:0]       cache_fault_addr;
  logic                             cache_fault_addr_busy;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile address is taken
  wz_mem_req_t                      cache_fault_req_out;
  logic                             cache_fault_half;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cache_fault_req         = '0;
    cache_fault_req.obj     = OBJ_DEPTH;
    cache_fault_req.surface = cache_fault.surface;
    cache_fault_req.tile_x  = cache_fault.tile_x;
    cache_fault_req.tile_y  = cache_fault.tile_y;
  end

  wz_mem_addr #(
      .TAG_BITS($bits(wz_fault_rec_t))
  ) u_cache_fault_addr (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .front_all_surface(front_all_surface),
      .addr_in_valid    (cache_fault_valid),
      .addr_in_ready    (cache_fault_ready),
      .addr_in_req      (cache_fault_req),
      .addr_in_tag      (cache_fault),
      .addr_out_valid   (src_ctrl_fault_valid[0]),
      .addr_out_ready   (ctrl_src_fault_ready[0]),
      .addr_out_req     (cache_fault_req_out),
      .addr_out_tag     (cache_fault_out),
      .addr_out_addr    (cache_fault_addr),
      .addr_out_half    (cache_fault_half),
      .addr_busy        (cache_fault_addr_busy)
  );

  always_comb begin
    src_ctrl_fault[0] = cache_fault_out;
    if (cache_fault_out.cause != FAULT_ECC_STORE) begin
      src_ctrl_fault[0].addr = cache_fault_addr;
    end
  end

  assign cache_ctrl_idle = cache_unit_idle && !cache_fault_addr_busy;

  // ===========================================================================
  // Data stage split
  // ===========================================================================

  wz_quad_split #(
      .MSAA_MAX       (MSAA_MAX),
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_quad_split (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .cache_split_head_valid    (cache_split_head_valid),
      .cache_split_head          (cache_split_head),
      .split_cache_head_pop      (split_cache_head_pop),
      .split_cache_miss_done_valid(split_cache_miss_done_valid),
      .split_cache_miss_done_entry(split_cache_miss_done_entry),
      .split_cache_hit_done_valid (split_cache_hit_done_valid),
      .split_cache_hit_done_entry (split_cache_hit_done_entry),
      .order_all_ring_head       (order_all_ring_head),
      .split_front_store_rd_valid(split_front_store_rd_valid),
      .split_front_store_rd_idx  (split_front_store_rd_idx),
      .front_split_store_rd_data (front_split_store_rd_data),
      .front_split_store_fwd_valid(front_split_store_fwd_valid),
      .front_split_store_fwd_data(front_split_store_fwd_data),
      .front_split_store_rd_poisoned(front_split_store_rd_poisoned),
      .split_cache_poison_valid  (split_cache_poison_valid),
      .split_cache_poison_entry  (split_cache_poison_entry),
      .split_order_hz_valid      (split_order_hz_valid),
      .split_order_hz_req        (split_order_hz_req),
      .order_split_hz_grant      (order_split_hz_grant),
      .order_split_slot          (order_split_slot),
      .ctrl_all_abort_discard    (ctrl_all_abort_discard),
      .split_early_valid         (split_early_valid),
      .early_split_ready         (early_split_ready),
      .split_early_lane_valid    (split_early_lane_valid),
      .split_early_quad          (split_early_quad),
      .split_ctrl_culled_tile    (split_ctrl_culled_tile),
      .split_ctrl_culled_samples (split_ctrl_culled_samples),
      .split_ctrl_idle           (split_ctrl_idle)
  );

  // ===========================================================================
  // Sample interpolator
  // ===========================================================================

  wz_sample_interp #(
      .MSAA_MAX(MSAA_MAX)
  ) u_sample_interp (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .early_interp_valid     (early_interp_valid),
      .early_interp_lane_valid(early_interp_lane_valid),
      .early_interp_quad      (early_interp_quad),
      .interp_early_valid     (interp_early_valid),
      .interp_early_lane_valid(interp_early_lane_valid),
      .interp_early_depth     (interp_early_depth)
  );

  // ===========================================================================
  // Early test
  // ===========================================================================

  wz_early_test #(
      .MSAA_MAX(MSAA_MAX)
  ) u_early_test (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .front_all_draw_state     (front_all_draw_state),
      .split_early_valid        (split_early_valid),
      .early_split_ready        (early_split_ready),
      .split_early_lane_valid   (split_early_lane_valid),
      .split_early_quad         (split_early_quad),
      .early_interp_valid       (early_interp_valid),
      .early_interp_lane_valid  (early_interp_lane_valid),
      .early_interp_quad        (early_interp_quad),
      .interp_early_valid       (interp_early_valid),
      .interp_early_lane_valid  (interp_early_lane_valid),
      .interp_early_depth       (interp_early_depth),
      .early_cache_rd_valid     (early_cache_rd_valid),
      .early_cache_rd_req       (early_cache_rd_req),
      .cache_early_rd_ready     (cache_early_rd_ready),
      .cache_early_rd_rsp_valid (cache_early_rd_rsp_valid),
      .cache_early_rd_rsp       (cache_early_rd_rsp),
      .early_cache_wr_valid     (early_cache_wr_valid),
      .early_cache_wr_req       (early_cache_wr_req),
      .cache_early_wr_ready     (cache_early_wr_ready),
      .cache_early_yield_valid  (cache_early_yield_valid),
      .cache_early_yield_addr   (cache_early_yield_addr),
      .early_cache_unpin_valid  (early_cache_unpin_valid),
      .early_cache_unpin_entry  (early_cache_unpin_entry),
      .early_order_result_valid (early_order_result_valid),
      .order_early_result_ready (order_early_result_ready),
      .early_order_result       (early_order_result),
      .early_front_release_valid(early_front_release_valid),
      .early_front_release_draw (early_front_release_draw),
      .early_ctrl_killed_samples(unit_ctrl_count_inc[CNT_EARLY_KILLED]),
      .early_ctrl_idle          (early_ctrl_idle)
  );

  // ===========================================================================
  // Ordering tracker
  // ===========================================================================

  wz_order_tracker #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_order_tracker (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .reset_done               (reset_done),
      .cache_order_alloc_valid  (cache_order_alloc_valid),
      .order_cache_alloc_ready  (order_cache_alloc_ready),
      .cache_order_alloc_desc   (cache_order_alloc_desc),
      .order_cache_alloc_tag    (order_cache_alloc_tag),
      .order_all_ring_head      (order_all_ring_head),
      .split_order_hz_valid     (split_order_hz_valid),
      .split_order_hz_req       (split_order_hz_req),
      .order_split_hz_grant     (order_split_hz_grant),
      .order_split_slot         (order_split_slot),
      .early_order_result_valid (early_order_result_valid),
      .order_early_result_ready (order_early_result_ready),
      .early_order_result       (early_order_result),
      .shd_issue_valid          (shd_issue_valid),
      .shd_issue_ready          (shd_issue_ready),
      .shd_issue_lane_valid     (shd_issue_lane_valid),
      .shd_issue_quad           (shd_issue_quad),
      .shd_return_valid         (shd_return_valid),
      .shd_return_ready         (shd_return_ready),
      .shd_return_lane_valid    (shd_return_lane_valid),
      .shd_return_quad          (shd_return_quad),
      .order_late_req_valid     (order_late_req_valid),
      .late_order_req_ready     (late_order_req_ready),
      .order_late_req           (order_late_req),
      .late_order_result_valid  (late_order_result_valid),
      .late_order_result        (late_order_result),
      .late_order_hz_dec_valid  (late_order_hz_dec_valid),
      .late_order_hz_dec        (late_order_hz_dec),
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
      .ctrl_all_watchdog_bound  (ctrl_all_watchdog_bound),
      .ctrl_all_abort_discard   (ctrl_all_abort_discard),
      .order_ctrl_fault_valid   (src_ctrl_fault_valid[3]),
      .ctrl_order_fault_ready   (ctrl_src_fault_ready[3]),
      .order_ctrl_fault         (src_ctrl_fault[3]),
      .order_ctrl_fault_lost    (order_ctrl_fault_lost),
      .order_ctrl_quads_issued  (unit_ctrl_count_inc[CNT_QUADS_ISSUED]),
      .order_ctrl_ecc_corrected (order_ctrl_ecc_corrected),
      .order_ctrl_idle          (order_ctrl_idle)
  );

  // ===========================================================================
  // Late test
  // ===========================================================================

  wz_late_test #(
      .MSAA_MAX(MSAA_MAX)
  ) u_late_test (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .front_all_draw_state   (front_all_draw_state),
      .front_all_surface      (front_all_surface),
      .order_late_req_valid   (order_late_req_valid),
      .late_order_req_ready   (late_order_req_ready),
      .order_late_req         (order_late_req),
      .late_order_result_valid(late_order_result_valid),
      .late_order_result      (late_order_result),
      .late_order_hz_dec_valid(late_order_hz_dec_valid),
      .late_order_hz_dec      (late_order_hz_dec),
      .late_cache_rd_valid    (late_cache_rd_valid),
      .late_cache_rd_req      (late_cache_rd_req),
      .cache_late_rd_ready    (cache_late_rd_ready),
      .cache_late_rd_rsp_valid(cache_late_rd_rsp_valid),
      .cache_late_rd_rsp      (cache_late_rd_rsp),
      .late_cache_wr_valid    (late_cache_wr_valid),
      .late_cache_wr_req      (late_cache_wr_req),
      .cache_late_wr_ready    (cache_late_wr_ready),
      .late_cache_unpin_valid (late_cache_unpin_valid),
      .late_cache_unpin_entry (late_cache_unpin_entry),
      .late_ctrl_clamped      (unit_ctrl_count_inc[CNT_DEPTH_CLAMPED]),
      .late_ctrl_nan          (unit_ctrl_count_inc[CNT_DEPTH_NAN]),
      .late_ctrl_idle         (late_ctrl_idle)
  );

  // ===========================================================================
  // Tile table
  // ===========================================================================

  wz_tile_table #(
      .DCACHE_KB(DCACHE_KB)
  ) u_tile_table (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .front_all_surface          (front_all_surface),
      .cache_ttab_lookup_valid    (cache_ttab_lookup_valid),
      .ttab_cache_lookup_ready    (ttab_cache_lookup_ready),
      .cache_ttab_lookup          (cache_ttab_lookup),
      .ttab_cache_state_valid     (ttab_cache_state_valid),
      .ttab_cache_state           (ttab_cache_state),
      .cache_ttab_update_valid    (cache_ttab_update_valid),
      .ttab_cache_update_ready    (ttab_cache_update_ready),
      .cache_ttab_update          (cache_ttab_update),
      .hiz_ttab_lookup_valid      (hiz_ttab_lookup_valid),
      .ttab_hiz_lookup_ready      (ttab_hiz_lookup_ready),
      .hiz_ttab_lookup            (hiz_ttab_lookup),
      .ttab_hiz_state_valid       (ttab_hiz_state_valid),
      .ttab_hiz_state             (ttab_hiz_state),
      .hiz_ttab_update_valid      (hiz_ttab_update_valid),
      .ttab_hiz_update_ready      (ttab_hiz_update_ready),
      .hiz_ttab_update            (hiz_ttab_update),
      .ttab_mem_rd_valid          (ttab_mem_rd_valid),
      .mem_ttab_rd_ready          (mem_ttab_rd_ready),
      .ttab_mem_rd_req            (ttab_mem_rd_req),
      .mem_ttab_rdata_valid       (mem_ttab_rdata_valid),
      .mem_ttab_rdata             (mem_ttab_rdata),
      .ttab_mem_wr_valid          (ttab_mem_wr_valid),
      .mem_ttab_wr_ready          (mem_ttab_wr_ready),
      .ttab_mem_wr_req            (ttab_mem_wr_req),
      .ttab_mem_wdata_valid       (ttab_mem_wdata_valid),
      .mem_ttab_wdata_ready       (mem_ttab_wdata_ready),
      .ttab_mem_wdata             (ttab_mem_wdata),
      .mem_ttab_wresp_valid       (mem_ttab_wresp_valid),
      .mem_ttab_wresp             (mem_ttab_wresp),
      .ctrl_ttab_flush_req        (ctrl_ttab_flush_req),
      .ttab_ctrl_flush_done       (ttab_ctrl_flush_done),
      .front_ttab_surf_inval_valid(front_ttab_surf_inval_valid),
      .front_ttab_surf_inval_idx  (front_ttab_surf_inval_idx),
      .ttab_front_surf_inval_done (ttab_front_surf_inval_done),
      .front_ttab_clear_valid     (front_ttab_clear_valid),
      .ttab_front_clear_ready     (ttab_front_clear_ready),
      .front_ttab_clear           (front_ttab_clear),
      .ttab_front_clear_done      (ttab_front_clear_done),
      .ttab_hiz_poison_valid      (ttab_hiz_poison_valid),
      .hiz_ttab_poison_ready      (hiz_ttab_poison_ready),
      .ttab_hiz_poison            (ttab_hiz_poison),
      .ttab_ctrl_fault_valid      (src_ctrl_fault_valid[2]),
      .ctrl_ttab_fault_ready      (ctrl_src_fault_ready[2]),
      .ttab_ctrl_fault            (src_ctrl_fault[2]),
      .ttab_ctrl_ecc_corrected    (ttab_ctrl_ecc_corrected),
      .ttab_hiz_unreliable_mark   (ttab_hiz_unreliable_mark),
      .ttab_ctrl_idle             (ttab_ctrl_idle)
  );

  // ===========================================================================
  // Memory interface
  // ===========================================================================

  wz_mem_if u_mem_if (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .reset_done           (reset_done),
      .front_all_surface    (front_all_surface),
      .cache_mem_rd_valid   (cache_mem_rd_valid),
      .mem_cache_rd_ready   (mem_cache_rd_ready),
      .cache_mem_rd_req     (cache_mem_rd_req),
      .mem_cache_rdata_valid(mem_cache_rdata_valid),
      .mem_cache_rdata      (mem_cache_rdata),
      .cache_mem_wr_valid   (cache_mem_wr_valid),
      .mem_cache_wr_ready   (mem_cache_wr_ready),
      .cache_mem_wr_req     (cache_mem_wr_req),
      .cache_mem_wdata_valid(cache_mem_wdata_valid),
      .mem_cache_wdata_ready(mem_cache_wdata_ready),
      .cache_mem_wdata      (cache_mem_wdata),
      .mem_cache_wresp_valid(mem_cache_wresp_valid),
      .mem_cache_wresp      (mem_cache_wresp),
      .ttab_mem_rd_valid    (ttab_mem_rd_valid),
      .mem_ttab_rd_ready    (mem_ttab_rd_ready),
      .ttab_mem_rd_req      (ttab_mem_rd_req),
      .mem_ttab_rdata_valid (mem_ttab_rdata_valid),
      .mem_ttab_rdata       (mem_ttab_rdata),
      .ttab_mem_wr_valid    (ttab_mem_wr_valid),
      .mem_ttab_wr_ready    (mem_ttab_wr_ready),
      .ttab_mem_wr_req      (ttab_mem_wr_req),
      .ttab_mem_wdata_valid (ttab_mem_wdata_valid),
      .mem_ttab_wdata_ready (mem_ttab_wdata_ready),
      .ttab_mem_wdata       (ttab_mem_wdata),
      .mem_ttab_wresp_valid (mem_ttab_wresp_valid),
      .mem_ttab_wresp       (mem_ttab_wresp),
      .hiz_mem_rd_valid     (hiz_mem_rd_valid),
      .mem_hiz_rd_ready     (mem_hiz_rd_ready),
      .hiz_mem_rd_req       (hiz_mem_rd_req),
      .mem_hiz_rdata_valid  (mem_hiz_rdata_valid),
      .mem_hiz_rdata        (mem_hiz_rdata),
      .hiz_mem_wr_valid     (hiz_mem_wr_valid),
      .mem_hiz_wr_ready     (mem_hiz_wr_ready),
      .hiz_mem_wr_req       (hiz_mem_wr_req),
      .hiz_mem_wdata_valid  (hiz_mem_wdata_valid),
      .mem_hiz_wdata_ready  (mem_hiz_wdata_ready),
      .hiz_mem_wdata        (hiz_mem_wdata),
      .mem_hiz_wresp_valid  (mem_hiz_wresp_valid),
      .mem_hiz_wresp        (mem_hiz_wresp),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awqos          (m_axi_awqos),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arlock         (m_axi_arlock),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arqos          (m_axi_arqos),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .mem_ctrl_fault_valid (src_ctrl_fault_valid[1]),
      .ctrl_mem_fault_ready (ctrl_src_fault_ready[1]),
      .mem_ctrl_fault       (src_ctrl_fault[1]),
      .mem_ctrl_bytes_read  (unit_ctrl_count_inc[CNT_BYTES_READ]),
      .mem_ctrl_bytes_written(unit_ctrl_count_inc[CNT_BYTES_WRITTEN]),
      .mem_ctrl_ecc_corrected(mem_ctrl_ecc_corrected),
      .mem_ctrl_req_corrected(mem_ctrl_req_corrected),
      .mem_ctrl_idle        (mem_ctrl_idle)
  );

  // ===========================================================================
  // Counter increments
  // ===========================================================================

  assign unit_ctrl_count_inc[CNT_CULLED_TILES]   = UNIT_INC_W'(hiz_ctrl_culled_tile) +
      UNIT_INC_W'(split_ctrl_culled_tile);
  assign unit_ctrl_count_inc[CNT_CULLED_SAMPLES] = '0;  // driven at full width above
  assign unit_ctrl_count_inc[CNT_ACCEPTED_TILES] = {7'd0, hiz_ctrl_accepted_tile};
  assign unit_ctrl_count_inc[CNT_SAMPLES_PASSED] = order_ctrl_passed_valid ? {1'b0, order_ctrl_passed_samples} : '0;
  assign unit_ctrl_count_inc[CNT_BUSY_CYCLES]    = '0;  // counted inside control from STATUS.IDLE
  assign unit_ctrl_count_inc[CNT_ECC_CORRECTED]  = UNIT_INC_W'(cache_ctrl_ecc_corrected) +
      UNIT_INC_W'(ttab_ctrl_ecc_corrected) + UNIT_INC_W'(hiz_ctrl_ecc_corrected) +
      UNIT_INC_W'(front_ctrl_ecc_corrected) + UNIT_INC_W'(cache_ctrl_copy_corrected[0]) +
      UNIT_INC_W'(cache_ctrl_copy_corrected[1]) + UNIT_INC_W'(mem_ctrl_ecc_corrected) +
      UNIT_INC_W'(order_ctrl_ecc_corrected) + UNIT_INC_W'(mem_ctrl_req_corrected[0]) +
      UNIT_INC_W'(mem_ctrl_req_corrected[1]);
  assign unit_ctrl_count_inc[CNT_TILES_FILLED]   = {7'd0, cache_ctrl_tile_filled};
  assign unit_ctrl_count_inc[CNT_TILES_WRITTEN]  = {7'd0, cache_ctrl_tile_written};
  assign unit_ctrl_count_inc[CNT_DIRTY_PARITY]   = {7'd0, cache_ctrl_dirty_parity};
  assign unit_ctrl_count_inc[15]                 = '0;

endmodule
