// =============================================================================
// wz_depth_cache.sv : Depth cache with tile tags, banks and fills
// =============================================================================

module wz_depth_cache
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned MSAA_MAX        = MSAA_MAX_DEFAULT,
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT,
    parameter int unsigned DCACHE_KB       = DCACHE_KB_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Descriptors and surfaces
    input  logic                       front_cache_desc_valid,
    output logic                       cache_front_desc_ready,
    input  wz_desc_t                   front_cache_desc,
    input  logic                       front_cache_desc_direct,
    input  logic                       front_cache_peek_valid,
    input  wz_tile_ref_t               front_cache_peek,
    input  logic        [HIZ_SEQ_W-1:0] hiz_cache_writer_count,
    input  wz_surface_t [SURFACES-1:0] front_all_surface,

    // Order ring allocation
    output logic                 cache_order_alloc_valid,
    input  logic                 order_cache_alloc_ready,
    output wz_desc_t             cache_order_alloc_desc,
    input  logic     [TAG_W-1:0] order_cache_alloc_tag,

    // Queue heads
    output logic      [LANES-1:0] cache_split_head_valid,
    output wz_grant_t [LANES-1:0] cache_split_head,
    input  logic      [LANES-1:0] split_cache_head_pop,
    input  logic                     split_cache_miss_done_valid,
    input  logic [CACHE_ENTRY_W-1:0] split_cache_miss_done_entry,
    input  logic                     split_cache_hit_done_valid,
    input  logic [CACHE_ENTRY_W-1:0] split_cache_hit_done_entry,

    // Early lanes
    input  logic            [LANES-1:0] early_cache_rd_valid,
    input  wz_line_rd_req_t [LANES-1:0] early_cache_rd_req,
    output logic            [LANES-1:0] cache_early_rd_ready,
    output logic            [LANES-1:0] cache_early_rd_rsp_valid,
    output wz_line_rd_rsp_t [LANES-1:0] cache_early_rd_rsp,
    input  logic            [LANES-1:0] early_cache_wr_valid,
    input  wz_line_wr_req_t [LANES-1:0] early_cache_wr_req,
    output logic            [LANES-1:0] cache_early_wr_ready,
    output logic            [LANES-1:0] cache_early_yield_valid,
    output wz_line_addr_t   [LANES-1:0] cache_early_yield_addr,

    // Late lanes
    input  logic            [LANES-1:0] late_cache_rd_valid,
    input  wz_line_rd_req_t [LANES-1:0] late_cache_rd_req,
    output logic            [LANES-1:0] cache_late_rd_ready,
    output logic            [LANES-1:0] cache_late_rd_rsp_valid,
    output wz_line_rd_rsp_t [LANES-1:0] cache_late_rd_rsp,
    input  logic            [LANES-1:0] late_cache_wr_valid,
    input  wz_line_wr_req_t [LANES-1:0] late_cache_wr_req,
    output logic            [LANES-1:0] cache_late_wr_ready,

    // Pins
    input logic [LANES-1:0]                    early_cache_unpin_valid,
    input logic [LANES-1:0][CACHE_ENTRY_W-1:0] early_cache_unpin_entry,
    input logic [LANES-1:0]                    late_cache_unpin_valid,
    input logic [LANES-1:0][CACHE_ENTRY_W-1:0] late_cache_unpin_entry,

    // Tile table
    output logic            cache_ttab_lookup_valid,
    input  logic            ttab_cache_lookup_ready,
    output wz_ttab_lookup_t cache_ttab_lookup,
    input  logic            ttab_cache_state_valid,
    input  wz_ttab_state_t  ttab_cache_state,
    output logic            cache_ttab_update_valid,
    input  logic            ttab_cache_update_ready,
    output wz_ttab_update_t cache_ttab_update,

    // Memory
    output logic          cache_mem_rd_valid,
    input  logic          mem_cache_rd_ready,
    output wz_mem_req_t   cache_mem_rd_req,
    input  logic          mem_cache_rdata_valid,
    input  wz_mem_rdata_t mem_cache_rdata,
    output logic          cache_mem_wr_valid,
    input  logic          mem_cache_wr_ready,
    output wz_mem_req_t   cache_mem_wr_req,
    output logic          cache_mem_wdata_valid,
    input  logic          mem_cache_wdata_ready,
    output wz_mem_wdata_t cache_mem_wdata,
    input  logic          mem_cache_wresp_valid,
    input  wz_mem_wresp_t mem_cache_wresp,

    // HiZ range reports and poisoning
    output logic           cache_hiz_report_valid,
    input  logic           hiz_cache_report_ready,
    output wz_hiz_report_t cache_hiz_report,
    output logic           cache_hiz_poison_valid,
    input  logic           hiz_cache_poison_ready,
    output wz_hiz_poison_t cache_hiz_poison,
    input  logic                     split_cache_poison_valid,
    input  logic [CACHE_ENTRY_W-1:0] split_cache_poison_entry,

    // Flush, fast clear and surface invalidate
    input  logic                           ctrl_cache_flush_req,
    input  logic                           ctrl_cache_flush_inval,
    output logic                           cache_ctrl_flush_done,
    input  logic                           front_cache_clear_valid,
    output logic                           cache_front_clear_ready,
    input  wz_clear_cmd_t                  front_cache_clear,
    output logic                           cache_front_clear_done,
    input  logic                           front_cache_surf_inval_valid,
    input  logic          [SURF_IDX_W-1:0] front_cache_surf_inval_idx,
    output logic                           cache_front_surf_inval_done,

    // Faults, counters and idle
    output logic                            cache_ctrl_fault_valid,
    input  logic                            ctrl_cache_fault_ready,
    output wz_fault_rec_t                   cache_ctrl_fault,
    output logic          [CORRECTED_W-1:0] cache_ctrl_ecc_corrected,
    output logic          [            1:0] cache_ctrl_copy_corrected,
    output logic                            cache_ctrl_tile_filled,
    output logic                            cache_ctrl_tile_written,
    output logic                            cache_ctrl_dirty_parity,
    output logic                            cache_ctrl_idle
);

  localparam int unsigned Units = dc_units(DCACHE_KB);
  localparam int unsigned UnitW = $clog2(Units);
  localparam int unsigned Slots = max_depth_units(MSAA_MAX) + 1;
  localparam int unsigned MapW = Slots * UnitW + Slots + 1;
  localparam int unsigned MissqDepth = (QUADS_IN_FLIGHT / 4 < 16) ? 16 : QUADS_IN_FLIGHT / 4;
  localparam int unsigned HitqDepth = 32;
  localparam int unsigned WbRecords = 32;

  if (Units > (1 << CACHE_ENTRY_W)) begin : g_entry_error
    $error("wz_depth_cache: %0d entries do not fit the cache entry field", Units);
  end

  if (dc_miss_entries(DCACHE_KB) > (1 << AXI_ID_W) / 2) begin : g_id_error
    $error("wz_depth_cache: miss entries exceed the read id range");
  end

  // ===========================================================================
  // Internal wiring
  // ===========================================================================

  logic tags_queue_hit_push;
  logic tags_queue_miss_push;
  wz_grant_t tags_queue_grant;
  logic queue_tags_hit_room;
  logic queue_tags_miss_room;
  logic queue_tags_miss_pop;
  logic [CACHE_ENTRY_W-1:0] queue_tags_miss_pop_entry;
  logic [Units-1:0] tags_all_resident;
  logic [Units-1:0] tags_all_poisoned;
  logic queue_corrected;
  logic queue_fault_valid;
  logic queue_tags_poison_valid;
  logic [CACHE_ENTRY_W-1:0] queue_tags_poison_entry;
  wz_fault_rec_t queue_fault;

  logic tags_miss_alloc_valid;
  dc_tile_t tags_miss_alloc;
  logic miss_tags_alloc_avail;
  logic miss_tags_fill_done_valid;
  logic [CACHE_ENTRY_W-1:0] miss_tags_fill_done_entry;
  logic miss_tags_fill_done_poisoned;
  wz_fault_cause_e miss_tags_fill_done_cause;
  logic miss_tags_fill_done_raw;

  logic tags_units_take_valid;
  logic [CACHE_ENTRY_W-1:0] tags_units_take_entry;
  logic [2:0] tags_units_take_depth;
  logic tags_units_take_stencil;
  logic [3:0] units_tags_ready_count;
  logic tags_units_free_valid;
  logic [CACHE_ENTRY_W-1:0] tags_units_free_entry;
  logic units_tags_returned_valid;
  logic units_tags_map_error_valid;
  logic [CACHE_ENTRY_W-1:0] units_tags_map_error_entry;
  logic [2:0] units_tags_released_count;
  logic [2:0] tags_units_free_count;
  logic [2:0] units_tags_returned_count;

  logic [2*LANES-1:0] arb_tags_dirty_valid;
  logic [2*LANES-1:0] lane_tags_dirty_valid;
  logic [2*LANES-1:0][CACHE_ENTRY_W-1:0] arb_tags_dirty_entry;
  wz_line_addr_t [2*LANES-1:0] arb_tags_dirty_addr;
  logic [DC_BANKS-1:0] banks_tags_poison_valid;
  logic [DC_BANKS-1:0][CACHE_ENTRY_W-1:0] banks_tags_poison_entry;
  wz_fault_cause_e [DC_BANKS-1:0] banks_tags_poison_cause;

  logic tags_evict_push;
  dc_evict_job_t tags_evict_job;
  logic evict_tags_room;
  logic evict_tags_done_valid;
  logic tags_evict_done_ready;
  logic [CACHE_ENTRY_W-1:0] evict_tags_done_entry;
  logic evict_tags_done_drop;
  logic evict_tags_done_raw;
  logic evict_tags_poison_valid;
  logic [CACHE_ENTRY_W-1:0] evict_tags_poison_entry;
  wz_fault_cause_e evict_tags_poison_cause;
  logic evict_tags_idle;
  logic evict_tags_units_free_valid;
  logic [CACHE_ENTRY_W-1:0] evict_tags_units_free_entry;
  logic evict_report_valid;
  logic [CACHE_ENTRY_W-1:0] evict_report_entry;
  logic [DEPTH_KEY_W-1:0] evict_report_min;
  logic [DEPTH_KEY_W-1:0] evict_report_max;
  logic evict_writing;
  logic report_idle;
  logic evict_ttab_update_valid;
  logic ttab_evict_update_ready;
  wz_ttab_update_t evict_ttab_update;
  logic poison_ttab_update_valid;
  logic ttab_poison_update_ready;
  wz_ttab_update_t poison_ttab_update;
  logic tags_ttab_update_valid;
  logic ttab_tags_update_ready;
  wz_ttab_update_t tags_ttab_update;
  logic queue_ttab_update_valid;
  logic ttab_queue_update_ready;
  wz_ttab_update_t queue_ttab_update;
  logic tags_hiz_poison_valid;
  logic hiz_tags_poison_ready;
  wz_hiz_poison_t tags_hiz_poison;
  logic queue_hiz_poison_valid;
  logic hiz_queue_poison_ready;
  wz_hiz_poison_t queue_hiz_poison;
  logic queue_poison_idle;
  logic tags_front_clear_ready;
  logic tags_report_touch_valid;
  logic tags_report_touch_alloc;
  logic [CACHE_ENTRY_W-1:0] tags_report_touch_entry;
  wz_format_e tags_report_touch_format;
  logic [1:0] tags_report_touch_samples_log2;
  logic [HIZ_SEQ_W-1:0] tags_report_touch_seq;
  logic tags_report_touch_direct;
  logic [HIZ_CODE_W-1:0] tags_report_touch_direct_lo;
  logic [HIZ_CODE_W-1:0] tags_report_touch_direct_hi;
  logic [Units-1:0] tags_all_reportable;
  logic [Units-1:0] tags_all_installed;
  logic [Units-1:0] tags_all_free;
  wz_tile_ref_t [Units-1:0] tags_all_tile;

  logic tags_fault_valid;
  logic fault_tags_ready;
  wz_fault_rec_t tags_fault;

  logic [REQUESTERS-1:0] req_arb_valid;
  dc_bank_req_t [REQUESTERS-1:0] req_arb_req;
  logic [REQUESTERS-1:0] arb_req_grant;
  logic [REQUESTERS-1:0] req_arb_pair;
  wz_line_addr_t [REQUESTERS-1:0] req_arb_pair_addr;
  logic [REQUESTERS-1:0][CACHE_ENTRY_W-1:0] req_units_map_entry;
  logic [REQUESTERS-1:0][MapW-1:0] units_banks_map_word;
  logic [DC_BANKS-1:0] arb_banks_rd_valid;
  dc_bank_cmd_t [DC_BANKS-1:0] arb_banks_rd;
  logic [DC_BANKS-1:0] arb_banks_wr_valid;
  dc_bank_cmd_t [DC_BANKS-1:0] arb_banks_wr;
  logic [DC_BANKS-1:0][WQ_COUNT_W-1:0] banks_arb_queue_count;
  logic [DC_BANKS-1:0] banks_tags_wpoison_valid;
  logic [DC_BANKS-1:0][CACHE_ENTRY_W-1:0] banks_tags_wpoison_entry;
  logic [REQUESTERS-1:0] banks_req_rsp_valid;
  wz_line_rd_rsp_t [REQUESTERS-1:0] banks_req_rsp;
  logic banks_scrub_valid;
  dc_bank_req_t banks_scrub_req;
  logic [CODEC_LINES-1:0] miss_arb_valid;
  dc_bank_req_t [CODEC_LINES-1:0] miss_arb_req;
  logic [CODEC_LINES-1:0] evict_arb_valid;
  dc_bank_req_t [CODEC_LINES-1:0] evict_arb_req;

  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker
  logic [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_valid;
  wz_line_addr_t [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_addr;
  logic [LOCK_POOLS*LOCKS_PER_POOL-1:0] arb_lock_reserved;
  logic tags_pin_underflow;
  logic [DC_BANKS-1:0] arb_chk_queue_full;
  logic [DC_BANKS-1:0] banks_chk_ram_read;
  logic [DC_BANKS-1:0] banks_chk_ram_write;
  logic [dc_miss_entries(DCACHE_KB)-1:0] miss_chk_active;
  logic [dc_miss_entries(DCACHE_KB)-1:0][6:0] miss_chk_beats_expected;
  logic [dc_miss_entries(DCACHE_KB)-1:0][6:0] miss_chk_beats_received;
  logic miss_chk_state_unexpected;
  logic evict_chk_wresp_unexpected;
  logic evict_chk_overflow;
  logic miss_chk_overflow;
  logic [dc_miss_entries(DCACHE_KB)-1:0] miss_chk_early_free;
  logic tags_chk_clear_pinned;
  logic tags_chk_leave_pinned;
  logic tags_chk_unpin_free;
  logic [Units-1:0] report_chk_seq_valid;
  logic [Units-1:0] report_tags_seq_valid;
  logic [Units-1:0][HIZ_SEQ_W-1:0] report_chk_seq_age;
  /* verilator lint_on UNUSEDSIGNAL */

  logic tags_idle;
  logic queues_idle;
  logic units_idle;
  logic arb_idle;
  logic banks_idle;
  logic miss_idle;

  // ===========================================================================
  // Tag stage
  // ===========================================================================

  wz_dc_tags #(
      .DCACHE_KB  (DCACHE_KB),
      .HITQ_DEPTH (HitqDepth),
      .MISSQ_DEPTH(MissqDepth)
  ) u_tags (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .front_cache_desc_valid        (front_cache_desc_valid),
      .cache_front_desc_ready        (cache_front_desc_ready),
      .front_cache_desc              (front_cache_desc),
      .front_cache_desc_direct       (front_cache_desc_direct),
      .front_cache_peek_valid        (front_cache_peek_valid),
      .front_cache_peek              (front_cache_peek),
      .cache_order_alloc_valid       (cache_order_alloc_valid),
      .order_cache_alloc_ready       (order_cache_alloc_ready),
      .cache_order_alloc_desc        (cache_order_alloc_desc),
      .order_cache_alloc_tag         (order_cache_alloc_tag),
      .tags_queue_hit_push           (tags_queue_hit_push),
      .tags_queue_miss_push          (tags_queue_miss_push),
      .tags_queue_grant              (tags_queue_grant),
      .queue_tags_hit_room           (queue_tags_hit_room),
      .queue_tags_miss_room          (queue_tags_miss_room),
      .queue_tags_miss_pop           (queue_tags_miss_pop),
      .queue_tags_miss_pop_entry     (queue_tags_miss_pop_entry),
      .split_tags_hit_done_valid     (split_cache_hit_done_valid),
      .split_tags_hit_done_entry     (split_cache_hit_done_entry),
      .tags_all_resident             (tags_all_resident),
      .tags_all_poisoned             (tags_all_poisoned),
      .tags_miss_alloc_valid         (tags_miss_alloc_valid),
      .tags_miss_alloc               (tags_miss_alloc),
      .miss_tags_alloc_avail         (miss_tags_alloc_avail),
      .miss_tags_fill_done_valid     (miss_tags_fill_done_valid),
      .miss_tags_fill_done_entry     (miss_tags_fill_done_entry),
      .miss_tags_fill_done_poisoned  (miss_tags_fill_done_poisoned),
      .miss_tags_fill_done_cause     (miss_tags_fill_done_cause),
      .miss_tags_fill_done_raw       (miss_tags_fill_done_raw),
      .tags_units_take_valid         (tags_units_take_valid),
      .tags_units_take_entry         (tags_units_take_entry),
      .tags_units_take_depth         (tags_units_take_depth),
      .tags_units_take_stencil       (tags_units_take_stencil),
      .units_tags_ready_count        (units_tags_ready_count),
      .tags_units_free_valid         (tags_units_free_valid),
      .tags_units_free_entry         (tags_units_free_entry),
      .tags_units_free_count         (tags_units_free_count),
      .units_tags_returned_valid     (units_tags_returned_valid),
      .units_tags_returned_count     (units_tags_returned_count),
      .units_tags_released_count     (units_tags_released_count),
      .units_tags_map_error_valid    (units_tags_map_error_valid),
      .units_tags_map_error_entry    (units_tags_map_error_entry),
      .early_cache_unpin_valid       (early_cache_unpin_valid),
      .early_cache_unpin_entry       (early_cache_unpin_entry),
      .late_cache_unpin_valid        (late_cache_unpin_valid),
      .late_cache_unpin_entry        (late_cache_unpin_entry),
      .arb_tags_dirty_valid          (lane_tags_dirty_valid),
      .arb_tags_dirty_entry          (arb_tags_dirty_entry),
      .arb_tags_dirty_addr           (arb_tags_dirty_addr),
      .report_tags_seq_valid         (report_tags_seq_valid),
      .banks_tags_poison_valid       (banks_tags_poison_valid),
      .banks_tags_poison_entry       (banks_tags_poison_entry),
      .banks_tags_poison_cause       (banks_tags_poison_cause),
      .banks_tags_wpoison_valid      (banks_tags_wpoison_valid),
      .banks_tags_wpoison_entry      (banks_tags_wpoison_entry),
      .queue_tags_poison_valid       (queue_tags_poison_valid),
      .queue_tags_poison_entry       (queue_tags_poison_entry),
      .split_tags_poison_valid       (split_cache_poison_valid),
      .split_tags_poison_entry       (split_cache_poison_entry),
      .evict_tags_poison_valid       (evict_tags_poison_valid),
      .evict_tags_poison_entry       (evict_tags_poison_entry),
      .evict_tags_poison_cause       (evict_tags_poison_cause),
      .tags_evict_push               (tags_evict_push),
      .tags_evict_job                (tags_evict_job),
      .evict_tags_room               (evict_tags_room),
      .evict_tags_units_free_valid   (evict_tags_units_free_valid),
      .evict_tags_units_free_entry   (evict_tags_units_free_entry),
      .evict_tags_done_valid         (evict_tags_done_valid),
      .tags_evict_done_ready         (tags_evict_done_ready),
      .evict_tags_done_entry         (evict_tags_done_entry),
      .evict_tags_done_drop          (evict_tags_done_drop),
      .evict_tags_done_raw           (evict_tags_done_raw),
      .evict_tags_idle               (evict_tags_idle),
      .ctrl_cache_flush_req          (ctrl_cache_flush_req),
      .ctrl_cache_flush_inval        (ctrl_cache_flush_inval),
      .cache_ctrl_flush_done         (cache_ctrl_flush_done),
      .front_cache_clear_valid       (front_cache_clear_valid && queue_poison_idle),
      .cache_front_clear_ready       (tags_front_clear_ready),
      .front_cache_clear             (front_cache_clear),
      .cache_front_clear_done        (cache_front_clear_done),
      .evict_writing                 (evict_writing),
      .report_idle                   (report_idle),
      .front_cache_surf_inval_valid  (front_cache_surf_inval_valid),
      .front_cache_surf_inval_idx    (front_cache_surf_inval_idx),
      .cache_front_surf_inval_done   (cache_front_surf_inval_done),
      .tags_ctrl_key_corrected       (cache_ctrl_copy_corrected[1]),
      .tags_ctrl_dirty_parity        (cache_ctrl_dirty_parity),
      .tags_fault_valid              (tags_fault_valid),
      .fault_tags_ready              (fault_tags_ready),
      .tags_fault                    (tags_fault),
      .cache_hiz_poison_valid        (tags_hiz_poison_valid),
      .hiz_cache_poison_ready        (hiz_tags_poison_ready),
      .cache_hiz_poison              (tags_hiz_poison),
      .poison_ttab_update_valid      (tags_ttab_update_valid),
      .ttab_poison_update_ready      (ttab_tags_update_ready),
      .poison_ttab_update            (tags_ttab_update),
      .tags_report_touch_valid       (tags_report_touch_valid),
      .tags_report_touch_alloc       (tags_report_touch_alloc),
      .tags_report_touch_entry       (tags_report_touch_entry),
      .tags_report_touch_format      (tags_report_touch_format),
      .tags_report_touch_samples_log2(tags_report_touch_samples_log2),
      .tags_report_touch_seq         (tags_report_touch_seq),
      .tags_report_touch_direct      (tags_report_touch_direct),
      .tags_report_touch_direct_lo   (tags_report_touch_direct_lo),
      .tags_report_touch_direct_hi   (tags_report_touch_direct_hi),
      .tags_all_reportable           (tags_all_reportable),
      .tags_all_installed            (tags_all_installed),
      .tags_all_free                 (tags_all_free),
      .tags_all_tile                 (tags_all_tile),
      .tags_pin_underflow            (tags_pin_underflow),
      .tags_chk_clear_pinned         (tags_chk_clear_pinned),
      .tags_chk_leave_pinned         (tags_chk_leave_pinned),
      .tags_chk_unpin_free           (tags_chk_unpin_free),
      .tags_idle                     (tags_idle)
  );

  // ===========================================================================
  // Hit and miss queues
  // ===========================================================================

  wz_dc_queues #(
      .DCACHE_KB  (DCACHE_KB),
      .HITQ_DEPTH (HitqDepth),
      .MISSQ_DEPTH(MissqDepth)
  ) u_queues (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tags_queue_hit_push      (tags_queue_hit_push),
      .tags_queue_miss_push     (tags_queue_miss_push),
      .tags_queue_grant         (tags_queue_grant),
      .queue_tags_hit_room      (queue_tags_hit_room),
      .queue_tags_miss_room     (queue_tags_miss_room),
      .queue_tags_miss_pop      (queue_tags_miss_pop),
      .queue_tags_miss_pop_entry(queue_tags_miss_pop_entry),
      .tags_all_resident        (tags_all_resident),
      .tags_all_poisoned        (tags_all_poisoned),
      .tags_all_free            (tags_all_free),
      .tags_all_tile            (tags_all_tile),
      .cache_front_desc_ready   (cache_front_desc_ready),
      .cache_split_head_valid   (cache_split_head_valid),
      .cache_split_head         (cache_split_head),
      .split_cache_head_pop     (split_cache_head_pop),
      .split_cache_miss_done_valid(split_cache_miss_done_valid),
      .split_cache_miss_done_entry(split_cache_miss_done_entry),
      .queue_corrected          (queue_corrected),
      .queue_fault_valid        (queue_fault_valid),
      .queue_fault              (queue_fault),
      .queue_tags_poison_valid  (queue_tags_poison_valid),
      .queue_tags_poison_entry  (queue_tags_poison_entry),
      .queue_ttab_update_valid  (queue_ttab_update_valid),
      .ttab_queue_update_ready  (ttab_queue_update_ready),
      .queue_ttab_update        (queue_ttab_update),
      .queue_hiz_poison_valid   (queue_hiz_poison_valid),
      .hiz_queue_poison_ready   (hiz_queue_poison_ready),
      .queue_hiz_poison         (queue_hiz_poison),
      .queue_poison_idle        (queue_poison_idle),
      .queues_idle              (queues_idle)
  );

  // ===========================================================================
  // Data units and maps
  // ===========================================================================

  wz_dc_units #(
      .DCACHE_KB(DCACHE_KB),
      .MSAA_MAX (MSAA_MAX),
      .MAP_W    (MapW)
  ) u_units (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tags_units_take_valid     (tags_units_take_valid),
      .tags_units_take_entry     (tags_units_take_entry),
      .tags_units_take_depth     (tags_units_take_depth),
      .tags_units_take_stencil   (tags_units_take_stencil),
      .units_tags_ready_count    (units_tags_ready_count),
      .tags_units_free_valid     (tags_units_free_valid),
      .tags_units_free_entry     (tags_units_free_entry),
      .tags_units_free_count     (tags_units_free_count),
      .units_tags_returned_valid (units_tags_returned_valid),
      .units_tags_returned_count (units_tags_returned_count),
      .units_tags_released_count (units_tags_released_count),
      .units_tags_map_error_valid(units_tags_map_error_valid),
      .units_tags_map_error_entry(units_tags_map_error_entry),
      .units_ctrl_map_corrected  (cache_ctrl_copy_corrected[0]),
      .req_units_map_entry       (req_units_map_entry),
      .units_banks_map_word      (units_banks_map_word),
      .units_idle                (units_idle)
  );

  // ===========================================================================
  // Bank requesters
  // ===========================================================================

  always_comb begin
    req_arb_valid     = '0;
    req_arb_req       = '0;
    req_arb_pair      = '0;
    req_arb_pair_addr = '0;
    for (int unsigned l = 0; l < LANES; l++) begin
      req_arb_valid[REQ_LATE_WR0+l]       = late_cache_wr_valid[l];
      req_arb_req[REQ_LATE_WR0+l].write   = 1'b1;
      req_arb_req[REQ_LATE_WR0+l].addr    = late_cache_wr_req[l].addr;
      req_arb_req[REQ_LATE_WR0+l].unlock  = late_cache_wr_req[l].unlock;
      req_arb_req[REQ_LATE_WR0+l].data    = late_cache_wr_req[l].data;

      req_arb_valid[REQ_LATE_RD0+l]       = late_cache_rd_valid[l];
      req_arb_req[REQ_LATE_RD0+l].addr    = late_cache_rd_req[l].addr;
      req_arb_req[REQ_LATE_RD0+l].lock    = late_cache_rd_req[l].lock;
      req_arb_pair[REQ_LATE_RD0+l]        = late_cache_rd_req[l].pair;
      req_arb_pair_addr[REQ_LATE_RD0+l]   = late_cache_rd_req[l].pair_addr;

      req_arb_valid[REQ_EARLY_WR0+l]      = early_cache_wr_valid[l];
      req_arb_req[REQ_EARLY_WR0+l].write  = 1'b1;
      req_arb_req[REQ_EARLY_WR0+l].addr   = early_cache_wr_req[l].addr;
      req_arb_req[REQ_EARLY_WR0+l].unlock = early_cache_wr_req[l].unlock;
      req_arb_req[REQ_EARLY_WR0+l].data   = early_cache_wr_req[l].data;

      req_arb_valid[REQ_EARLY_RD0+l]      = early_cache_rd_valid[l];
      req_arb_req[REQ_EARLY_RD0+l].addr   = early_cache_rd_req[l].addr;
      req_arb_req[REQ_EARLY_RD0+l].lock   = early_cache_rd_req[l].lock;
      req_arb_pair[REQ_EARLY_RD0+l]       = early_cache_rd_req[l].pair;
      req_arb_pair_addr[REQ_EARLY_RD0+l]  = early_cache_rd_req[l].pair_addr;
    end
    req_arb_valid[REQ_SCRUB] = banks_scrub_valid;
    req_arb_req[REQ_SCRUB]   = banks_scrub_req;
    req_arb_valid[REQ_FILL]  = miss_arb_valid[0];
    req_arb_req[REQ_FILL]    = miss_arb_req[0];
    req_arb_valid[REQ_FILL1] = miss_arb_valid[1];
    req_arb_req[REQ_FILL1]   = miss_arb_req[1];
    req_arb_valid[REQ_EVICT]  = evict_arb_valid[0];
    req_arb_req[REQ_EVICT]    = evict_arb_req[0];
    req_arb_valid[REQ_EVICT1] = evict_arb_valid[1];
    req_arb_req[REQ_EVICT1]   = evict_arb_req[1];
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      req_units_map_entry[r] = req_arb_req[r].addr.cache_entry;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign cache_late_wr_ready[l]      = arb_req_grant[REQ_LATE_WR0+l];
    assign cache_late_rd_ready[l]      = arb_req_grant[REQ_LATE_RD0+l];
    assign cache_early_wr_ready[l]     = arb_req_grant[REQ_EARLY_WR0+l];
    assign cache_early_rd_ready[l]     = arb_req_grant[REQ_EARLY_RD0+l];
    assign cache_late_rd_rsp_valid[l]  = banks_req_rsp_valid[REQ_LATE_RD0+l];
    assign cache_late_rd_rsp[l]        = banks_req_rsp[REQ_LATE_RD0+l];
    assign cache_early_rd_rsp_valid[l] = banks_req_rsp_valid[REQ_EARLY_RD0+l];
    assign cache_early_rd_rsp[l]       = banks_req_rsp[REQ_EARLY_RD0+l];
  end

  // ===========================================================================
  // Bank arbiter and banks
  // ===========================================================================

  wz_dc_bank_arb u_bank_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_arb_valid        (req_arb_valid),
      .req_arb_req          (req_arb_req),
      .arb_req_grant        (arb_req_grant),
      .req_arb_pair         (req_arb_pair),
      .req_arb_pair_addr    (req_arb_pair_addr),
      .banks_arb_queue_count(banks_arb_queue_count),
      .arb_banks_rd_valid   (arb_banks_rd_valid),
      .arb_banks_rd         (arb_banks_rd),
      .arb_banks_wr_valid   (arb_banks_wr_valid),
      .arb_banks_wr         (arb_banks_wr),
      .arb_tags_dirty_valid (arb_tags_dirty_valid),
      .arb_tags_dirty_entry (arb_tags_dirty_entry),
      .arb_tags_dirty_addr  (arb_tags_dirty_addr),
      .arb_lock_valid       (arb_lock_valid),
      .arb_lock_addr        (arb_lock_addr),
      .arb_lock_reserved    (arb_lock_reserved),
      .arb_chk_queue_full   (arb_chk_queue_full),
      .arb_early_yield_valid(cache_early_yield_valid),
      .arb_early_yield_addr (cache_early_yield_addr),
      .arb_idle             (arb_idle)
  );

  // A write that only releases its lock leaves the line clean
  for (genvar l = 0; l < LANES; l++) begin : g_lane_dirty
    assign lane_tags_dirty_valid[l]       = arb_tags_dirty_valid[l] && early_cache_wr_req[l].modified;
    assign lane_tags_dirty_valid[LANES+l] = arb_tags_dirty_valid[LANES+l] && late_cache_wr_req[l].modified;
  end

  logic banks_ecc_corrected;

  wz_dc_banks #(
      .DCACHE_KB(DCACHE_KB),
      .MSAA_MAX (MSAA_MAX),
      .MAP_W    (MapW)
  ) u_banks (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .arb_banks_rd_valid      (arb_banks_rd_valid),
      .arb_banks_rd            (arb_banks_rd),
      .arb_banks_wr_valid      (arb_banks_wr_valid),
      .arb_banks_wr            (arb_banks_wr),
      .banks_arb_queue_count   (banks_arb_queue_count),
      .units_banks_map_word    (units_banks_map_word),
      .banks_req_rsp_valid     (banks_req_rsp_valid),
      .banks_req_rsp           (banks_req_rsp),
      .banks_scrub_valid       (banks_scrub_valid),
      .banks_scrub_req         (banks_scrub_req),
      .arb_scrub_grant         (arb_req_grant[REQ_SCRUB]),
      .banks_tags_poison_valid (banks_tags_poison_valid),
      .banks_tags_poison_entry (banks_tags_poison_entry),
      .banks_tags_poison_cause (banks_tags_poison_cause),
      .banks_tags_wpoison_valid(banks_tags_wpoison_valid),
      .banks_tags_wpoison_entry(banks_tags_wpoison_entry),
      .cache_ctrl_ecc_corrected(banks_ecc_corrected),
      .banks_chk_ram_read      (banks_chk_ram_read),
      .banks_chk_ram_write     (banks_chk_ram_write),
      .banks_idle              (banks_idle)
  );

  // ===========================================================================
  // Codec
  // ===========================================================================

  logic                     miss_codec_dec_valid;
  logic                     codec_miss_dec_ready;
  wz_codec_dec_tile_t       miss_codec_dec_tile;
  wz_codec_beat_t           miss_codec_dec_beat;
  logic                     codec_miss_dec_valid;
  logic                     miss_codec_dec_ready;
  wz_codec_dec_lines_t      codec_miss_dec_lines;
  logic                     codec_miss_dec_idle;
  logic                     evict_codec_enc_valid;
  logic                     codec_evict_enc_ready;
  wz_codec_enc_tile_t       evict_codec_enc_tile;
  wz_codec_lines_t          evict_codec_enc_lines;
  logic                     codec_evict_enc_valid;
  logic                     evict_codec_enc_ready;
  wz_codec_enc_info_t       codec_evict_enc_info;
  wz_codec_enc_beat_t       codec_evict_enc_beat;
  logic                     codec_evict_enc_idle;
  logic               [1:0] codec_corrected;
  logic                     miss_ecc_corrected;
  logic                     evict_ecc_corrected;

  wz_codec #(
      .MSAA_MAX(MSAA_MAX)
  ) u_codec (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cache_codec_enc_valid(evict_codec_enc_valid),
      .cache_codec_enc_ready(codec_evict_enc_ready),
      .cache_codec_enc_tile (evict_codec_enc_tile),
      .cache_codec_enc_lines(evict_codec_enc_lines),
      .codec_cache_enc_valid(codec_evict_enc_valid),
      .codec_cache_enc_ready(evict_codec_enc_ready),
      .codec_cache_enc_info (codec_evict_enc_info),
      .codec_cache_enc_beat (codec_evict_enc_beat),
      .cache_codec_dec_valid(miss_codec_dec_valid),
      .cache_codec_dec_ready(codec_miss_dec_ready),
      .cache_codec_dec_tile (miss_codec_dec_tile),
      .cache_codec_dec_beat (miss_codec_dec_beat),
      .codec_cache_dec_valid(codec_miss_dec_valid),
      .codec_cache_dec_ready(miss_codec_dec_ready),
      .codec_cache_dec_lines(codec_miss_dec_lines),
      .codec_cache_corrected(codec_corrected),
      .codec_cache_enc_idle (codec_evict_enc_idle),
      .codec_cache_dec_idle (codec_miss_dec_idle)
  );

  // Corrections of every array, summed
  assign cache_ctrl_ecc_corrected = CORRECTED_W'(banks_ecc_corrected) + CORRECTED_W'(codec_corrected) +
      CORRECTED_W'(queue_corrected) + CORRECTED_W'(miss_ecc_corrected) + CORRECTED_W'(evict_ecc_corrected);

  // ===========================================================================
  // Miss tracker and fills
  // ===========================================================================

  wz_dc_miss #(
      .DCACHE_KB(DCACHE_KB)
  ) u_miss (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .front_all_surface           (front_all_surface),
      .tags_miss_alloc_valid       (tags_miss_alloc_valid),
      .tags_miss_alloc             (tags_miss_alloc),
      .miss_tags_alloc_avail       (miss_tags_alloc_avail),
      .miss_tags_fill_done_valid   (miss_tags_fill_done_valid),
      .miss_tags_fill_done_entry   (miss_tags_fill_done_entry),
      .miss_tags_fill_done_poisoned(miss_tags_fill_done_poisoned),
      .miss_tags_fill_done_cause   (miss_tags_fill_done_cause),
      .miss_tags_fill_done_raw     (miss_tags_fill_done_raw),
      .cache_ctrl_tile_filled      (cache_ctrl_tile_filled),
      .cache_ttab_lookup_valid     (cache_ttab_lookup_valid),
      .ttab_cache_lookup_ready     (ttab_cache_lookup_ready),
      .cache_ttab_lookup           (cache_ttab_lookup),
      .ttab_cache_state_valid      (ttab_cache_state_valid),
      .ttab_cache_state            (ttab_cache_state),
      .cache_mem_rd_valid          (cache_mem_rd_valid),
      .mem_cache_rd_ready          (mem_cache_rd_ready),
      .cache_mem_rd_req            (cache_mem_rd_req),
      .mem_cache_rdata_valid       (mem_cache_rdata_valid),
      .mem_cache_rdata             (mem_cache_rdata),
      .miss_arb_valid              (miss_arb_valid),
      .miss_arb_req                (miss_arb_req),
      .arb_miss_grant              ({arb_req_grant[REQ_FILL1], arb_req_grant[REQ_FILL]}),
      .miss_codec_dec_valid        (miss_codec_dec_valid),
      .codec_miss_dec_ready        (codec_miss_dec_ready),
      .miss_codec_dec_tile         (miss_codec_dec_tile),
      .miss_codec_dec_beat         (miss_codec_dec_beat),
      .codec_miss_dec_valid        (codec_miss_dec_valid),
      .miss_codec_dec_ready        (miss_codec_dec_ready),
      .codec_miss_dec_lines        (codec_miss_dec_lines),
      .codec_miss_dec_idle         (codec_miss_dec_idle),
      .miss_ctrl_ecc_corrected     (miss_ecc_corrected),
      .miss_chk_active             (miss_chk_active),
      .miss_chk_beats_expected     (miss_chk_beats_expected),
      .miss_chk_beats_received     (miss_chk_beats_received),
      .miss_chk_state_unexpected   (miss_chk_state_unexpected),
      .miss_chk_overflow           (miss_chk_overflow),
      .miss_chk_early_free         (miss_chk_early_free),
      .miss_idle                   (miss_idle)
  );

  // ===========================================================================
  // Write-back
  // ===========================================================================

  // ===========================================================================
  // Range reports
  // ===========================================================================

  logic            [2*LANES-1:0] lane_report_write_valid;
  wz_line_wr_req_t [2*LANES-1:0] lane_report_write;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_report_write_valid[l]       = early_cache_wr_valid[l] && arb_req_grant[REQ_EARLY_WR0+l];
      lane_report_write[l]             = early_cache_wr_req[l];
      lane_report_write_valid[LANES+l] = late_cache_wr_valid[l] && arb_req_grant[REQ_LATE_WR0+l];
      lane_report_write[LANES+l]       = late_cache_wr_req[l];
    end
  end

  wz_dc_report #(
      .DCACHE_KB(DCACHE_KB)
  ) u_report (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .tags_report_touch_valid       (tags_report_touch_valid),
      .tags_report_touch_alloc       (tags_report_touch_alloc),
      .tags_report_touch_entry       (tags_report_touch_entry),
      .tags_report_touch_format      (tags_report_touch_format),
      .tags_report_touch_samples_log2(tags_report_touch_samples_log2),
      .tags_report_touch_seq         (tags_report_touch_seq),
      .tags_report_touch_direct      (tags_report_touch_direct),
      .tags_report_touch_direct_lo   (tags_report_touch_direct_lo),
      .tags_report_touch_direct_hi   (tags_report_touch_direct_hi),
      .hiz_cache_writer_count        (hiz_cache_writer_count),
      .tags_all_reportable           (tags_all_reportable),
      .tags_all_installed            (tags_all_installed),
      .tags_all_free                 (tags_all_free),
      .tags_all_poisoned             (tags_all_poisoned),
      .tags_all_tile                 (tags_all_tile),
      .lane_report_write_valid       (lane_report_write_valid),
      .lane_report_write             (lane_report_write),
      .evict_report_valid            (evict_report_valid),
      .evict_report_entry            (evict_report_entry),
      .evict_report_min              (evict_report_min),
      .evict_report_max              (evict_report_max),
      .cache_hiz_report_valid        (cache_hiz_report_valid),
      .hiz_cache_report_ready        (hiz_cache_report_ready),
      .cache_hiz_report              (cache_hiz_report),
      .report_tags_seq_valid         (report_tags_seq_valid),
      .report_chk_seq_valid          (report_chk_seq_valid),
      .report_chk_seq_age            (report_chk_seq_age),
      .report_idle                   (report_idle)
  );

  // ===========================================================================
  // Poison requests of the tags and the queues
  // ===========================================================================

  // A fast clear is taken only once the tiles of older packets have left the poison queue,
  // so that none of them is poisoned after the clear has covered it
  assign cache_front_clear_ready = tags_front_clear_ready && queue_poison_idle;

  wz_dc_port_merge #(
      .WIDTH($bits(wz_ttab_update_t))
  ) u_ttab_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .first_merge_valid (tags_ttab_update_valid),
      .merge_first_ready (ttab_tags_update_ready),
      .first_merge_data  (tags_ttab_update),
      .second_merge_valid(queue_ttab_update_valid),
      .merge_second_ready(ttab_queue_update_ready),
      .second_merge_data (queue_ttab_update),
      .merge_port_valid  (poison_ttab_update_valid),
      .port_merge_ready  (ttab_poison_update_ready),
      .merge_port_data   (poison_ttab_update)
  );

  wz_dc_port_merge #(
      .WIDTH($bits(wz_hiz_poison_t))
  ) u_hiz_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .first_merge_valid (tags_hiz_poison_valid),
      .merge_first_ready (hiz_tags_poison_ready),
      .first_merge_data  (tags_hiz_poison),
      .second_merge_valid(queue_hiz_poison_valid),
      .merge_second_ready(hiz_queue_poison_ready),
      .second_merge_data (queue_hiz_poison),
      .merge_port_valid  (cache_hiz_poison_valid),
      .port_merge_ready  (hiz_cache_poison_ready),
      .merge_port_data   (cache_hiz_poison)
  );

  // ===========================================================================
  // Tile-table updates from write-back and poisoning
  // ===========================================================================

  // The source offered first keeps the port until its update is taken
  logic poison_owns_q;
  logic poison_owns;

  assign poison_owns = evict_ttab_update_valid ? (poison_owns_q && poison_ttab_update_valid) : poison_ttab_update_valid;
  assign cache_ttab_update_valid = evict_ttab_update_valid || poison_ttab_update_valid;
  assign cache_ttab_update = poison_owns ? poison_ttab_update : evict_ttab_update;
  assign ttab_evict_update_ready = ttab_cache_update_ready && !poison_owns;
  assign ttab_poison_update_ready = ttab_cache_update_ready && poison_owns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_owns_q <= 1'b0;
    end else begin
      poison_owns_q <= poison_owns && !ttab_cache_update_ready;
    end
  end

  wz_dc_evict #(
      .WB_RECORDS(WbRecords)
  ) u_evict (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .front_all_surface          (front_all_surface),
      .tags_evict_push            (tags_evict_push),
      .tags_evict_job             (tags_evict_job),
      .evict_tags_room            (evict_tags_room),
      .evict_arb_valid            (evict_arb_valid),
      .evict_arb_req              (evict_arb_req),
      .arb_evict_grant            ({arb_req_grant[REQ_EVICT1], arb_req_grant[REQ_EVICT]}),
      .banks_evict_rsp_valid      ({banks_req_rsp_valid[REQ_EVICT1], banks_req_rsp_valid[REQ_EVICT]}),
      .banks_evict_rsp            ({banks_req_rsp[REQ_EVICT1], banks_req_rsp[REQ_EVICT]}),
      .evict_codec_enc_valid      (evict_codec_enc_valid),
      .codec_evict_enc_ready      (codec_evict_enc_ready),
      .evict_codec_enc_tile       (evict_codec_enc_tile),
      .evict_codec_enc_lines      (evict_codec_enc_lines),
      .codec_evict_enc_valid      (codec_evict_enc_valid),
      .evict_codec_enc_ready      (evict_codec_enc_ready),
      .codec_evict_enc_info       (codec_evict_enc_info),
      .codec_evict_enc_beat       (codec_evict_enc_beat),
      .codec_evict_enc_idle       (codec_evict_enc_idle),
      .cache_mem_wr_valid         (cache_mem_wr_valid),
      .mem_cache_wr_ready         (mem_cache_wr_ready),
      .cache_mem_wr_req           (cache_mem_wr_req),
      .cache_mem_wdata_valid      (cache_mem_wdata_valid),
      .mem_cache_wdata_ready      (mem_cache_wdata_ready),
      .cache_mem_wdata            (cache_mem_wdata),
      .mem_cache_wresp_valid      (mem_cache_wresp_valid),
      .mem_cache_wresp            (mem_cache_wresp),
      .evict_ttab_update_valid    (evict_ttab_update_valid),
      .ttab_evict_update_ready    (ttab_evict_update_ready),
      .evict_ttab_update          (evict_ttab_update),
      .evict_report_valid         (evict_report_valid),
      .evict_report_entry         (evict_report_entry),
      .evict_report_min           (evict_report_min),
      .evict_report_max           (evict_report_max),
      .evict_tags_units_free_valid(evict_tags_units_free_valid),
      .evict_tags_units_free_entry(evict_tags_units_free_entry),
      .evict_tags_done_valid      (evict_tags_done_valid),
      .tags_evict_done_ready      (tags_evict_done_ready),
      .evict_tags_done_entry      (evict_tags_done_entry),
      .evict_tags_done_drop       (evict_tags_done_drop),
      .evict_tags_done_raw        (evict_tags_done_raw),
      .evict_tags_poison_valid    (evict_tags_poison_valid),
      .evict_tags_poison_entry    (evict_tags_poison_entry),
      .evict_tags_poison_cause    (evict_tags_poison_cause),
      .evict_ctrl_ecc_corrected   (evict_ecc_corrected),
      .cache_ctrl_tile_written    (cache_ctrl_tile_written),
      .evict_chk_wresp_unexpected (evict_chk_wresp_unexpected),
      .evict_chk_overflow         (evict_chk_overflow),
      .evict_writing              (evict_writing),
      .evict_tags_idle            (evict_tags_idle)
  );

  // ===========================================================================
  // Fault records
  // ===========================================================================

  // A queue parity fault takes the FIFO input in its cycle, and a tag fault then waits
  logic                fault_in_valid;
  logic                fault_in_ready;
  wz_fault_rec_t       fault_in;
  logic          [2:0] fault_count;

  assign fault_in_valid   = queue_fault_valid || tags_fault_valid;
  assign fault_in         = queue_fault_valid ? queue_fault : tags_fault;
  assign fault_tags_ready = fault_in_ready && !queue_fault_valid;

  wz_fifo #(
      .WIDTH($bits(wz_fault_rec_t)),
      .DEPTH(4)
  ) u_fault_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fault_in_valid),
      .fifo_in_ready (fault_in_ready),
      .fifo_in_data  (fault_in),
      .fifo_out_valid(cache_ctrl_fault_valid),
      .fifo_out_ready(ctrl_cache_fault_ready),
      .fifo_out_data (cache_ctrl_fault),
      .fifo_count    (fault_count)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================

  assign cache_ctrl_idle = tags_idle && queues_idle && units_idle && arb_idle && banks_idle && miss_idle &&
      evict_tags_idle && report_idle && (fault_count == '0) && !(|early_cache_rd_valid) && !(|late_cache_rd_valid) &&
      !(|early_cache_wr_valid) && !(|late_cache_wr_valid);

endmodule
