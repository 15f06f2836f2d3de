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
    output logic                [  SURFACES-1:0] ttab_hiz_unreliable_mark,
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
  logic             [    SURFACES-1:0]                   surface_lost_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic             [  TTAB_LINES-1:0]                   line_key_lost;
  /* verilator lint_on UNUSEDSIGNAL */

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
  logic                                                  intake_hold;
  logic                                                  input_empty;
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
      .intake_hold            (intake_hold),
      .input_empty            (input_empty),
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
  logic                                                  wb_done_force;
  logic                                                  walk_hold;
  logic                                                  freeze;
  logic                                                  walk_job;
  logic                                                  walk_drop;
  logic          [    TTAB_LINE_W-1:0]                   walk_line_q;
  logic                                                  partner_job;
  logic          [    TTAB_LINE_W-1:0]                   partner_line_q;
  logic                                                  job_ready;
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
  logic          tag_fault_valid;
  logic          tag_fault_ready;
  ttab_fault_t   tag_fault;
  logic          fault_valid;
  logic          fault_ready;
  ttab_fault_t   fault;
  logic          tag_corrected;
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
      .surface_lost_q        (surface_lost_q),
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

  // A fast clear of a whole surface, with every line of it read, makes its tile states known
  // again
  logic                         clear_whole_q;
  logic        [SURF_IDX_W-1:0] clear_whole_surface_q;
  logic                         clear_whole_done;
  /* verilator lint_off UNUSEDSIGNAL */  // only the surface size is read
  wz_surface_t                  clear_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clear_entry = front_all_surface[front_ttab_clear.surface];
  assign clear_whole_done = ttab_front_clear_done && clear_whole_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_whole_q         <= 1'b0;
      clear_whole_surface_q <= '0;
    end else if (front_ttab_clear_valid && ttab_front_clear_ready) begin
      clear_whole_surface_q <= front_ttab_clear.surface;
      clear_whole_q <= (front_ttab_clear.x0 == '0) && (front_ttab_clear.y0 == '0) &&
          ({1'b0, front_ttab_clear.x1} >= ((TILE_COORD_W + 1)'(1) << clear_entry.tiles_x_log2) - 1'b1) &&
          ({1'b0, front_ttab_clear.y1} >= ((TILE_COORD_W + 1)'(1) << clear_entry.tiles_y_log2) - 1'b1);
    end else if (s3_valid_q && s3_op_q == OP_FILL_FAILED && s3_request_q.is_clear) begin
      clear_whole_q <= 1'b0;
    end
  end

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
      .wb_done_force      (wb_done_force),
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
      .line_poison_state_q(line_poison_state_q),
      .tag_corrected      (tag_corrected),
      .tag_fault_valid    (tag_fault_valid),
      .tag_fault_ready    (tag_fault_ready),
      .tag_fault          (tag_fault),
      .clear_whole_done   (clear_whole_done),
      .clear_whole_surface(clear_whole_surface_q),
      .surface_lost_q     (surface_lost_q),
      .tag_lost_mark      (ttab_hiz_unreliable_mark),
      .line_key_lost      (line_key_lost)
  );

  // Tag faults behind the access faults
  assign fault_valid        = access_fault_valid || tag_fault_valid;
  assign fault              = access_fault_valid ? access_fault : tag_fault;
  assign access_fault_ready = fault_ready && access_fault_valid;
  assign tag_fault_ready    = fault_ready && !access_fault_valid;

  // ===========================================================================
  // Write-backs, flush walk, fast clear and faults
  // ===========================================================================

  logic pipe_drained;
  logic write_idle;
  logic wb_corrected;
  assign pipe_drained = input_empty && !s2_valid_q && !s3_valid_q && !park_head_valid && (miss_active == '0);

  wz_ttab_write u_write (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .front_all_surface          (front_all_surface),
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
      .job_ready                  (job_ready),
      .intake_hold                (intake_hold),
      .walk_hold                  (walk_hold),
      .freeze                     (freeze),
      .walk_job                   (walk_job),
      .walk_drop                  (walk_drop),
      .walk_line_q                (walk_line_q),
      .partner_job                (partner_job),
      .partner_line_q             (partner_line_q),
      .wb_ram_read                (wb_ram_read),
      .wb_ram_addr                (wb_ram_addr),
      .ram_rdata                  (ram_rdata),
      .wb_done_valid              (wb_done_valid),
      .wb_done_line               (wb_done_line),
      .wb_done_evict              (wb_done_evict),
      .wb_done_error              (wb_done_error),
      .wb_corrected               (wb_corrected),
      .miss_evicting              (miss_evicting),
      .front_ttab_clear_valid     (front_ttab_clear_valid),
      .ttab_front_clear_ready     (ttab_front_clear_ready),
      .front_ttab_clear           (front_ttab_clear),
      .ttab_front_clear_done      (ttab_front_clear_done),
      .clear_req_valid            (clear_req_valid),
      .clear_req_ready            (clear_req_ready),
      .clear_req                  (clear_req),
      .clear_written              (s3_valid_q && s3_request_q.is_clear),
      .raw_job_valid              (raw_job_valid),
      .raw_job_ready              (raw_job_ready),
      .raw_job                    (raw_job),
      .raw_count                  (raw_count),
      .ttab_mem_wr_valid          (ttab_mem_wr_valid),
      .mem_ttab_wr_ready          (mem_ttab_wr_ready),
      .ttab_mem_wr_req            (ttab_mem_wr_req),
      .ttab_mem_wdata_valid       (ttab_mem_wdata_valid),
      .mem_ttab_wdata_ready       (mem_ttab_wdata_ready),
      .ttab_mem_wdata             (ttab_mem_wdata),
      .mem_ttab_wresp_valid       (mem_ttab_wresp_valid),
      .mem_ttab_wresp             (mem_ttab_wresp),
      .access_fault_valid         (fault_valid),
      .access_fault_ready         (fault_ready),
      .access_fault               (fault),
      .ttab_ctrl_fault_valid      (ttab_ctrl_fault_valid),
      .ctrl_ttab_fault_ready      (ctrl_ttab_fault_ready),
      .ttab_ctrl_fault            (ttab_ctrl_fault),
      .ttab_hiz_poison_valid      (ttab_hiz_poison_valid),
      .hiz_ttab_poison_ready      (hiz_ttab_poison_ready),
      .ttab_hiz_poison            (ttab_hiz_poison),
      .wb_done_force              (wb_done_force),
      .write_idle                 (write_idle)
  );

  // ===========================================================================
  // Corrections and idle
  // ===========================================================================

  logic [2:0] corrected_pending_q;
  logic       idle_q;

  // Corrections from every source, one count per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_pending_q <= '0;
    end else begin
      corrected_pending_q <= corrected_pending_q + 3'(s3_corrected) + 3'(wb_corrected) + 3'(tag_corrected) -
          3'(corrected_pending_q != '0);
    end
  end

  assign ttab_ctrl_ecc_corrected = (corrected_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= input_idle && !s2_valid_q && !s3_valid_q && !answer_busy && (park_count == '0) &&
          (miss_active == '0) && write_idle && (raw_count == '0) && (fault_count == '0) &&
          (corrected_pending_q == '0) && !tag_fault_valid;
    end
  end

  assign ttab_ctrl_idle = idle_q;

endmodule
