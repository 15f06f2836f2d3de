// =============================================================================
// wz_tile_table.sv : Tile-state cache with SECDED per tile
// =============================================================================

module wz_tile_table
  import wz_pkg::*;
  import wz_ttab_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // the tile table is the same size in every build
    parameter int unsigned DCACHE_KB      = DCACHE_KB_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    // Depth-cache requests leave in arrival order while the depth cache matches answers in order
    parameter bit          CACHE_IN_ORDER = 1'b1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  wz_surface_t         [  SURFACES-1:0] front_all_surface,
    input  logic                                 cache_ttab_lookup_valid,
    output logic                                 ttab_cache_lookup_ready,
    input  wz_ttab_lookup_t                      cache_ttab_lookup,
    output logic                                 ttab_cache_state_valid,
    output wz_ttab_state_t                       ttab_cache_state,
    input  logic                                 cache_ttab_update_valid,
    output logic                                 ttab_cache_update_ready,
    input  wz_ttab_update_t                      cache_ttab_update,
    input  logic                                 hiz_ttab_lookup_valid,
    output logic                                 ttab_hiz_lookup_ready,
    input  wz_hiz_ttab_lookup_t                  hiz_ttab_lookup,
    output logic                                 ttab_hiz_state_valid,
    output wz_hiz_ttab_state_t                   ttab_hiz_state,
    input  logic                                 hiz_ttab_update_valid,
    output logic                                 ttab_hiz_update_ready,
    input  wz_ttab_update_t                      hiz_ttab_update,
    output logic                                 ttab_hiz_poison_valid,
    input  logic                                 hiz_ttab_poison_ready,
    output wz_hiz_poison_t                       ttab_hiz_poison,
    output logic                                 ttab_mem_rd_valid,
    input  logic                                 mem_ttab_rd_ready,
    output wz_mem_req_t                          ttab_mem_rd_req,
    input  logic                                 mem_ttab_rdata_valid,
    input  wz_mem_rdata_t                        mem_ttab_rdata,
    output logic                                 ttab_mem_wr_valid,
    input  logic                                 mem_ttab_wr_ready,
    output wz_mem_req_t                          ttab_mem_wr_req,
    output logic                                 ttab_mem_wdata_valid,
    input  logic                                 mem_ttab_wdata_ready,
    output wz_mem_wdata_t                        ttab_mem_wdata,
    input  logic                                 mem_ttab_wresp_valid,
    input  wz_mem_wresp_t                        mem_ttab_wresp,
    input  logic                                 ctrl_ttab_flush_req,
    output logic                                 ttab_ctrl_flush_done,
    input  logic                                 front_ttab_surf_inval_valid,
    input  logic                [SURF_IDX_W-1:0] front_ttab_surf_inval_idx,
    output logic                                 ttab_front_surf_inval_done,
    input  logic                                 front_ttab_clear_valid,
    output logic                                 ttab_front_clear_ready,
    input  wz_clear_cmd_t                        front_ttab_clear,
    output logic                                 ttab_front_clear_done,
    output logic                                 ttab_ctrl_fault_valid,
    input  logic                                 ctrl_ttab_fault_ready,
    output wz_fault_rec_t                        ttab_ctrl_fault,
    output logic                                 ttab_ctrl_ecc_corrected,
    output logic                                 ttab_ctrl_idle
);

  // ===========================================================================
  // Line state
  // ===========================================================================

  ttab_line_state_e [  TTAB_LINES-1:0]                   line_state_q;
  logic             [  TTAB_LINES-1:0][  SURF_IDX_W-1:0] line_surface_q;
  logic             [  TTAB_LINES-1:0][TTAB_BLOCK_W-1:0] line_block_q;
  logic             [  TTAB_LINES-1:0]                   line_dirty_q;
  logic             [  TTAB_LINES-1:0]                   line_pinned_q;
  logic             [  TTAB_LINES-1:0]                   line_poison_q;
  logic             [  TTAB_LINES-1:0][             5:0] line_poison_tile_q;
  wz_tile_state_e   [  TTAB_LINES-1:0]                   line_poison_state_q;

  // ===========================================================================
  // Request choice and tile index
  // ===========================================================================

  logic                                                  clear_req_valid;
  logic                                                  clear_req_ready;
  ttab_request_t                                         clear_req;
  logic                                                  s1_valid_q;
  ttab_request_t                                         s1_request_q;
  logic             [TTAB_BLOCK_W-1:0]                   s1_block_q;
  logic             [             5:0]                   s1_tile_q;
  logic                                                  s1_ready;
  logic                                                  input_idle;

  wz_ttab_input u_input (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_all_surface      (front_all_surface),
      .clear_req_valid        (clear_req_valid),
      .clear_req_ready        (clear_req_ready),
      .clear_req              (clear_req),
      .cache_ttab_lookup_valid(cache_ttab_lookup_valid),
      .ttab_cache_lookup_ready(ttab_cache_lookup_ready),
      .cache_ttab_lookup      (cache_ttab_lookup),
      .cache_ttab_update_valid(cache_ttab_update_valid),
      .ttab_cache_update_ready(ttab_cache_update_ready),
      .cache_ttab_update      (cache_ttab_update),
      .hiz_ttab_lookup_valid  (hiz_ttab_lookup_valid),
      .ttab_hiz_lookup_ready  (ttab_hiz_lookup_ready),
      .hiz_ttab_lookup        (hiz_ttab_lookup),
      .hiz_ttab_update_valid  (hiz_ttab_update_valid),
      .ttab_hiz_update_ready  (ttab_hiz_update_ready),
      .hiz_ttab_update        (hiz_ttab_update),
      .s1_valid_q             (s1_valid_q),
      .s1_request_q           (s1_request_q),
      .s1_block_q             (s1_block_q),
      .s1_tile_q              (s1_tile_q),
      .s1_ready               (s1_ready),
      .input_idle             (input_idle)
  );

  // ===========================================================================
  // Request stage and parked requests
  // ===========================================================================

  logic                                                  s2_valid_q;
  ttab_request_t                                         s2_request_q;
  logic          [   TTAB_BLOCK_W-1:0]                   s2_block_q;
  logic          [                5:0]                   s2_tile_q;
  logic                                                  s2_replay_q;
  logic                                                  s2_advance;
  logic                                                  s2_park;
  logic                                                  s2_leave;
  logic                                                  s2_load_replay;
  ttab_op_e                                              s2_op;
  logic          [    TTAB_LINE_W-1:0]                   s2_line;
  logic                                                  hit;
  logic          [    TTAB_LINE_W-1:0]                   hit_line;
  logic          [    TTAB_LINE_W-1:0]                   victim_line;
  logic                                                  start_fill;
  logic                                                  start_refill;
  logic                                                  start_evict;
  logic                                                  clear_claim;

  logic                                                  park_push;
  logic                                                  park_pop;
  logic                                                  park_room;
  logic                                                  park_head_valid;
  ttab_park_t                                            park_head;
  logic                                                  park_ready;
  logic                                                  park_has_miss;
  logic          [    TTAB_MISS_W-1:0]                   park_miss;
  logic          [TTAB_PARK_CNT_W-1:0]                   park_count;
  logic                                                  parked_line_match;
  logic          [TTAB_PARK_CNT_W-1:0]                   cache_parked_q;
  logic                                                  park_target_valid;
  logic          [    TTAB_MISS_W-1:0]                   park_target;

  logic                                                  miss_alloc_valid;
  logic                                                  miss_alloc_evict;
  logic                                                  miss_alloc_refill;
  logic          [    TTAB_LINE_W-1:0]                   miss_alloc_line;
  logic          [    TTAB_MISS_W-1:0]                   miss_alloc_idx;
  logic                                                  miss_park_valid;
  logic          [    TTAB_MISS_W-1:0]                   miss_park_idx;
  logic                                                  miss_leave_valid;
  logic          [    TTAB_MISS_W-1:0]                   miss_leave_idx;
  logic          [    TTAB_MISSES-1:0]                   miss_active;
  logic          [    TTAB_MISSES-1:0]                   miss_done;
  logic          [    TTAB_MISSES-1:0]                   miss_failed;
  logic          [    TTAB_MISSES-1:0]                   miss_retry;
  logic          [    TTAB_MISSES-1:0]                   miss_evicting;
  logic          [    TTAB_MISSES-1:0][ TTAB_LINE_W-1:0] miss_line;
  logic          [    TTAB_MISSES-1:0][  SURF_IDX_W-1:0] miss_surface;
  logic          [    TTAB_MISSES-1:0][TTAB_BLOCK_W-1:0] miss_block;
  logic          [    TTAB_MISSES-1:0][             5:0] miss_tile;
  logic                                                  miss_fill_valid;
  logic          [    TTAB_LINE_W-1:0]                   miss_fill_line;
  logic          [              127:0]                   miss_fill_data;
  logic                                                  miss_fill_error;
  logic                                                  miss_fill_refill;
  logic                                                  miss_fill_taken;

  logic                                                  s3_valid_q;
  ttab_request_t                                         s3_request_q;
  ttab_op_e                                              s3_op_q;
  logic          [    TTAB_LINE_W-1:0]                   s3_line_q;
  logic          [                5:0]                   s3_tile_q;
  logic                                                  s3_ram_write;
  logic                                                  s3_corrected;
  logic                                                  ecc_fault;
  logic                                                  answer_busy;
  logic                                                  fault_room;
  logic                                                  raw_room;
  logic          [                2:0]                   fault_count;
  logic          [                1:0]                   raw_count;

  logic                                                  wb_ram_read;
  logic          [    TTAB_LINE_W-1:0]                   wb_ram_addr;
  logic                                                  ram_read;
  logic          [    TTAB_LINE_W-1:0]                   ram_raddr;
  logic          [ TTAB_LINE_BITS-1:0]                   ram_rdata;
  logic                                                  ram_write;
  logic          [    TTAB_LINE_W-1:0]                   ram_waddr;
  logic          [ TTAB_LINE_BITS-1:0]                   ram_wdata;
  logic                                                  wb_done_valid;
  logic          [    TTAB_LINE_W-1:0]                   wb_done_line;
  logic                                                  wb_done_evict;
  logic                                                  wb_done_error;
  logic                                                  wb_idle;

  logic                                                  walk_hold;
  logic                                                  freeze;
  logic                                                  walk_job;
  logic                                                  walk_drop;
  logic          [    TTAB_LINE_W-1:0]                   walk_line_q;
  logic                                                  partner_job;
  logic          [    TTAB_LINE_W-1:0]                   partner_line_q;
  logic                                                  walk_idle;
  logic                                                  job_ready;
  logic                                                  job_valid;
  logic          [                2:0]                   job_count;
  logic                                                  job_out_valid;
  logic                                                  job_out_ready;
  ttab_job_t                                             job_out;

  wz_ttab_tags #(
      .CACHE_IN_ORDER(CACHE_IN_ORDER)
  ) u_tags (
      .clk               (clk),
      .rst_n             (rst_n),
      .line_state_q      (line_state_q),
      .line_surface_q    (line_surface_q),
      .line_block_q      (line_block_q),
      .line_dirty_q      (line_dirty_q),
      .line_pinned_q     (line_pinned_q),
      .line_poison_tile_q(line_poison_tile_q),
      .s1_valid_q        (s1_valid_q),
      .s1_request_q      (s1_request_q),
      .s1_block_q        (s1_block_q),
      .s1_tile_q         (s1_tile_q),
      .s1_ready          (s1_ready),
      .park_room         (park_room),
      .park_push         (park_push),
      .park_pop          (park_pop),
      .park_ready        (park_ready),
      .park_head         (park_head),
      .park_has_miss     (park_has_miss),
      .park_miss         (park_miss),
      .park_count        (park_count),
      .parked_line_match (parked_line_match),
      .cache_parked_q    (cache_parked_q),
      .park_target_valid (park_target_valid),
      .park_target       (park_target),
      .miss_active       (miss_active),
      .miss_failed       (miss_failed),
      .miss_retry        (miss_retry),
      .miss_line         (miss_line),
      .miss_surface      (miss_surface),
      .miss_block        (miss_block),
      .miss_alloc_valid  (miss_alloc_valid),
      .miss_alloc_evict  (miss_alloc_evict),
      .miss_alloc_refill (miss_alloc_refill),
      .miss_alloc_line   (miss_alloc_line),
      .miss_alloc_idx    (miss_alloc_idx),
      .miss_park_valid   (miss_park_valid),
      .miss_park_idx     (miss_park_idx),
      .miss_leave_valid  (miss_leave_valid),
      .miss_leave_idx    (miss_leave_idx),
      .s3_valid_q        (s3_valid_q),
      .s3_line_q         (s3_line_q),
      .wb_ram_read       (wb_ram_read),
      .freeze            (freeze),
      .walk_hold         (walk_hold),
      .fault_room        (fault_room),
      .raw_room          (raw_room),
      .job_ready         (job_ready),
      .s2_valid_q        (s2_valid_q),
      .s2_request_q      (s2_request_q),
      .s2_block_q        (s2_block_q),
      .s2_tile_q         (s2_tile_q),
      .s2_replay_q       (s2_replay_q),
      .s2_advance        (s2_advance),
      .s2_park           (s2_park),
      .s2_leave          (s2_leave),
      .s2_load_replay    (s2_load_replay),
      .s2_op             (s2_op),
      .s2_line           (s2_line),
      .hit               (hit),
      .hit_line          (hit_line),
      .victim_line       (victim_line),
      .start_fill        (start_fill),
      .start_refill      (start_refill),
      .start_evict       (start_evict),
      .clear_claim       (clear_claim)
  );

  wz_ttab_park u_park (
      .clk              (clk),
      .rst_n            (rst_n),
      .s2_request_q     (s2_request_q),
      .s2_block_q       (s2_block_q),
      .s2_tile_q        (s2_tile_q),
      .s2_replay_q      (s2_replay_q),
      .s2_park          (s2_park),
      .s2_advance       (s2_advance),
      .s2_leave         (s2_leave),
      .s2_load_replay   (s2_load_replay),
      .park_target_valid(park_target_valid),
      .park_target      (park_target),
      .miss_done        (miss_done),
      .park_push        (park_push),
      .park_pop         (park_pop),
      .park_room        (park_room),
      .park_head_valid  (park_head_valid),
      .park_head        (park_head),
      .park_ready       (park_ready),
      .park_has_miss    (park_has_miss),
      .park_miss        (park_miss),
      .park_count       (park_count),
      .parked_line_match(parked_line_match),
      .cache_parked_q   (cache_parked_q)
  );

  // ===========================================================================
  // Line misses in flight
  // ===========================================================================

  wz_ttab_miss #(
      .MISSES    (TTAB_MISSES),
      .LINE_IDX_W(TTAB_LINE_W),
      .BLOCK_W   (TTAB_BLOCK_W),
      .FILL_ID   (TTAB_FILL_ID)
  ) u_miss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .miss_alloc_valid    (miss_alloc_valid),
      .miss_alloc_evict    (miss_alloc_evict),
      .miss_alloc_refill   (miss_alloc_refill),
      .miss_alloc_line     (miss_alloc_line),
      .miss_alloc_surface  (s2_request_q.tile.surface),
      .miss_alloc_block    (s2_block_q),
      .miss_alloc_tile_x   (s2_request_q.tile.tile_x),
      .miss_alloc_tile_y   (s2_request_q.tile.tile_y),
      .miss_alloc_tile     (s2_tile_q),
      .miss_alloc_idx      (miss_alloc_idx),
      .miss_park_valid     (miss_park_valid),
      .miss_park_idx       (miss_park_idx),
      .miss_leave_valid    (miss_leave_valid),
      .miss_leave_idx      (miss_leave_idx),
      .miss_active         (miss_active),
      .miss_done           (miss_done),
      .miss_failed         (miss_failed),
      .miss_retry          (miss_retry),
      .miss_evicting       (miss_evicting),
      .miss_line           (miss_line),
      .miss_surface        (miss_surface),
      .miss_block          (miss_block),
      .miss_tile           (miss_tile),
      .miss_wb_done_valid  (wb_done_valid && wb_done_evict),
      .miss_wb_done_line   (wb_done_line),
      .miss_wb_done_kept   (wb_done_error),
      .ttab_mem_rd_valid   (ttab_mem_rd_valid),
      .mem_ttab_rd_ready   (mem_ttab_rd_ready),
      .ttab_mem_rd_req     (ttab_mem_rd_req),
      .mem_ttab_rdata_valid(mem_ttab_rdata_valid),
      .mem_ttab_rdata      (mem_ttab_rdata),
      .miss_fill_valid     (miss_fill_valid),
      .miss_fill_line      (miss_fill_line),
      .miss_fill_data      (miss_fill_data),
      .miss_fill_error     (miss_fill_error),
      .miss_fill_refill    (miss_fill_refill),
      .miss_fill_taken     (miss_fill_taken)
  );

  // ===========================================================================
  // Line RAM and tile stage
  // ===========================================================================

  logic          access_fault_valid;
  logic          access_fault_ready;
  ttab_fault_t   access_fault;
  logic          raw_job_valid;
  logic          raw_job_ready;
  ttab_raw_job_t raw_job;

  wz_ttab_access u_access (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_all_surface     (front_all_surface),
      .s2_advance            (s2_advance),
      .s2_op                 (s2_op),
      .s2_request_q          (s2_request_q),
      .s2_block_q            (s2_block_q),
      .s2_tile_q             (s2_tile_q),
      .s2_line               (s2_line),
      .hit_line              (hit_line),
      .line_poison_q         (line_poison_q),
      .line_poison_tile_q    (line_poison_tile_q),
      .line_poison_state_q   (line_poison_state_q),
      .wb_ram_read           (wb_ram_read),
      .wb_ram_addr           (wb_ram_addr),
      .ram_read              (ram_read),
      .ram_raddr             (ram_raddr),
      .ram_rdata             (ram_rdata),
      .ram_write             (ram_write),
      .ram_waddr             (ram_waddr),
      .ram_wdata             (ram_wdata),
      .miss_fill_valid       (miss_fill_valid),
      .miss_fill_line        (miss_fill_line),
      .miss_fill_data        (miss_fill_data),
      .miss_fill_error       (miss_fill_error),
      .miss_fill_refill      (miss_fill_refill),
      .miss_fill_taken       (miss_fill_taken),
      .s3_valid_q            (s3_valid_q),
      .s3_request_q          (s3_request_q),
      .s3_op_q               (s3_op_q),
      .s3_line_q             (s3_line_q),
      .s3_tile_q             (s3_tile_q),
      .s3_ram_write          (s3_ram_write),
      .s3_corrected          (s3_corrected),
      .ecc_fault             (ecc_fault),
      .ttab_cache_state_valid(ttab_cache_state_valid),
      .ttab_cache_state      (ttab_cache_state),
      .ttab_hiz_state_valid  (ttab_hiz_state_valid),
      .ttab_hiz_state        (ttab_hiz_state),
      .answer_busy           (answer_busy),
      .fault_room            (fault_room),
      .access_fault_valid    (access_fault_valid),
      .access_fault_ready    (access_fault_ready),
      .access_fault          (access_fault),
      .fault_count           (fault_count),
      .raw_room              (raw_room),
      .raw_job_valid         (raw_job_valid),
      .raw_job_ready         (raw_job_ready),
      .raw_job               (raw_job),
      .raw_count             (raw_count)
  );

  wz_ram_1r1w #(
      .DEPTH(TTAB_LINES),
      .WIDTH(TTAB_LINE_BITS)
  ) u_line_ram (
      .clk      (clk),
      .ram_write(ram_write),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_read (ram_read),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata)
  );

  wz_ttab_lines u_lines (
      .clk                (clk),
      .rst_n              (rst_n),
      .miss_fill_taken    (miss_fill_taken),
      .miss_fill_error    (miss_fill_error),
      .miss_fill_refill   (miss_fill_refill),
      .miss_fill_line     (miss_fill_line),
      .wb_done_valid      (wb_done_valid),
      .wb_done_line       (wb_done_line),
      .wb_done_evict      (wb_done_evict),
      .wb_done_error      (wb_done_error),
      .miss_evicting      (miss_evicting),
      .miss_line          (miss_line),
      .miss_surface       (miss_surface),
      .miss_block         (miss_block),
      .miss_tile          (miss_tile),
      .start_fill         (start_fill),
      .start_refill       (start_refill),
      .miss_alloc_line    (miss_alloc_line),
      .start_evict        (start_evict),
      .victim_line        (victim_line),
      .clear_claim        (clear_claim),
      .hit                (hit),
      .hit_line           (hit_line),
      .s2_surface         (s2_request_q.tile.surface),
      .s2_block_q         (s2_block_q),
      .s2_tile_q          (s2_tile_q),
      .s3_valid_q         (s3_valid_q),
      .s3_op_q            (s3_op_q),
      .s3_request_q       (s3_request_q),
      .s3_line_q          (s3_line_q),
      .s3_tile_q          (s3_tile_q),
      .s3_ram_write       (s3_ram_write),
      .ecc_fault          (ecc_fault),
      .walk_job           (walk_job),
      .walk_drop          (walk_drop),
      .walk_line_q        (walk_line_q),
      .partner_job        (partner_job),
      .partner_line_q     (partner_line_q),
      .line_state_q       (line_state_q),
      .line_surface_q     (line_surface_q),
      .line_block_q       (line_block_q),
      .line_dirty_q       (line_dirty_q),
      .line_pinned_q      (line_pinned_q),
      .line_poison_q      (line_poison_q),
      .line_poison_tile_q (line_poison_tile_q),
      .line_poison_state_q(line_poison_state_q)
  );

  // ===========================================================================
  // Write-backs, flush and invalidate walk
  // ===========================================================================

  logic pipe_drained;

  assign pipe_drained = !s2_valid_q && !s3_valid_q && !park_head_valid && (miss_active == '0);

  wz_ttab_walk u_walk (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .line_state_q               (line_state_q),
      .line_surface_q             (line_surface_q),
      .line_block_q               (line_block_q),
      .line_dirty_q               (line_dirty_q),
      .ctrl_ttab_flush_req        (ctrl_ttab_flush_req),
      .ttab_ctrl_flush_done       (ttab_ctrl_flush_done),
      .front_ttab_surf_inval_valid(front_ttab_surf_inval_valid),
      .front_ttab_surf_inval_idx  (front_ttab_surf_inval_idx),
      .ttab_front_surf_inval_done (ttab_front_surf_inval_done),
      .start_evict                (start_evict),
      .victim_line                (victim_line),
      .pipe_drained               (pipe_drained),
      .wb_idle                    (wb_idle),
      .job_ready                  (job_ready),
      .job_valid                  (job_valid),
      .job_count                  (job_count),
      .job_out_valid              (job_out_valid),
      .job_out_ready              (job_out_ready),
      .job_out                    (job_out),
      .walk_hold                  (walk_hold),
      .freeze                     (freeze),
      .walk_job                   (walk_job),
      .walk_drop                  (walk_drop),
      .walk_line_q                (walk_line_q),
      .partner_job                (partner_job),
      .partner_line_q             (partner_line_q),
      .walk_idle                  (walk_idle)
  );

  logic          wb_mem_wr_valid;
  logic          wb_mem_wr_ready;
  wz_mem_req_t   wb_mem_wr_req;
  logic          wb_mem_wdata_valid;
  logic          wb_mem_wdata_ready;
  wz_mem_wdata_t wb_mem_wdata;
  logic          wb_fault_valid;
  logic          wb_fault_ready;
  wz_fault_rec_t wb_fault;
  logic          wb_corrected;
  logic          resp_raw;
  /* verilator lint_off UNUSEDSIGNAL */  // an error response keeps the line whatever the job
  logic          wb_done_force;
  /* verilator lint_on UNUSEDSIGNAL */

  assign resp_raw = (mem_ttab_wresp.id >= AXI_ID_W'(TTAB_RAW_ID_BASE));

  wz_ttab_wb #(
      .LINES    (TTAB_LINES),
      .LINE_BITS(TTAB_LINE_BITS)
  ) u_wb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .front_all_surface   (front_all_surface),
      .wb_job_valid        (job_out_valid),
      .wb_job_ready        (job_out_ready),
      .wb_job_way          (job_out.line),
      .wb_job_evict        (job_out.evict),
      .wb_job_force        (job_out.force_drop),
      .wb_job_surface      (job_out.surface),
      .wb_job_block        (job_out.block),
      .wb_ram_read         (wb_ram_read),
      .wb_ram_addr         (wb_ram_addr),
      .wb_ram_rdata        (ram_rdata),
      .ttab_mem_wr_valid   (wb_mem_wr_valid),
      .mem_ttab_wr_ready   (wb_mem_wr_ready),
      .ttab_mem_wr_req     (wb_mem_wr_req),
      .ttab_mem_wdata_valid(wb_mem_wdata_valid),
      .mem_ttab_wdata_ready(wb_mem_wdata_ready),
      .ttab_mem_wdata      (wb_mem_wdata),
      .mem_ttab_wresp_valid(mem_ttab_wresp_valid && !resp_raw),
      .mem_ttab_wresp      (mem_ttab_wresp),
      .wb_done_valid       (wb_done_valid),
      .wb_done_way         (wb_done_line),
      .wb_done_evict       (wb_done_evict),
      .wb_done_force       (wb_done_force),
      .wb_done_error       (wb_done_error),
      .wb_fault_valid      (wb_fault_valid),
      .wb_fault_ready      (wb_fault_ready),
      .wb_fault            (wb_fault),
      .wb_corrected        (wb_corrected),
      .wb_idle             (wb_idle)
  );

  // ===========================================================================
  // Fast clear and raw tiles of the old clear value
  // ===========================================================================

  logic                 clear_quiet;
  logic                 clear_settled;
  logic                 clear_busy;
  logic           [4:0] clear_open_q;
  logic                 raw_idle;
  logic                 raw_mem_wr_valid;
  logic                 raw_mem_wr_ready;
  wz_mem_req_t          raw_mem_wr_req;
  logic                 raw_mem_wdata_valid;
  logic                 raw_mem_wdata_ready;
  wz_mem_wdata_t        raw_mem_wdata;
  logic                 raw_poison_valid;
  logic                 raw_poison_ready;
  wz_hiz_poison_t       raw_poison;

  // Lines handed to the pipeline and not yet written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_open_q <= '0;
    end else begin
      clear_open_q <= clear_open_q + 5'(clear_req_valid && clear_req_ready) - 5'(s3_valid_q && s3_request_q.is_clear);
    end
  end

  assign clear_settled = (clear_open_q == '0) && (raw_count == '0);
  assign clear_quiet   = (job_count == '0) && !job_valid && wb_idle && (miss_evicting == '0);

  wz_ttab_clear u_clear (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_all_surface     (front_all_surface),
      .front_ttab_clear_valid(front_ttab_clear_valid),
      .ttab_front_clear_ready(ttab_front_clear_ready),
      .front_ttab_clear      (front_ttab_clear),
      .ttab_front_clear_done (ttab_front_clear_done),
      .clear_quiet           (clear_quiet),
      .clear_settled         (clear_settled),
      .raw_idle              (raw_idle),
      .clear_busy            (clear_busy),
      .clear_req_valid       (clear_req_valid),
      .clear_req_ready       (clear_req_ready),
      .clear_req             (clear_req)
  );

  wz_ttab_raw u_raw (
      .clk                (clk),
      .rst_n              (rst_n),
      .front_all_surface  (front_all_surface),
      .raw_job_valid      (raw_job_valid),
      .raw_job_ready      (raw_job_ready),
      .raw_job            (raw_job),
      .raw_mem_wr_valid   (raw_mem_wr_valid),
      .mem_raw_wr_ready   (raw_mem_wr_ready),
      .raw_mem_wr_req     (raw_mem_wr_req),
      .raw_mem_wdata_valid(raw_mem_wdata_valid),
      .mem_raw_wdata_ready(raw_mem_wdata_ready),
      .raw_mem_wdata      (raw_mem_wdata),
      .mem_raw_wresp_valid(mem_ttab_wresp_valid && resp_raw),
      .mem_raw_wresp      (mem_ttab_wresp),
      .raw_poison_valid   (raw_poison_valid),
      .raw_poison_ready   (raw_poison_ready),
      .raw_poison         (raw_poison),
      .raw_idle           (raw_idle)
  );

  // ===========================================================================
  // Memory write port, shared by line write-backs and raw tiles
  // ===========================================================================

  // Data follows the order of the requests taken, so the owner of each request is queued.
  // A raw request that was offered and not taken keeps the port until it is taken.
  localparam int unsigned OwnerDepth = 16;

  logic                            take_raw;
  logic                            raw_locked_q;
  logic                            owner_room;
  logic                            owner_valid;
  logic                            owner_raw;
  logic                            owner_in_ready;
  logic [$clog2(OwnerDepth+1)-1:0] owner_count;

  assign take_raw = raw_mem_wr_valid && (!wb_mem_wr_valid || raw_locked_q);
  assign owner_room = (owner_count < ($clog2(OwnerDepth + 1))'(OwnerDepth));

  assign ttab_mem_wr_valid = (wb_mem_wr_valid || raw_mem_wr_valid) && owner_room;
  assign ttab_mem_wr_req = take_raw ? raw_mem_wr_req : wb_mem_wr_req;
  assign wb_mem_wr_ready = mem_ttab_wr_ready && owner_room && !take_raw;
  assign raw_mem_wr_ready = mem_ttab_wr_ready && owner_room && take_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_locked_q <= 1'b0;
    end else begin
      raw_locked_q <= take_raw && ttab_mem_wr_valid && !mem_ttab_wr_ready;
    end
  end

  wz_fifo #(
      .WIDTH(1),
      .DEPTH(OwnerDepth)
  ) u_owner_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ttab_mem_wr_valid && mem_ttab_wr_ready),
      .fifo_in_ready (owner_in_ready),
      .fifo_in_data  (take_raw),
      .fifo_out_valid(owner_valid),
      .fifo_out_ready(ttab_mem_wdata_valid && mem_ttab_wdata_ready && ttab_mem_wdata.last),
      .fifo_out_data (owner_raw),
      .fifo_count    (owner_count)
  );

  assign ttab_mem_wdata_valid = owner_valid && (owner_raw ? raw_mem_wdata_valid : wb_mem_wdata_valid);
  assign ttab_mem_wdata = owner_raw ? raw_mem_wdata : wb_mem_wdata;
  assign wb_mem_wdata_ready = owner_valid && !owner_raw && mem_ttab_wdata_ready;
  assign raw_mem_wdata_ready = owner_valid && owner_raw && mem_ttab_wdata_ready;

  // ===========================================================================
  // Fault records and poison requests to HiZ
  // ===========================================================================

  // A record of an uncorrectable state also poisons the tile in HiZ, and a failed raw-tile
  // write poisons its tile without a record of its own. Both leave together or not at all.
  localparam int unsigned PoisonDepth = 4;

  logic                                       fault_valid_q;
  wz_fault_rec_t                              fault_q;
  logic                                       fault_last_wb_q;
  logic                                       fault_load;
  logic                                       pick_wb;
  logic                                       pick_access;
  logic                                       pick_raw;
  logic                                       poison_push;
  logic                                       poison_in_ready;
  wz_hiz_poison_t                             poison_in;
  logic           [$clog2(PoisonDepth+1)-1:0] poison_count;

  assign fault_load = !fault_valid_q || ctrl_ttab_fault_ready;
  assign pick_wb = wb_fault_valid && (!access_fault_valid || !fault_last_wb_q);
  assign pick_access = access_fault_valid && !pick_wb;
  assign pick_raw = raw_poison_valid && !wb_fault_valid && !access_fault_valid;

  assign wb_fault_ready = pick_wb && fault_load && poison_in_ready;
  assign access_fault_ready = pick_access && fault_load && (!access_fault.poison || poison_in_ready);
  assign raw_poison_ready = pick_raw && poison_in_ready;

  always_comb begin
    poison_in = raw_poison;
    if (pick_wb) begin
      poison_in.tile.surface = wb_fault.surface;
      poison_in.tile.tile_x  = wb_fault.tile_x;
      poison_in.tile.tile_y  = wb_fault.tile_y;
      poison_in.draw_idx     = '0;
    end else if (pick_access) begin
      poison_in.tile.surface = access_fault.rec.surface;
      poison_in.tile.tile_x  = access_fault.rec.tile_x;
      poison_in.tile.tile_y  = access_fault.rec.tile_y;
      poison_in.draw_idx     = '0;
    end
  end

  assign poison_push = wb_fault_ready || (access_fault_ready && access_fault.poison) || raw_poison_ready;

  wz_fifo #(
      .WIDTH($bits(wz_hiz_poison_t)),
      .DEPTH(PoisonDepth)
  ) u_poison_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (poison_push),
      .fifo_in_ready (poison_in_ready),
      .fifo_in_data  (poison_in),
      .fifo_out_valid(ttab_hiz_poison_valid),
      .fifo_out_ready(hiz_ttab_poison_ready),
      .fifo_out_data (ttab_hiz_poison),
      .fifo_count    (poison_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q   <= 1'b0;
      fault_last_wb_q <= 1'b0;
    end else if (fault_load) begin
      fault_valid_q <= wb_fault_ready || (access_fault_ready && access_fault.log);
      if (wb_fault_ready || access_fault_ready) begin
        fault_last_wb_q <= wb_fault_ready;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fault_load) begin
      fault_q <= pick_wb ? wb_fault : access_fault.rec;
    end
  end

  assign ttab_ctrl_fault_valid = fault_valid_q;
  assign ttab_ctrl_fault       = fault_q;

  // ===========================================================================
  // Corrections and idle
  // ===========================================================================

  logic [1:0] corrected_pending_q;
  logic       idle_q;

  // Corrections from both sources, one count per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_pending_q <= '0;
    end else begin
      corrected_pending_q <= corrected_pending_q + 2'(s3_corrected) + 2'(wb_corrected) - 2'(corrected_pending_q != '0);
    end
  end

  assign ttab_ctrl_ecc_corrected = (corrected_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= input_idle && !s2_valid_q && !s3_valid_q && !answer_busy && (park_count == '0) &&
          (miss_active == '0) && !clear_busy && walk_idle && (job_count == '0) && wb_idle && raw_idle &&
          (raw_count == '0) && (fault_count == '0) && !fault_valid_q && (poison_count == '0) &&
          (owner_count == '0) && (corrected_pending_q == '0);
    end
  end

  assign ttab_ctrl_idle = idle_q;

  /* verilator lint_off UNUSEDSIGNAL */  // room is checked before each push
  logic unused_ready;
  assign unused_ready = owner_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
