// =============================================================================
// wz_hiz.sv : HiZ unit, tile cache, lookup and ordering
// =============================================================================

module wz_hiz
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned HIZ_ENTRIES = HIZ_ENTRIES_DEFAULT,
    parameter int unsigned SEQ_W       = HIZ_SEQ_W
) (
    input logic                             clk,
    input logic                             rst_n,
    input wz_draw_state_t [DRAW_STATES-1:0] front_all_draw_state,
    input wz_surface_t    [   SURFACES-1:0] front_all_surface,

    // Descriptors
    input  logic                             front_hiz_desc_valid,
    output logic                             hiz_front_desc_ready,
    input  wz_desc_t                         front_hiz_desc,
    /* verilator lint_off UNUSEDSIGNAL */  // the range is there by construction, the checker asserts it
    input  logic                             front_hiz_range_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wz_desc_range_t                   front_hiz_range,
    output logic                             hiz_front_range_pop,
    output logic                             hiz_cache_desc_valid,
    input  logic                             cache_hiz_desc_ready,
    output wz_desc_t                         hiz_cache_desc,
    output logic                             hiz_cache_desc_direct,
    output logic                             hiz_cache_peek_valid,
    output wz_tile_ref_t                     hiz_cache_peek,
    output logic           [  HIZ_SEQ_W-1:0] hiz_cache_writer_count,
    output logic                             hiz_front_cull_valid,
    output logic           [STORE_IDX_W-1:0] hiz_front_cull_store_idx,
    output logic           [ DRAW_IDX_W-1:0] hiz_front_cull_draw,

    // Surface invalidate and fast clear
    input  logic                           front_hiz_surf_inval_valid,
    input  logic          [SURF_IDX_W-1:0] front_hiz_surf_inval_idx,
    output logic                           hiz_front_surf_inval_done,
    input  logic                           front_hiz_clear_valid,
    output logic                           hiz_front_clear_ready,
    input  wz_clear_cmd_t                  front_hiz_clear,
    output logic                           hiz_front_clear_done,

    // Tile table
    output logic                hiz_ttab_lookup_valid,
    input  logic                ttab_hiz_lookup_ready,
    output wz_hiz_ttab_lookup_t hiz_ttab_lookup,
    input  logic                ttab_hiz_state_valid,
    input  wz_hiz_ttab_state_t  ttab_hiz_state,
    output logic                hiz_ttab_update_valid,
    input  logic                ttab_hiz_update_ready,
    output wz_ttab_update_t     hiz_ttab_update,

    // Range reports and poisoning
    input  logic           cache_hiz_report_valid,
    output logic           hiz_cache_report_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // exact and running reports are applied alike
    input  wz_hiz_report_t cache_hiz_report,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           cache_hiz_poison_valid,
    output logic           hiz_cache_poison_ready,
    input  wz_hiz_poison_t cache_hiz_poison,
    input  logic           ttab_hiz_poison_valid,
    output logic           hiz_ttab_poison_ready,
    input  wz_hiz_poison_t ttab_hiz_poison,

    // Control
    input  logic                                  ctrl_all_abort_discard,
    input  logic                                  ctrl_hiz_abort_mark,
    input  logic          [         SURFACES-1:0] ttab_hiz_unreliable_mark,
    input  logic                                  ctrl_hiz_flush_req,
    output logic                                  hiz_ctrl_flush_done,
    output logic                                  hiz_ctrl_fault_valid,
    input  logic                                  ctrl_hiz_fault_ready,
    output wz_fault_rec_t                         hiz_ctrl_fault,
    output logic                                  hiz_ctrl_culled_tile,
    output logic          [TILE_SAMPLE_CNT_W-1:0] hiz_ctrl_culled_samples,
    output logic                                  hiz_ctrl_accepted_tile,
    output logic                                  hiz_ctrl_ecc_corrected,
    output logic                                  hiz_ctrl_idle,

    // Memory interface
    output logic          hiz_mem_rd_valid,
    input  logic          mem_hiz_rd_ready,
    output wz_mem_req_t   hiz_mem_rd_req,
    input  logic          mem_hiz_rdata_valid,
    input  wz_mem_rdata_t mem_hiz_rdata,
    output logic          hiz_mem_wr_valid,
    input  logic          mem_hiz_wr_ready,
    output wz_mem_req_t   hiz_mem_wr_req,
    output logic          hiz_mem_wdata_valid,
    input  logic          mem_hiz_wdata_ready,
    output wz_mem_wdata_t hiz_mem_wdata,
    input  logic          mem_hiz_wresp_valid,
    input  wz_mem_wresp_t mem_hiz_wresp
);

  localparam int unsigned Lines = HIZ_ENTRIES / HIZ_LINE_TILES;
  localparam int unsigned Sets = Lines / HIZ_WAYS;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned TagW = SURF_IDX_W + LINE_INDEX_W - SetW;
  localparam int unsigned TagChkW = secded_check_w(TagW);
  localparam int unsigned Tiles = HIZ_LINE_TILES;
  localparam int unsigned PinW = 5;
  localparam int unsigned TriesW = HIZ_TRIES_W;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned SideDepth = 8;
  localparam int unsigned EvictDepth = 4;
  localparam int unsigned LostDepth = 4;

  if (HIZ_ENTRIES < 1024 || HIZ_ENTRIES > 4096 || (HIZ_ENTRIES & (HIZ_ENTRIES - 1)) != 0) begin : g_bad_entries
    $error("wz_hiz: HIZ_ENTRIES %0d outside 1024 to 4096 or not a power of two", HIZ_ENTRIES);
  end

  if (SEQ_W < 2 || SEQ_W > HIZ_SEQ_W) begin : g_bad_seq
    $error("wz_hiz: SEQ_W %0d outside 2 to %0d", SEQ_W, HIZ_SEQ_W);
  end

  function automatic logic [HIZ_LINE_MAX_W-1:0] line_of(input logic [HIZ_WAY_W-1:0] way,
                                                        input logic [SetW-1:0] set);
    return HIZ_LINE_MAX_W'({way, set});
  endfunction

  // ===========================================================================
  // Line state
  // ===========================================================================

  logic    [         Lines-1:0]              meta_valid_q;
  logic    [         Lines-1:0][   TagW-1:0] meta_tag_q;
  logic    [         Lines-1:0][TagChkW-1:0] meta_tag_check_q;
  logic    [         Lines-1:0][   TagW-1:0] meta_tag_copy_q;
  logic    [         Lines-1:0][TagChkW-1:0] meta_tag_copy_check_q;
  logic    [         Lines-1:0][   TagW-1:0] meta_tag_read;
  logic    [         Lines-1:0]              meta_tag_lost;
  logic    [         Lines-1:0]              meta_dirty_q;
  logic    [         Lines-1:0][  Tiles-1:0] meta_tile_valid_q;
  logic    [         Lines-1:0]              meta_filling_q;
  logic    [         Lines-1:0]              meta_evicting_q;
  logic    [         Lines-1:0]              meta_held_q;
  logic    [         Lines-1:0][   PinW-1:0] meta_pins_q;
  logic    [         Lines-1:0][ TriesW-1:0] meta_fails_q;
  logic    [         Lines-1:0][  Tiles-1:0] meta_poison_q;
  logic    [      SURFACES-1:0]              unreliable_q;
  logic    [      SURFACES-1:0]              lost_all_q;
  logic    [         Tiles-1:0]              lost_fill_poison;

  // ===========================================================================
  // Lookup
  // ===========================================================================

  logic                                    walk_active;
  logic                                    mark_valid;
  wz_tile_ref_t                            mark_tile;
  logic                                    ttab_intake_valid_q;
  logic                                    cache_intake_valid_q;
  logic                                    l1_valid_q;
  logic                                    l2_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the fill fields of the waiting request are read here
  hiz_op_t                                 l2_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [          TagW-1:0]            l2_tag_q;
  logic                                    queue_in_ready;
  logic                                    queue_push;
  hiz_op_t                                 queue_in;
  logic                                    l2_alloc;
  logic                                    l2_refill;
  logic                                    l2_evict;
  logic                                    l2_pin;
  logic                                    l2_drop;
  logic                                    fill_alloc_valid;
  logic                                    fill_alloc_ready;
  logic    [HIZ_LINE_MAX_W-1:0]            fill_alloc_line;
  logic    [  LINE_INDEX_W-1:0]            fill_alloc_line_index;
  logic    [    SURF_IDX_W-1:0]            fill_alloc_surface;
  logic    [    HIZ_SLOT_W-1:0]            fill_alloc_req_slot;
  logic                                    evict_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // line numbers are carried at the width of the largest build
  logic    [HIZ_LINE_MAX_W-1:0]            alloc_line;
  logic    [HIZ_LINE_MAX_W-1:0]            evict_victim;
  /* verilator lint_on UNUSEDSIGNAL */

  // A depth-cache poison request marks every held descriptor of its tile in the cycle it is
  // taken, so the descriptor leaves poisoned even when it was tested before the poisoning
  assign mark_valid = cache_hiz_poison_valid && hiz_cache_poison_ready;
  assign mark_tile  = cache_hiz_poison.tile;

  wz_hiz_lookup #(
      .LINES     (Lines),
      .LINE_TAG_W(TagW),
      .PIN_W     (PinW)
  ) u_lookup (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_all_surface     (front_all_surface),
      .front_hiz_desc_valid  (front_hiz_desc_valid),
      .hiz_front_desc_ready  (hiz_front_desc_ready),
      .front_hiz_desc        (front_hiz_desc),
      .cache_hiz_report_valid(cache_hiz_report_valid),
      .hiz_cache_report_ready(hiz_cache_report_ready),
      .cache_hiz_report      (cache_hiz_report),
      .cache_hiz_poison_valid(cache_hiz_poison_valid),
      .hiz_cache_poison_ready(hiz_cache_poison_ready),
      .cache_hiz_poison      (cache_hiz_poison),
      .ttab_hiz_poison_valid (ttab_hiz_poison_valid),
      .hiz_ttab_poison_ready (hiz_ttab_poison_ready),
      .ttab_hiz_poison       (ttab_hiz_poison),
      .walk_active           (walk_active),
      .mark_valid            (mark_valid),
      .mark_tile             (mark_tile),
      .ttab_intake_valid_q   (ttab_intake_valid_q),
      .cache_intake_valid_q  (cache_intake_valid_q),
      .meta_valid_q          (meta_valid_q),
      .meta_tag_q            (meta_tag_read),
      .meta_dirty_q          (meta_dirty_q),
      .meta_tile_valid_q     (meta_tile_valid_q),
      .meta_filling_q        (meta_filling_q),
      .meta_evicting_q       (meta_evicting_q),
      .meta_held_q           (meta_held_q),
      .meta_pins_q           (meta_pins_q),
      .meta_tag_lost         (meta_tag_lost),
      .queue_in_ready        (queue_in_ready),
      .queue_push            (queue_push),
      .queue_in              (queue_in),
      .fill_alloc_ready      (fill_alloc_ready),
      .evict_in_ready        (evict_in_ready),
      .l1_valid_q            (l1_valid_q),
      .l2_valid_q            (l2_valid_q),
      .l2_op_q               (l2_op_q),
      .l2_tag_q              (l2_tag_q),
      .l2_alloc              (l2_alloc),
      .l2_refill             (l2_refill),
      .l2_evict              (l2_evict),
      .l2_pin                (l2_pin),
      .l2_drop               (l2_drop),
      .alloc_line            (alloc_line),
      .evict_victim          (evict_victim)
  );



  // Evictions wait here for a write-back slot
  logic                            evict_valid;
  logic [      HIZ_LINE_MAX_W-1:0] evict_line;
  logic                            evict_take;
  logic [$clog2(EvictDepth+1)-1:0] evict_count;
  logic                            evict_drop;

  wz_fifo #(
      .WIDTH(HIZ_LINE_MAX_W),
      .DEPTH(EvictDepth)
  ) u_evict_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (l2_evict),
      .fifo_in_ready (evict_in_ready),
      .fifo_in_data  (evict_victim),
      .fifo_out_valid(evict_valid),
      .fifo_out_ready(evict_take),
      .fifo_out_data (evict_line),
      .fifo_count    (evict_count)
  );

  // A victim whose tag was lost after its choice leaves without a write-back, and the lookup
  // then takes it as a clean line
  assign evict_drop = evict_valid && meta_tag_lost[evict_line[LineW-1:0]];

  // ===========================================================================
  // In-order queue in front of the record pipeline
  // ===========================================================================

  logic                               head_valid;
  hiz_op_t                            head;
  logic                               head_take;
  logic                               head_ready;
  logic                               head_refill;
  logic                               queue_valid;
  hiz_op_t                            queue_head;
  logic                               bypass_offer;
  logic                               bypass_take;
  logic    [$clog2(QueueDepth+1)-1:0] queue_count;

  hiz_op_t                            queue_word;
  hiz_queue_key_t                     queue_key;
  logic                               queue_word_fixed;
  logic                               queue_body_lost;
  logic                               queue_key_lost;

  wz_fifo_ram_ecc #(
      .WIDTH($bits(hiz_op_t)),
      .KEY_W($bits(hiz_queue_key_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .fifo_in_valid     (queue_push && !bypass_take),
      .fifo_in_ready     (queue_in_ready),
      .fifo_in_data      (queue_in),
      .fifo_in_key       (queue_key_of(queue_in)),
      .fifo_out_valid    (queue_valid),
      .fifo_out_ready    (head_take && queue_valid),
      .fifo_out_data     (queue_word),
      .fifo_out_key      (queue_key),
      .fifo_out_fixed    (queue_word_fixed),
      .fifo_out_body_lost(queue_body_lost),
      .fifo_out_key_lost (queue_key_lost),
      .fifo_count        (queue_count)
  );

  // A lost body takes its tile, packet and marker fields from the key. A marker is then
  // whole again, and any other operation poisons its tile in the pipeline.
  always_comb begin
    queue_head = queue_word;
    queue_head.queue_fixed = queue_word_fixed || (queue_key_lost && !queue_body_lost);
    queue_head.queue_bad = 1'b0;
    if (queue_body_lost && !queue_key_lost) begin
      queue_head = with_queue_key(queue_word, queue_key);
      queue_head.queue_fixed = (queue_key.kind == OP_MARKER);
      queue_head.queue_bad = (queue_key.kind != OP_MARKER);
    end else if (queue_body_lost) begin
      queue_head.queue_bad = 1'b1;
    end
  end

  // A hit in L2 issues at once when nothing waits ahead of it. An allocation or a refill
  // is never offered, because the tile-valid bits of its line are still the old line's.
  assign bypass_offer = queue_push && (queue_count == '0) && !l2_alloc && !l2_refill;
  assign bypass_take  = bypass_offer && head_take;
  assign head_valid   = queue_valid || bypass_offer;
  assign head         = queue_valid ? queue_head : queue_in;

  // Tile and mark of each queued operation, because the RAM cannot be searched
  logic l2_mark;
  logic queue_head_mark;
  logic head_mark;

  assign l2_mark = op_marked(queue_in, mark_valid, mark_tile);

  wz_hiz_mark_queue #(
      .DEPTH(QueueDepth)
  ) u_queue_marks (
      .clk            (clk),
      .rst_n          (rst_n),
      .mark_valid     (mark_valid),
      .mark_tile      (mark_tile),
      .queue_push     (queue_push && !bypass_take && queue_in_ready),
      .queue_push_desc(queue_in.kind == OP_DESC),
      .queue_push_tile(queue_in.tile),
      .queue_push_mark(queue_in.desc.poisoned || l2_mark),
      .queue_pop      (head_take && queue_valid),
      .head_mark      (queue_head_mark)
  );

  assign head_mark = queue_valid ? queue_head_mark : (queue_in.desc.poisoned || l2_mark);

  logic head_tile_valid;
  logic head_filling;

  assign head_tile_valid = meta_tile_valid_q[head.line[LineW-1:0]][head.slot];
  assign head_filling = meta_filling_q[head.line[LineW-1:0]];
  assign head_ready = head_valid && ((head.kind == OP_MARKER) || (head.kind == OP_REPORT) || head_tile_valid);

  // A line left partly invalid by a fill error is read again for the tiles behind it
  assign head_refill = head_valid && !head_ready && !head_filling && !l2_alloc && !l2_refill && fill_alloc_ready;

  // Fill requests from the lookup first, then from the queue head
  assign fill_alloc_valid = l2_alloc || l2_refill || head_refill;
  assign fill_alloc_line = (l2_alloc || l2_refill) ? queue_in.line : head.line;
  assign fill_alloc_line_index = (l2_alloc || l2_refill) ? l2_op_q.line_index : head.line_index;
  assign fill_alloc_surface = (l2_alloc || l2_refill) ? l2_op_q.tile.surface : head.tile.surface;
  assign fill_alloc_req_slot = (l2_alloc || l2_refill) ? l2_op_q.slot : head.slot;

  // ===========================================================================
  // Fills and write-backs
  // ===========================================================================

  logic                                                fill_install_valid;
  logic         [    HIZ_FILL_W-1:0]                   fill_install_slot;
  logic         [HIZ_LINE_MAX_W-1:0]                   fill_install_line;
  logic         [    SURF_IDX_W-1:0]                   fill_install_surface;
  logic         [  LINE_INDEX_W-1:0]                   fill_install_line_index;
  logic                                                fill_install_take;
  logic         [    HIZ_FILL_W-1:0]                   pipe_fill_slot;
  logic         [    AXI_DATA_W-1:0]                   fill_pipe_data;
  logic         [         Tiles-1:0][             1:0] fill_pipe_states;
  logic                                                fill_pipe_error;
  logic         [         Tiles-1:0]                   fill_pipe_poison;
  logic         [    HIZ_SLOT_W-1:0]                   fill_pipe_req_slot;
  logic         [    SURF_IDX_W-1:0]                   fill_pipe_surface;
  logic         [  LINE_INDEX_W-1:0]                   fill_pipe_line_index;
  logic         [     HIZ_FILLS-1:0]                   fill_busy;
  logic                                                wb_alloc_ready;
  logic         [      HIZ_WB_W-1:0]                   wb_alloc_id;
  logic                                                wb_alloc_take;
  logic         [HIZ_LINE_MAX_W-1:0]                   wb_alloc_line;
  hiz_wb_kind_e                                        wb_alloc_kind;
  logic         [    SURF_IDX_W-1:0]                   wb_alloc_surface;
  logic         [  LINE_INDEX_W-1:0]                   wb_alloc_line_index;
  logic         [               2:0]                   wb_queue_count;
  logic                                                wb_done_valid;
  logic         [HIZ_LINE_MAX_W-1:0]                   wb_done_line;
  hiz_wb_kind_e                                        wb_done_kind;
  logic                                                wb_done_error;
  logic         [       HIZ_WBS-1:0]                   wb_busy;
  logic         [       HIZ_WBS-1:0][  SURF_IDX_W-1:0] wb_surface;
  logic         [       HIZ_WBS-1:0][LINE_INDEX_W-1:0] wb_line_index;
  logic                                                mem_idle;
  logic                                                out_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // each result reads only the fields of its own operation
  hiz_op_t                                             out_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    AXI_DATA_W-1:0]                   out_wb_data;
  logic         [    AXI_STRB_W-1:0]                   out_wb_strb;

  wz_hiz_mem u_mem (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_all_surface      (front_all_surface),
      .fill_alloc_valid       (fill_alloc_valid),
      .fill_alloc_ready       (fill_alloc_ready),
      .fill_alloc_line        (fill_alloc_line),
      .fill_alloc_surface     (fill_alloc_surface),
      .fill_alloc_line_index  (fill_alloc_line_index),
      .fill_alloc_req_slot    (fill_alloc_req_slot),
      .fill_install_valid     (fill_install_valid),
      .fill_install_slot      (fill_install_slot),
      .fill_install_line      (fill_install_line),
      .fill_install_surface   (fill_install_surface),
      .fill_install_line_index(fill_install_line_index),
      .fill_install_take      (fill_install_take),
      .fill_release_valid     (out_valid && out_op.kind == OP_INSTALL),
      .fill_release_slot      (out_op.fill),
      .pipe_fill_slot         (pipe_fill_slot),
      .fill_pipe_data         (fill_pipe_data),
      .fill_pipe_states       (fill_pipe_states),
      .fill_pipe_error        (fill_pipe_error),
      .fill_pipe_poison       (fill_pipe_poison),
      .fill_pipe_req_slot     (fill_pipe_req_slot),
      .fill_pipe_surface      (fill_pipe_surface),
      .fill_pipe_line_index   (fill_pipe_line_index),
      .fill_busy              (fill_busy),
      .wb_alloc_ready         (wb_alloc_ready),
      .wb_alloc_id            (wb_alloc_id),
      .wb_alloc_take          (wb_alloc_take),
      .wb_alloc_line          (wb_alloc_line),
      .wb_alloc_kind          (wb_alloc_kind),
      .wb_alloc_surface       (wb_alloc_surface),
      .wb_alloc_line_index    (wb_alloc_line_index),
      .wb_push_valid          (out_valid && out_op.kind == OP_WB),
      .wb_push_id             (out_op.wb_id),
      .wb_push_data           (out_wb_data),
      .wb_push_strb           (out_wb_strb),
      .wb_queue_count         (wb_queue_count),
      .wb_done_valid          (wb_done_valid),
      .wb_done_line           (wb_done_line),
      .wb_done_kind           (wb_done_kind),
      .wb_done_error          (wb_done_error),
      .wb_busy                (wb_busy),
      .wb_surface             (wb_surface),
      .wb_line_index          (wb_line_index),
      .hiz_ttab_lookup_valid  (hiz_ttab_lookup_valid),
      .ttab_hiz_lookup_ready  (ttab_hiz_lookup_ready),
      .hiz_ttab_lookup        (hiz_ttab_lookup),
      .ttab_hiz_state_valid   (ttab_hiz_state_valid),
      .ttab_hiz_state         (ttab_hiz_state),
      .hiz_mem_rd_valid       (hiz_mem_rd_valid),
      .mem_hiz_rd_ready       (mem_hiz_rd_ready),
      .hiz_mem_rd_req         (hiz_mem_rd_req),
      .mem_hiz_rdata_valid    (mem_hiz_rdata_valid),
      .mem_hiz_rdata          (mem_hiz_rdata),
      .hiz_mem_wr_valid       (hiz_mem_wr_valid),
      .mem_hiz_wr_ready       (mem_hiz_wr_ready),
      .hiz_mem_wr_req         (hiz_mem_wr_req),
      .hiz_mem_wdata_valid    (hiz_mem_wdata_valid),
      .mem_hiz_wdata_ready    (mem_hiz_wdata_ready),
      .hiz_mem_wdata          (hiz_mem_wdata),
      .mem_hiz_wresp_valid    (mem_hiz_wresp_valid),
      .mem_hiz_wresp          (mem_hiz_wresp),
      .mem_idle               (mem_idle)
  );

  // ===========================================================================
  // Flush, surface invalidate and fast-clear walk
  // ===========================================================================

  logic                     walk_issue_valid;
  hiz_op_t                  walk_op;
  logic                     walk_take;
  logic                     walk_inval_now;
  logic    [     LineW-1:0] walk_line_q;
  logic                     walk_idle;
  logic                     clear_whole_q;
  logic    [SURF_IDX_W-1:0] clear_surface;
  logic                     pipeline_empty;
  logic    [           3:0] pipe_count_q;

  assign pipeline_empty = !l1_valid_q && !l2_valid_q && !head_valid && !evict_valid && (pipe_count_q == '0) &&
      (fill_busy == '0);

  wz_hiz_walk #(
      .LINES(Lines),
      .LINE_TAG_W(TagW)
  ) u_walk (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .front_all_surface         (front_all_surface),
      .ctrl_hiz_flush_req        (ctrl_hiz_flush_req),
      .front_hiz_surf_inval_valid(front_hiz_surf_inval_valid),
      .front_hiz_surf_inval_idx  (front_hiz_surf_inval_idx),
      .front_hiz_clear_valid     (front_hiz_clear_valid),
      .hiz_front_clear_ready     (hiz_front_clear_ready),
      .front_hiz_clear           (front_hiz_clear),
      .meta_valid_q              (meta_valid_q & ~meta_tag_lost),
      .meta_tag_q                (meta_tag_read),
      .meta_dirty_q              (meta_dirty_q),
      .meta_tile_valid_q         (meta_tile_valid_q),
      .meta_evicting_q           (meta_evicting_q),
      .pipeline_empty            (pipeline_empty),
      .pipe_count                (pipe_count_q),
      .wb_busy                   (wb_busy),
      .wb_queue_count            (wb_queue_count),
      .wb_alloc_id               (wb_alloc_id),
      .wb_done_valid             (wb_done_valid),
      .wb_done_kind              (wb_done_kind),
      .wb_done_error             (wb_done_error),
      .walk_active               (walk_active),
      .walk_issue_valid          (walk_issue_valid),
      .walk_op                   (walk_op),
      .walk_take                 (walk_take),
      .walk_inval_now            (walk_inval_now),
      .walk_line                 (walk_line_q),
      .walk_idle                 (walk_idle),
      .walk_clear_whole          (clear_whole_q),
      .walk_clear_surface        (clear_surface),
      .hiz_ctrl_flush_done       (hiz_ctrl_flush_done),
      .hiz_front_surf_inval_done (hiz_front_surf_inval_done),
      .hiz_front_clear_done      (hiz_front_clear_done)
  );

  // ===========================================================================
  // Issue into the record pipeline
  // ===========================================================================

  logic                              out_culled;
  logic                              out_dropped;
  logic    [              Tiles-1:0] out_write_mask;
  logic    [              Tiles-1:0] out_poison_mask;
  logic                              out_dirty;
  logic    [              Tiles-1:0] out_installed;
  logic                              out_fault;
  logic    [         HIZ_SLOT_W-1:0] out_fault_slot;
  logic    [              Tiles-1:0] out_fault_mask;
  logic                              out_corrected;
  logic                              out_queue_fault;
  logic                              out_install_error;
  logic                              out_busy;
  logic                              desc_in_ready;
  logic    [ $clog2(OutDepth+1)-1:0] desc_count;
  logic    [$clog2(SideDepth+1)-1:0] fault_count;
  logic    [$clog2(SideDepth+1)-1:0] update_count;
  logic                              side_room;
  logic                              wb_room;
  logic                              issue_valid;
  hiz_op_t                           issue_op;
  logic                              install_go;
  logic                              evict_go;
  logic                              walk_go;
  logic                              head_go;

  // Every operation in flight is sure of a place in the queues behind the pipeline
  assign side_room = (4'(fault_count) + pipe_count_q < 4'(SideDepth)) &&
      (4'(update_count) + pipe_count_q < 4'(SideDepth));
  assign wb_room = wb_alloc_ready && (4'(wb_queue_count) + pipe_count_q < 4'd4);

  assign install_go = side_room && fill_install_valid;
  assign evict_go = side_room && !install_go && evict_valid && !evict_drop && wb_room;
  assign walk_go    = side_room && !install_go && !evict_go && walk_issue_valid &&
      (walk_op.kind != OP_WB || wb_room);
  assign head_go    = side_room && !install_go && !evict_go && !walk_go && head_ready &&
      (4'(desc_count) + pipe_count_q < 4'(OutDepth));

  assign fill_install_take = install_go;
  assign evict_take = evict_go || evict_drop;
  assign walk_take = walk_go;
  assign head_take = head_go;
  assign wb_alloc_take = evict_go || (walk_go && walk_op.kind == OP_WB);
  assign wb_alloc_line = evict_go ? evict_line : walk_op.line;
  assign wb_alloc_kind = evict_go ? WB_EVICT : walk_op.wb_kind;
  assign wb_alloc_surface = meta_tag_read[wb_alloc_line[LineW-1:0]][TagW-1:TagW-SURF_IDX_W];
  assign wb_alloc_line_index = {
    meta_tag_read[wb_alloc_line[LineW-1:0]][TagW-SURF_IDX_W-1:0], wb_alloc_line[SetW-1:0]
  };

  always_comb begin
    issue_op = head;
    if (head.kind == OP_DESC) begin
      issue_op.desc.poisoned = head_mark || lost_all_q[head.tile.surface];
    end
    if (install_go) begin
      issue_op              = '0;
      issue_op.kind         = OP_INSTALL;
      issue_op.line         = fill_install_line;
      issue_op.fill         = fill_install_slot;
      issue_op.tile.surface = fill_install_surface;
      issue_op.line_index   = fill_install_line_index;
    end else if (evict_go) begin
      issue_op              = '0;
      issue_op.kind         = OP_WB;
      issue_op.wb_kind      = WB_EVICT;
      issue_op.line         = evict_line;
      issue_op.wb_id        = wb_alloc_id;
      issue_op.tile.surface = wb_alloc_surface;
      issue_op.line_index   = wb_alloc_line_index;
    end else if (walk_go) begin
      issue_op = walk_op;
    end
  end

  assign issue_valid = install_go || evict_go || walk_go || head_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_count_q <= '0;
    end else begin
      pipe_count_q <= pipe_count_q + 4'(issue_valid) - 4'(out_valid);
    end
  end

  logic         pipe_peek_valid;
  wz_tile_ref_t pipe_peek;
  logic         [SURFACES-1:0] pend_drop_q;

  /* verilator lint_off UNUSEDSIGNAL */  // line numbers are carried at the width of the largest build
  logic [HIZ_LINE_MAX_W-1:0] pipe_meta_line;
  /* verilator lint_on UNUSEDSIGNAL */

  wz_hiz_pipe #(
      .LINES(Lines),
      .SEQ_W(SEQ_W)
  ) u_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_all_draw_state  (front_all_draw_state),
      .front_all_surface     (front_all_surface),
      .pipe_unreliable       (unreliable_q),
      .pipe_pend_drop        (pend_drop_q),
      .ctrl_all_abort_discard(ctrl_all_abort_discard),
      .pipe_in_valid         (issue_valid),
      .pipe_in_op            (issue_op),
      .mark_valid            (mark_valid),
      .mark_tile             (mark_tile),
      .pipe_range            (front_hiz_range),
      .pipe_range_pop        (hiz_front_range_pop),
      .pipe_meta_line        (pipe_meta_line),
      .meta_pipe_tile_valid  (meta_tile_valid_q[pipe_meta_line[LineW-1:0]]),
      .pipe_fill_slot        (pipe_fill_slot),
      .fill_pipe_data        (fill_pipe_data),
      .fill_pipe_states      (fill_pipe_states),
      .fill_pipe_error       (fill_pipe_error),
      .fill_pipe_poison      (fill_pipe_poison | lost_fill_poison),
      .fill_pipe_req_slot    (fill_pipe_req_slot),
      .out_valid             (out_valid),
      .out_op                (out_op),
      .out_culled            (out_culled),
      .out_dropped           (out_dropped),
      .out_write_mask        (out_write_mask),
      .out_poison_mask       (out_poison_mask),
      .out_dirty             (out_dirty),
      .out_installed         (out_installed),
      .out_wb_data           (out_wb_data),
      .out_wb_strb           (out_wb_strb),
      .out_fault             (out_fault),
      .out_fault_slot        (out_fault_slot),
      .out_fault_mask        (out_fault_mask),
      .out_corrected         (out_corrected),
      .out_queue_fault       (out_queue_fault),
      .out_install_error     (out_install_error),
      .out_busy              (out_busy),
      .out_peek_valid        (pipe_peek_valid),
      .out_peek              (pipe_peek),
      .out_writer_count      (hiz_cache_writer_count)
  );


  // ===========================================================================
  // Results: descriptors, culls and counters
  // ===========================================================================

  logic     out_desc_push;
  logic     desc_queue_valid;
  wz_desc_t desc_queued;
  logic     desc_bypass;

  // A packet tested during a discard abort is dropped before it takes a tag, and released as a cull
  assign out_desc_push = out_valid && ((out_op.kind == OP_MARKER) ||
      (out_op.kind == OP_DESC && !out_culled && !out_dropped));

  wz_fifo #(
      .WIDTH($bits(wz_desc_t)),
      .DEPTH(OutDepth)
  ) u_desc_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (out_desc_push && !(desc_bypass && cache_hiz_desc_ready)),
      .fifo_in_ready (desc_in_ready),
      .fifo_in_data  (out_op.desc),
      .fifo_out_valid(desc_queue_valid),
      .fifo_out_ready(cache_hiz_desc_ready && desc_queue_valid),
      .fifo_out_data (desc_queued),
      .fifo_count    (desc_count)
  );

  // Marks of the queued descriptors
  logic     out_mark;
  logic     desc_head_mark;
  wz_desc_t desc_head;

  assign out_mark = op_marked(out_op, mark_valid, mark_tile);

  // A head taken in the cycle of a request leaves unmarked, because the depth cache still holds
  // the tile's poisoned tag in that cycle
  wz_hiz_mark_queue #(
      .DEPTH    (OutDepth),
      .HEAD_LIVE(1'b0)
  ) u_desc_marks (
      .clk            (clk),
      .rst_n          (rst_n),
      .mark_valid     (mark_valid),
      .mark_tile      (mark_tile),
      .queue_push     (out_desc_push && !(desc_bypass && cache_hiz_desc_ready) && desc_in_ready),
      .queue_push_desc(out_op.kind == OP_DESC),
      .queue_push_tile(out_op.tile),
      .queue_push_mark(out_mark),
      .queue_pop      (cache_hiz_desc_ready && desc_queue_valid),
      .head_mark      (desc_head_mark)
  );

  // A marked descriptor leaves poisoned, with no direct range, no acceptance and no provisional cull
  always_comb begin
    desc_head = desc_queued;
    if (desc_head_mark) begin
      desc_head.poisoned      = 1'b1;
      desc_head.hiz_accept    = 1'b0;
      desc_head.cull_pending  = 1'b0;
      desc_head.direct_update = 1'b0;
      desc_head.direct_lo     = '0;
      desc_head.direct_hi     = '0;
    end
  end

  // The empty queue is passed, and a descriptor the depth cache does not take is queued
  assign desc_bypass              = out_desc_push && !desc_queue_valid;
  assign hiz_cache_desc_valid     = desc_queue_valid || desc_bypass;
  assign hiz_cache_desc           = desc_queue_valid ? desc_head : out_op.desc;

  // The depth cache compares the tile of S3 a cycle ahead, for the direct offer from S4
  assign hiz_cache_desc_direct    = desc_bypass && (out_op.kind == OP_DESC);
  assign hiz_cache_peek_valid     = pipe_peek_valid;
  assign hiz_cache_peek           = pipe_peek;

  assign hiz_front_cull_valid     = out_valid && (out_culled || out_dropped);
  assign hiz_front_cull_store_idx = out_op.desc.store_idx;
  assign hiz_front_cull_draw      = out_op.desc.draw_idx;
  assign hiz_ctrl_culled_tile     = out_valid && out_culled;
  assign hiz_ctrl_culled_samples  = (out_valid && out_culled) ? out_op.desc.sample_count : '0;
  assign hiz_ctrl_accepted_tile   = hiz_cache_desc_valid && cache_hiz_desc_ready && !hiz_cache_desc.is_marker &&
      hiz_cache_desc.hiz_accept;

  // ===========================================================================
  // Fault records and tile states for poisoned tiles
  // ===========================================================================

  // A write-back can find several uncorrectable records, so a note holds a mask of the tiles
  // of its line and gives one record and one tile-state update per tile
  logic                            fault_push;
  logic                            fault_in_ready;
  logic         [TILE_INDEX_W-1:0] fault_index;
  /* verilator lint_off UNUSEDSIGNAL */  // the record takes the HiZ base of the surface entry
  wz_surface_t                     fault_surface;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_tile_ref_t                    fault_tile;
  logic                            update_push;
  logic                            update_in_ready;
  wz_tile_ref_t                    update_tile;
  /* verilator lint_off UNUSEDSIGNAL */  // a tile-state update names no draw and needs no base
  logic         [TILE_INDEX_W-1:0] update_index;
  wz_surface_t                     update_surface;
  logic         [  DRAW_IDX_W-1:0] update_draw_idx;
  logic                            update_queue;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            fault_queue;
  logic                            note_fault_valid;
  logic                            note_fault_ready;
  logic         [  DRAW_IDX_W-1:0] note_fault_draw_idx;
  logic                            tag_fault_q;
  logic                            tag_fault_sel;
  logic                            tag_fault_take;

  assign fault_push  = out_valid && out_fault;
  assign update_push = out_valid && (out_fault || out_install_error);

  wz_hiz_notes #(
      .DEPTH(SideDepth)
  ) u_fault_notes (
      .clk               (clk),
      .rst_n             (rst_n),
      .front_all_surface (front_all_surface),
      .note_in_valid     (fault_push),
      .note_in_ready     (fault_in_ready),
      .note_in_surface   (out_op.tile.surface),
      .note_in_line_index(out_op.line_index),
      .note_in_mask      (out_fault_mask),
      .note_in_draw_idx  ((out_op.kind == OP_DESC) ? out_op.desc.draw_idx : '0),
      .note_in_queue     (out_queue_fault),
      .note_count        (fault_count),
      .note_out_valid    (note_fault_valid),
      .note_out_ready    (note_fault_ready),
      .note_out_index    (fault_index),
      .note_out_tile     (fault_tile),
      .note_out_surface  (fault_surface),
      .note_out_draw_idx (note_fault_draw_idx),
      .note_out_queue    (fault_queue)
  );

  // A lost line tag names no tile, so its record goes out with every field at 0 once no tile
  // record waits. A record on offer stays until taken.
  logic tag_fault_offer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_fault_offer_q <= 1'b0;
    end else begin
      tag_fault_offer_q <= tag_fault_sel && !ctrl_hiz_fault_ready;
    end
  end

  assign tag_fault_sel = tag_fault_q && (!note_fault_valid || tag_fault_offer_q);
  assign tag_fault_take = tag_fault_sel && ctrl_hiz_fault_ready;
  assign note_fault_ready = ctrl_hiz_fault_ready && !tag_fault_sel;
  assign hiz_ctrl_fault_valid = note_fault_valid || tag_fault_q;

  always_comb begin
    hiz_ctrl_fault          = '0;
    hiz_ctrl_fault.cause    = FAULT_ECC_TAG;
    if (!tag_fault_sel) begin
      hiz_ctrl_fault.cause    = fault_queue ? FAULT_ECC_STORE : FAULT_ECC_HIZ;
      hiz_ctrl_fault.addr     = fault_surface.hiz_base + {14'd0, fault_index, 2'b00};
      hiz_ctrl_fault.surface  = fault_tile.surface;
      hiz_ctrl_fault.tile_x   = fault_tile.tile_x;
      hiz_ctrl_fault.tile_y   = fault_tile.tile_y;
      hiz_ctrl_fault.draw_idx = note_fault_draw_idx;
    end
  end

  wz_hiz_notes #(
      .DEPTH(SideDepth)
  ) u_update_notes (
      .clk               (clk),
      .rst_n             (rst_n),
      .front_all_surface (front_all_surface),
      .note_in_valid     (update_push),
      .note_in_ready     (update_in_ready),
      .note_in_surface   (out_op.tile.surface),
      .note_in_line_index(out_op.line_index),
      .note_in_mask      (out_fault ? out_fault_mask : (Tiles'(1) << out_op.slot)),
      .note_in_draw_idx  ('0),
      .note_in_queue     (1'b0),
      .note_count        (update_count),
      .note_out_valid    (hiz_ttab_update_valid),
      .note_out_ready    (ttab_hiz_update_ready),
      .note_out_index    (update_index),
      .note_out_tile     (update_tile),
      .note_out_surface  (update_surface),
      .note_out_draw_idx (update_draw_idx),
      .note_out_queue    (update_queue)
  );

  assign hiz_ttab_update.surface = update_tile.surface;
  assign hiz_ttab_update.tile_x  = update_tile.tile_x;
  assign hiz_ttab_update.tile_y  = update_tile.tile_y;
  assign hiz_ttab_update.state   = TSTATE_RAW;

  // ===========================================================================
  // Line state updates
  // ===========================================================================

  logic [HIZ_LINE_MAX_W-1:0] pin_line;
  logic                      out_pinned;
  logic                      out_releases_pin;

  assign pin_line = queue_in.line;
  assign out_releases_pin = out_valid && (out_op.kind == OP_DESC || out_op.kind == OP_POISON ||
                                          out_op.kind == OP_REPORT);
  assign out_pinned = l2_pin && (pin_line == wb_done_line);

  logic            pin_same_line;
  logic            pin_up;
  logic            pin_down;
  logic [PinW-1:0] pin_up_count;
  logic [PinW-1:0] pin_down_count;

  assign pin_same_line  = (pin_line[LineW-1:0] == out_op.line[LineW-1:0]);
  assign pin_up         = l2_pin && !(out_releases_pin && pin_same_line);
  assign pin_down       = out_releases_pin && !(l2_pin && pin_same_line);
  assign pin_up_count   = meta_pins_q[pin_line[LineW-1:0]] + PinW'(1);
  assign pin_down_count = meta_pins_q[out_op.line[LineW-1:0]] - PinW'(1);

  // A line whose write fails the last try in a row is dropped, unless a commit writes it, which
  // drops its own lines. Memory then holds older records, so the surface is marked.
  logic                  wb_fail_last;
  logic                  wb_drop;
  logic [SURF_IDX_W-1:0] wb_drop_surface;

  assign wb_fail_last = meta_fails_q[wb_done_line[LineW-1:0]] == TriesW'(HIZ_INVAL_TRIES - 1);
  assign wb_drop = wb_done_valid && wb_done_error && (wb_done_kind != WB_INVAL) && wb_fail_last &&
      (meta_pins_q[wb_done_line[LineW-1:0]] == '0) && !out_pinned;
  assign wb_drop_surface = meta_tag_read[wb_done_line[LineW-1:0]][TagW-1-:SURF_IDX_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q      <= '0;
      meta_dirty_q      <= '0;
      meta_tile_valid_q <= '0;
      meta_filling_q    <= '0;
      meta_evicting_q   <= '0;
      meta_held_q       <= '0;
      meta_pins_q       <= '0;
      meta_fails_q      <= '0;
      meta_poison_q     <= '0;
    end else begin
      // Allocation and fills
      if (l2_alloc) begin
        meta_valid_q[alloc_line[LineW-1:0]]      <= 1'b1;
        meta_dirty_q[alloc_line[LineW-1:0]]      <= 1'b0;
        meta_tile_valid_q[alloc_line[LineW-1:0]] <= '0;
        meta_held_q[alloc_line[LineW-1:0]]       <= 1'b0;
        meta_fails_q[alloc_line[LineW-1:0]]      <= '0;
      end
      if (out_valid && out_write_mask != '0) begin
        meta_poison_q[out_op.line[LineW-1:0]] <= (meta_poison_q[out_op.line[LineW-1:0]] & ~out_write_mask) |
            out_poison_mask;
      end
      if (l2_alloc) begin
        meta_poison_q[alloc_line[LineW-1:0]] <= '0;
      end
      if (fill_alloc_valid && fill_alloc_ready) begin
        meta_filling_q[fill_alloc_line[LineW-1:0]] <= 1'b1;
      end
      if (l2_evict) begin
        meta_evicting_q[evict_victim[LineW-1:0]] <= 1'b1;
      end
      if (walk_go && walk_op.kind == OP_WB) begin
        meta_evicting_q[walk_op.line[LineW-1:0]] <= 1'b1;
      end
      if (walk_inval_now) begin
        meta_valid_q[walk_line_q] <= 1'b0;
        meta_held_q[walk_line_q]  <= 1'b0;
      end
      if (evict_drop) begin
        meta_evicting_q[evict_line[LineW-1:0]] <= 1'b0;
      end

      // Pins, one line up and one down, which cancel on the same line
      if (pin_up) begin
        meta_pins_q[pin_line[LineW-1:0]] <= pin_up_count;
      end
      if (pin_down) begin
        meta_pins_q[out_op.line[LineW-1:0]] <= pin_down_count;
      end

      // Pipeline results
      if (out_valid) begin
        if (out_op.kind == OP_WB) begin
          meta_dirty_q[out_op.line[LineW-1:0]] <= 1'b0;
        end else if (out_dirty) begin
          meta_dirty_q[out_op.line[LineW-1:0]] <= 1'b1;
        end
        if (out_op.kind == OP_INSTALL) begin
          meta_tile_valid_q[out_op.line[LineW-1:0]] <= meta_tile_valid_q[out_op.line[LineW-1:0]] | out_installed;
          meta_filling_q[out_op.line[LineW-1:0]] <= 1'b0;
        end
      end

      // Write responses: a line written again or pinned since its read stays. An error keeps
      // the line, because memory holds an older record, and a later write-back writes it again.
      if (wb_done_valid) begin
        meta_evicting_q[wb_done_line[LineW-1:0]] <= 1'b0;
        meta_held_q[wb_done_line[LineW-1:0]] <= wb_done_error && !wb_drop;
        if (!wb_done_error || wb_drop) begin
          meta_fails_q[wb_done_line[LineW-1:0]] <= '0;
        end else if (!wb_fail_last) begin
          meta_fails_q[wb_done_line[LineW-1:0]] <= meta_fails_q[wb_done_line[LineW-1:0]] + 1'b1;
        end
        if (wb_drop) begin
          meta_valid_q[wb_done_line[LineW-1:0]] <= 1'b0;
          meta_dirty_q[wb_done_line[LineW-1:0]] <= 1'b0;
        end else if (wb_done_error) begin
          meta_dirty_q[wb_done_line[LineW-1:0]] <= 1'b1;
        end else if (wb_done_kind == WB_INVAL || (wb_done_kind == WB_EVICT &&
                     !meta_dirty_q[wb_done_line[LineW-1:0]] && meta_pins_q[wb_done_line[LineW-1:0]] == '0 &&
                     !out_pinned && !(out_valid && out_dirty && out_op.line == wb_done_line))) begin
          meta_valid_q[wb_done_line[LineW-1:0]] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Line tags
  // ===========================================================================

  // Each copy carries its own SECDED code, and the second copy is held complemented so that
  // synthesis keeps both. Readers take the first copy unless it is uncorrectable.
  logic [Lines-1:0][TagW-1:0] tag_main_fixed;
  logic [Lines-1:0][TagW-1:0] tag_copy_fixed;
  logic [Lines-1:0]           tag_main_single;
  logic [Lines-1:0]           tag_main_double;
  logic [Lines-1:0]           tag_copy_single;
  logic [Lines-1:0]           tag_copy_double;
  logic [Lines-1:0]           tag_error;

  for (genvar l = 0; l < Lines; l++) begin : g_tag_decode
    wz_secded_dec #(
        .DATA_W(TagW)
    ) u_main_decode (
        .dec_data      (meta_tag_q[l]),
        .dec_check     (meta_tag_check_q[l]),
        .dec_data_fixed(tag_main_fixed[l]),
        .dec_single    (tag_main_single[l]),
        .dec_double    (tag_main_double[l])
    );

    wz_secded_dec #(
        .DATA_W(TagW)
    ) u_copy_decode (
        .dec_data      (meta_tag_copy_q[l]),
        .dec_check     (meta_tag_copy_check_q[l]),
        .dec_data_fixed(tag_copy_fixed[l]),
        .dec_single    (tag_copy_single[l]),
        .dec_double    (tag_copy_double[l])
    );

    assign meta_tag_read[l] = tag_main_double[l] ? ~tag_copy_fixed[l] : tag_main_fixed[l];
    assign tag_error[l] = tag_main_single[l] || tag_main_double[l] || tag_copy_single[l] || tag_copy_double[l];

    // No identity can be trusted when both copies fail, or when both decode and disagree
    assign meta_tag_lost[l] = meta_valid_q[l] && ((tag_main_double[l] && tag_copy_double[l]) ||
                                                  (!tag_main_double[l] && !tag_copy_double[l] &&
                                                   tag_main_fixed[l] != ~tag_copy_fixed[l]));
  end

  // Repair of one line per cycle, the line just looked up or else the next line in turn
  logic [LineW-1:0] tag_scrub_ptr_q;
  logic [LineW-1:0] tag_check_line;
  logic             tag_check_fixable;
  logic             tag_fix_valid_q;
  logic [LineW-1:0] tag_fix_line_q;
  logic [ TagW-1:0] tag_fix_value_q;
  logic             tag_fix_cancel;
  logic             tag_fix_write;

  assign tag_check_line = queue_push ? queue_in.line[LineW-1:0] : tag_scrub_ptr_q;
  assign tag_check_fixable = meta_valid_q[tag_check_line] && tag_error[tag_check_line] &&
      !meta_tag_lost[tag_check_line] && !(l2_alloc && alloc_line[LineW-1:0] == tag_check_line);

  // A repair rewrites both copies. It waits for a cycle with no corrected record, so that each
  // is counted, and for a cycle with no allocation, which shares the encoders.
  assign tag_fix_cancel = l2_alloc && alloc_line[LineW-1:0] == tag_fix_line_q;
  assign tag_fix_write = tag_fix_valid_q && !l2_alloc && !(out_valid && out_corrected);
  assign hiz_ctrl_ecc_corrected = (out_valid && out_corrected) || tag_fix_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_scrub_ptr_q <= '0;
      tag_fix_valid_q <= 1'b0;
      tag_fix_line_q  <= '0;
      tag_fix_value_q <= '0;
    end else begin
      if (!queue_push) begin
        tag_scrub_ptr_q <= tag_scrub_ptr_q + LineW'(1);
      end
      if (tag_fix_valid_q) begin
        if (tag_fix_write || tag_fix_cancel) begin
          tag_fix_valid_q <= 1'b0;
        end
      end else if (tag_check_fixable) begin
        tag_fix_valid_q <= 1'b1;
        tag_fix_line_q  <= tag_check_line;
        tag_fix_value_q <= meta_tag_read[tag_check_line];
      end
    end
  end

  // Lost lines: one record for each line found, and every surface marked HiZ-unreliable
  logic [Lines-1:0] tag_lost_seen_q;
  logic             tag_lost_new;

  assign tag_lost_new = (meta_tag_lost & ~tag_lost_seen_q) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_lost_seen_q <= '0;
      tag_fault_q     <= 1'b0;
    end else begin
      tag_lost_seen_q <= meta_tag_lost;
      if (tag_lost_new) begin
        tag_fault_q <= 1'b1;
      end else if (tag_fault_take) begin
        tag_fault_q <= 1'b0;
      end
    end
  end

  // Tag writes, from an allocation or a repair
  logic [   TagW-1:0] tag_store;
  logic [  LineW-1:0] tag_store_line;
  logic [TagChkW-1:0] tag_store_check;
  logic [TagChkW-1:0] tag_store_copy_check;

  assign tag_store = l2_alloc ? l2_tag_q : tag_fix_value_q;
  assign tag_store_line = l2_alloc ? alloc_line[LineW-1:0] : tag_fix_line_q;

  wz_secded_enc #(
      .DATA_W(TagW)
  ) u_tag_encode (
      .enc_data (tag_store),
      .enc_check(tag_store_check)
  );

  wz_secded_enc #(
      .DATA_W(TagW)
  ) u_tag_copy_encode (
      .enc_data (~tag_store),
      .enc_check(tag_store_copy_check)
  );

  // Tags are read only where the line is valid
  (* keep *)
  always_ff @(posedge clk) begin
    if (l2_alloc || tag_fix_write) begin
      meta_tag_q[tag_store_line]            <= tag_store;
      meta_tag_check_q[tag_store_line]      <= tag_store_check;
      meta_tag_copy_q[tag_store_line]       <= ~tag_store;
      meta_tag_copy_check_q[tag_store_line] <= tag_store_copy_check;
    end
  end

  // ===========================================================================
  // HiZ-unreliable surfaces
  // ===========================================================================

  logic [SURFACES-1:0] unreliable_mark;
  logic [SURFACES-1:0] unreliable_clear;

  always_comb begin
    unreliable_mark = ttab_hiz_unreliable_mark;
    if (wb_drop) begin
      unreliable_mark[wb_drop_surface] = 1'b1;
    end
  end

  assign unreliable_clear = (hiz_front_clear_done && clear_whole_q) ? (SURFACES'(1) << clear_surface) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreliable_q <= '0;
    end else if (ctrl_hiz_abort_mark || tag_lost_new) begin
      unreliable_q <= '1;
    end else begin
      unreliable_q <= (unreliable_q & ~unreliable_clear) | unreliable_mark;
    end
  end

  // Surfaces whose provisional ranges are given up: HiZ-unreliable, cleared, invalidated or aborted
  logic [SURFACES-1:0] pend_drop;

  always_comb begin
    pend_drop = unreliable_q | unreliable_mark;
    if (ctrl_all_abort_discard || ctrl_hiz_abort_mark || tag_lost_new) begin
      pend_drop = '1;
    end
    if (front_hiz_clear_valid && hiz_front_clear_ready) begin
      pend_drop[front_hiz_clear.surface] = 1'b1;
    end
    if (front_hiz_surf_inval_valid) begin
      pend_drop[front_hiz_surf_inval_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_drop_q <= '0;
    end else begin
      pend_drop_q <= pend_drop;
    end
  end

  // ===========================================================================
  // Poison codes of dropped lines
  // ===========================================================================

  wz_hiz_lost #(
      .DEPTH(LostDepth)
  ) u_lost (
      .clk              (clk),
      .rst_n            (rst_n),
      .front_all_surface(front_all_surface),
      .drop_valid       (wb_drop),
      .drop_surface     (wb_drop_surface),
      .drop_line_index  ({meta_tag_read[wb_done_line[LineW-1:0]][TagW-SURF_IDX_W-1:0], wb_done_line[SetW-1:0]}),
      .drop_poison      (meta_poison_q[wb_done_line[LineW-1:0]]),
      .clear_take       (front_hiz_clear_valid && hiz_front_clear_ready),
      .clear_cmd        (front_hiz_clear),
      .clear_done       (hiz_front_clear_done),
      .inval_take       (front_hiz_surf_inval_valid),
      .inval_idx        (front_hiz_surf_inval_idx),
      .inval_done       (hiz_front_surf_inval_done),
      .fill_surface     (fill_pipe_surface),
      .fill_line_index  (fill_pipe_line_index),
      .fill_poison      (lost_fill_poison),
      .lost_all_q       (lost_all_q)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================

  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= pipeline_empty && !out_busy && mem_idle && (desc_count == '0) && (fault_count == '0) &&
          (update_count == '0) && walk_idle && !tag_fault_q && !ttab_intake_valid_q && !cache_intake_valid_q;
    end
  end

  assign hiz_ctrl_idle = idle_q;

  // The issue stage reserves room in the queues behind the pipeline, which the checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_signals;
  assign unused_signals = desc_in_ready || fault_in_ready || update_in_ready || (queue_count != '0) ||
      (evict_count != '0) || l2_drop || (wb_busy != '0) || (wb_surface != '0) ||
      (wb_line_index != '0) || (out_fault_slot != '0);
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS

  // Testbench access by hierarchical call. Copy 1 is stored inverted.
  function automatic void inject_tag_error(input int unsigned copy, input int unsigned line,
                                           input logic [31:0] flip_mask);
    if (line >= Lines) begin
      $error("%m: inject_tag_error line %0d outside %0d lines", line, Lines);
    end else if (copy == 0) begin
      meta_tag_q[line] = meta_tag_q[line] ^ TagW'(flip_mask);
    end else begin
      meta_tag_copy_q[line] = meta_tag_copy_q[line] ^ TagW'(flip_mask);
    end
  endfunction

  // Valid line that holds a tile's record, or -1
  function automatic int line_of_tile(input int unsigned surface, input logic [TILE_COORD_W-1:0] tile_x,
                                      input logic [TILE_COORD_W-1:0] tile_y);
    logic [LINE_INDEX_W-1:0] line_index;
    logic [TagW-1:0] tag;
    int line;
    line_index = LINE_INDEX_W'(tile_index(tile_x, tile_y, front_all_surface[surface].tiles_x_log2,
                                          front_all_surface[surface].tiles_y_log2) >> HIZ_SLOT_W);
    tag = {SURF_IDX_W'(surface), line_index[LINE_INDEX_W-1:SetW]};
    for (int w = 0; w < HIZ_WAYS; w++) begin
      line = int'(line_of(HIZ_WAY_W'(w), line_index[SetW-1:0]));
      if (meta_valid_q[line] && meta_tag_read[line] == tag) return line;
    end
    return -1;
  endfunction

`endif

endmodule
