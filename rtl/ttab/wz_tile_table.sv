// =============================================================================
// wz_tile_table.sv : Tile-state cache with SECDED per tile
// =============================================================================

module wz_tile_table
  import wz_pkg::*;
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

  localparam int unsigned Ways = 8;
  localparam int unsigned Sets = 16;
  localparam int unsigned Lines = Ways * Sets;
  localparam int unsigned LineIdxW = $clog2(Lines);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned Tiles = 64;
  localparam int unsigned CodeW = 6;
  localparam int unsigned LineBits = Tiles * CodeW;
  localparam int unsigned IndexW = 2 * TILE_COORD_W;
  localparam int unsigned BlockW = IndexW - 6;
  localparam int unsigned FillId = 32;
  localparam int unsigned FaultDepth = 4;
  localparam int unsigned Misses = 4;
  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned ParkDepth = 8;
  localparam int unsigned ParkCountW = $clog2(ParkDepth + 1);

  typedef enum logic [2:0] {
    LINE_INVALID,
    LINE_FILLING,
    LINE_VALID,
    LINE_PARTIAL,
    LINE_WRITEBACK
  } line_state_e;

  typedef enum logic [2:0] {
    OP_RAM,
    OP_POISON_SLOT,
    OP_FILL_FAILED,
    OP_CLEAR,
    OP_CLEAR_FULL
  } op_e;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_START,
    WALK_RUN,
    WALK_WAIT
  } walk_state_e;

  typedef struct packed {
    logic                     is_update;
    logic                     is_clear;
    logic                     clear_single;
    logic [63:0]              clear_mask;
    logic                     from_hiz;
    logic [HIZ_REQ_ID_W-1:0]  hiz_id;
    logic [CACHE_ENTRY_W-1:0] cache_entry;
    logic [SURF_IDX_W-1:0]    surface;
    logic [TILE_COORD_W-1:0]  tile_x;
    logic [TILE_COORD_W-1:0]  tile_y;
    wz_tile_state_e           state;
  } request_t;

  // ===========================================================================
  // Line tags and status, in flops
  // ===========================================================================

  line_state_e    [       Lines-1:0]                 line_state_q;
  logic           [       Lines-1:0][SURF_IDX_W-1:0] line_surface_q;
  logic           [       Lines-1:0][    BlockW-1:0] line_block_q;
  logic           [       Lines-1:0]                 line_dirty_q;
  logic           [       Lines-1:0]                 line_pinned_q;
  logic           [       Lines-1:0]                 line_poison_q;
  logic           [       Lines-1:0][           5:0] line_poison_tile_q;
  wz_tile_state_e [       Lines-1:0]                 line_poison_state_q;

  // ===========================================================================
  // Input, one request stream
  // ===========================================================================

  request_t                                          in_request;
  request_t                                          head_request;
  logic                                              in_valid;
  logic                                              in_ready;
  logic                                              head_valid;
  logic                                              head_ready;
  logic           [             2:0]                 in_count;

  // Fast-clear lines go first, then updates, then lookups. The depth cache and HiZ take
  // turns within each kind.
  logic                                              clear_req_valid;
  logic                                              clear_req_ready;
  logic           [  SURF_IDX_W-1:0]                 clear_req_surface;
  logic           [TILE_COORD_W-1:0]                 clear_req_tile_x;
  logic           [TILE_COORD_W-1:0]                 clear_req_tile_y;
  logic                                              clear_req_single;
  logic           [            63:0]                 clear_req_mask;
  logic                                              prefer_hiz_q;
  logic                                              take_clear;
  logic                                              take_cache_update;
  logic                                              take_hiz_update;
  logic                                              take_cache_lookup;
  logic                                              take_hiz_lookup;
  logic                                              any_update;

  assign in_valid   = clear_req_valid || cache_ttab_update_valid || hiz_ttab_update_valid ||
      cache_ttab_lookup_valid || hiz_ttab_lookup_valid;
  assign any_update = clear_req_valid || cache_ttab_update_valid || hiz_ttab_update_valid;

  assign take_clear = clear_req_valid;
  assign take_cache_update = !take_clear && cache_ttab_update_valid && (!prefer_hiz_q || !hiz_ttab_update_valid);
  assign take_hiz_update = !take_clear && hiz_ttab_update_valid && !take_cache_update;
  assign take_cache_lookup = !any_update && cache_ttab_lookup_valid && (!prefer_hiz_q || !hiz_ttab_lookup_valid);
  assign take_hiz_lookup = !any_update && hiz_ttab_lookup_valid && !take_cache_lookup;

  always_comb begin
    in_request = '0;
    if (take_clear) begin
      in_request.is_clear     = 1'b1;
      in_request.clear_single = clear_req_single;
      in_request.clear_mask   = clear_req_mask;
      in_request.surface      = clear_req_surface;
      in_request.tile_x       = clear_req_tile_x;
      in_request.tile_y       = clear_req_tile_y;
    end else if (take_cache_update) begin
      in_request.is_update = 1'b1;
      in_request.surface   = cache_ttab_update.surface;
      in_request.tile_x    = cache_ttab_update.tile_x;
      in_request.tile_y    = cache_ttab_update.tile_y;
      in_request.state     = cache_ttab_update.state;
    end else if (take_hiz_update) begin
      in_request.is_update = 1'b1;
      in_request.from_hiz  = 1'b1;
      in_request.surface   = hiz_ttab_update.surface;
      in_request.tile_x    = hiz_ttab_update.tile_x;
      in_request.tile_y    = hiz_ttab_update.tile_y;
      in_request.state     = hiz_ttab_update.state;
    end else if (take_cache_lookup) begin
      in_request.cache_entry = cache_ttab_lookup.cache_entry;
      in_request.surface     = cache_ttab_lookup.surface;
      in_request.tile_x      = cache_ttab_lookup.tile_x;
      in_request.tile_y      = cache_ttab_lookup.tile_y;
    end else begin
      in_request.from_hiz = 1'b1;
      in_request.hiz_id   = hiz_ttab_lookup.id;
      in_request.surface  = hiz_ttab_lookup.tile.surface;
      in_request.tile_x   = hiz_ttab_lookup.tile.tile_x;
      in_request.tile_y   = hiz_ttab_lookup.tile.tile_y;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_hiz_q <= 1'b0;
    end else if (in_valid && in_ready && !take_clear) begin
      prefer_hiz_q <= !(take_hiz_update || take_hiz_lookup);
    end
  end

  assign clear_req_ready         = in_ready && take_clear;
  assign ttab_cache_update_ready = in_ready && take_cache_update;
  assign ttab_hiz_update_ready   = in_ready && take_hiz_update;
  assign ttab_cache_lookup_ready = in_ready && take_cache_lookup;
  assign ttab_hiz_lookup_ready   = in_ready && take_hiz_lookup;

  wz_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(4)
  ) u_in_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (in_valid),
      .fifo_in_ready (in_ready),
      .fifo_in_data  (in_request),
      .fifo_out_valid(head_valid),
      .fifo_out_ready(head_ready),
      .fifo_out_data (head_request),
      .fifo_count    (in_count)
  );

  // ===========================================================================
  // Stage 1: tile index
  // ===========================================================================

  logic                           s1_valid_q;
  request_t                       s1_request_q;
  logic        [      BlockW-1:0] s1_block_q;
  logic        [             5:0] s1_tile_q;
  logic                           s1_ready;

  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts are used here
  wz_surface_t                    head_surface;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [             3:0] head_log2_x;
  logic        [             3:0] head_log2_y;
  logic        [             3:0] head_common;
  logic        [      IndexW-1:0] head_interleaved;
  logic        [TILE_COORD_W-1:0] head_longer;
  logic        [      IndexW-1:0] head_index;

  assign head_surface = front_all_surface[head_request.surface];
  assign head_log2_x  = (head_surface.tiles_x_log2 > 4'(TILE_COORD_W)) ? 4'(TILE_COORD_W) :
      head_surface.tiles_x_log2;
  assign head_log2_y  = (head_surface.tiles_y_log2 > 4'(TILE_COORD_W)) ? 4'(TILE_COORD_W) :
      head_surface.tiles_y_log2;
  assign head_common = (head_log2_x < head_log2_y) ? head_log2_x : head_log2_y;
  assign head_longer = (head_log2_x > head_log2_y) ? head_request.tile_x : head_request.tile_y;

  always_comb begin
    for (int i = 0; i < TILE_COORD_W; i++) begin
      head_interleaved[2*i]   = head_request.tile_x[i];
      head_interleaved[2*i+1] = head_request.tile_y[i];
    end
  end

  assign head_index = (head_interleaved & ~({IndexW{1'b1}} << {head_common, 1'b0})) |
      ((IndexW'(head_longer) >> head_common) << {head_common, 1'b0});

  assign head_ready = s1_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_q <= head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_ready && head_valid) begin
      s1_request_q <= head_request;
      s1_block_q   <= head_index[IndexW-1:6];
      s1_tile_q    <= head_index[5:0];
      if (head_request.clear_single) begin
        s1_request_q.clear_mask <= 64'(1) << head_index[5:0];
      end
    end
  end

  // Request stage registers
  logic                  parked_line_match;
  logic                  s2_valid_q;
  request_t              s2_request_q;
  logic     [BlockW-1:0] s2_block_q;
  logic     [       5:0] s2_tile_q;
  logic                  s2_replay_q;
  logic                  s2_has_miss_q;
  logic     [ MissW-1:0] s2_miss_q;

  // ===========================================================================
  // Parked requests
  // ===========================================================================

  // A request that waits on a line miss, or behind an older depth-cache request when answers
  // must stay in order, is parked here and replayed from the head in arrival order. The
  // head can be sent back to wait on another miss without leaving the queue.
  typedef struct packed {
    request_t          request;
    logic [BlockW-1:0] block;
    logic [5:0]        tile;
    logic              has_miss;
    logic [MissW-1:0]  miss;
  } park_t;

  park_t                  park_in;
  park_t                  park_head;
  logic                   park_push;
  logic                   park_room;
  logic                   park_head_valid;
  logic                   park_pop;
  logic  [ParkCountW-1:0] park_count;
  logic                   retarget_q;
  logic                   retarget_has_miss_q;
  logic  [     MissW-1:0] retarget_miss_q;
  logic                   head_in_s2_q;
  logic                   park_has_miss;
  logic  [     MissW-1:0] park_miss;
  logic                   park_ready;
  logic  [ParkCountW-1:0] cache_parked_q;

  wz_fifo #(
      .WIDTH($bits(park_t)),
      .DEPTH(ParkDepth)
  ) u_park_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (park_push),
      .fifo_in_ready (park_room),
      .fifo_in_data  (park_in),
      .fifo_out_valid(park_head_valid),
      .fifo_out_ready(park_pop),
      .fifo_out_data (park_head),
      .fifo_count    (park_count)
  );

  // ===========================================================================
  // Line misses in flight
  // ===========================================================================

  logic                                miss_alloc_valid;
  logic                                miss_alloc_evict;
  logic                                miss_alloc_refill;
  logic [LineIdxW-1:0]                 miss_alloc_line;
  logic [   MissW-1:0]                 miss_alloc_idx;
  logic                                miss_park_valid;
  logic [   MissW-1:0]                 miss_park_idx;
  logic                                miss_leave_valid;
  logic [   MissW-1:0]                 miss_leave_idx;
  logic [  Misses-1:0]                 miss_active;
  logic [  Misses-1:0]                 miss_done;
  logic [  Misses-1:0]                 miss_failed;
  logic [  Misses-1:0]                 miss_retry;
  logic [  Misses-1:0]                 miss_evicting;
  logic [  Misses-1:0][  LineIdxW-1:0] miss_line;
  logic [  Misses-1:0][SURF_IDX_W-1:0] miss_surface;
  logic [  Misses-1:0][    BlockW-1:0] miss_block;
  logic [  Misses-1:0][           5:0] miss_tile;
  logic                                miss_fill_valid;
  logic [LineIdxW-1:0]                 miss_fill_line;
  logic [       127:0]                 miss_fill_data;
  logic                                miss_fill_error;
  logic                                miss_fill_refill;
  logic                                miss_fill_taken;
  logic                                wb_done_valid;
  logic [LineIdxW-1:0]                 wb_done_line;
  logic                                wb_done_evict;
  logic                                wb_done_force;
  logic                                wb_done_error;
  logic                                wb_kept;

  assign wb_kept = wb_done_error && !wb_done_force;

  wz_ttab_miss #(
      .MISSES    (Misses),
      .LINE_IDX_W(LineIdxW),
      .BLOCK_W   (BlockW),
      .FILL_ID   (FillId)
  ) u_miss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .miss_alloc_valid    (miss_alloc_valid),
      .miss_alloc_evict    (miss_alloc_evict),
      .miss_alloc_refill   (miss_alloc_refill),
      .miss_alloc_line     (miss_alloc_line),
      .miss_alloc_surface  (s2_request_q.surface),
      .miss_alloc_block    (s2_block_q),
      .miss_alloc_tile_x   (s2_request_q.tile_x),
      .miss_alloc_tile_y   (s2_request_q.tile_y),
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
      .miss_wb_done_kept   (wb_kept),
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
  // Stage 2: tag compare, miss handling
  // ===========================================================================

  logic        [    SetW-1:0] s2_set;
  logic                       s2_free;
  logic                       s2_load_replay;
  logic                       s2_load_new;
  logic                       s2_advance;
  logic                       s2_park;
  logic                       s2_leave;
  op_e                        s2_op;

  logic                       walk_hold;
  logic                       freeze;
  logic                       s3_valid_q;
  logic        [LineIdxW-1:0] s3_line_q;
  logic                       wb_ram_read;
  logic        [LineIdxW-1:0] wb_ram_addr;
  logic        [         2:0] fault_count;
  logic                       job_ready;

  logic        [    Ways-1:0] way_match;
  logic                       hit;
  logic        [    WayW-1:0] hit_way;
  logic        [LineIdxW-1:0] hit_line;
  line_state_e                hit_state;
  logic                       hazard;
  logic                       victim_found;
  logic        [    WayW-1:0] victim_way;
  logic        [LineIdxW-1:0] victim_line;
  logic                       victim_dirty;

  logic        [  Misses-1:0] miss_match;
  logic                       wait_any;
  logic        [   MissW-1:0] wait_idx;
  logic                       own_failed;
  logic                       poison_tile;
  logic                       ordered_wait;
  logic                       mask_full;
  logic                       fault_room;

  logic                       start_fill;
  logic                       start_refill;
  logic                       start_evict;
  logic                       clear_claim;
  logic                       park_target_valid;
  logic        [   MissW-1:0] park_target;

  assign s2_set = s2_block_q[SetW-1:0];

  always_comb begin
    hit     = 1'b0;
    hit_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      logic [LineIdxW-1:0] line;
      line = {s2_set, WayW'(w)};
      way_match[w] = (line_state_q[line] != LINE_INVALID) && (line_surface_q[line] == s2_request_q.surface) &&
          (line_block_q[line] == s2_block_q);
      if (way_match[w]) begin
        hit     = 1'b1;
        hit_way = WayW'(w);
      end
    end
  end

  assign hit_line  = {s2_set, hit_way};
  assign hit_state = line_state_q[hit_line];
  assign hazard    = s3_valid_q && (s3_line_q == hit_line);

  // Misses of the same line, other than the one a replayed request waited on
  always_comb begin
    wait_any = 1'b0;
    wait_idx = '0;
    for (int m = Misses - 1; m >= 0; m--) begin
      miss_match[m] = miss_active[m] && (miss_surface[m] == s2_request_q.surface) && (miss_block[m] == s2_block_q) &&
          !(s2_has_miss_q && s2_miss_q == MissW'(m));
      if (miss_match[m]) begin
        wait_any = 1'b1;
        wait_idx = MissW'(m);
      end
    end
  end

  assign own_failed = s2_has_miss_q && miss_failed[s2_miss_q] && !miss_retry[s2_miss_q];
  assign poison_tile = (line_poison_tile_q[hit_line] == s2_tile_q);
  // HiZ updates wait behind parked depth-cache requests too, only HiZ lookups pass them
  assign ordered_wait = !s2_replay_q && (parked_line_match || (CACHE_IN_ORDER && !s2_request_q.is_clear &&
      (s2_request_q.is_update || !s2_request_q.from_hiz) && (cache_parked_q != '0)));
  assign mask_full = (s2_request_q.clear_mask == '1);
  assign fault_room = (fault_count < 3'(FaultDepth - 1));

  // Victim: an invalid way, then a clean one, then a dirty one to write back. Lines with a
  // miss in flight, or in the request stage behind, are never taken.
  always_comb begin
    logic found_clean;
    logic found_dirty;
    logic [WayW-1:0] clean_way;
    logic [WayW-1:0] dirty_way;
    victim_found = 1'b0;
    victim_way   = '0;
    victim_dirty = 1'b0;
    found_clean  = 1'b0;
    found_dirty  = 1'b0;
    clean_way    = '0;
    dirty_way    = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      logic [LineIdxW-1:0] line;
      logic                owned;
      line  = {s2_set, WayW'(w)};
      owned = s3_valid_q && (s3_line_q == line);
      for (int m = 0; m < Misses; m++) begin
        if (miss_active[m] && miss_line[m] == line) begin
          owned = 1'b1;
        end
      end
      if (!owned) begin
        if (line_state_q[line] == LINE_INVALID) begin
          victim_found = 1'b1;
          victim_way   = WayW'(w);
        end else if ((line_state_q[line] == LINE_PARTIAL) ||
                     (line_state_q[line] == LINE_VALID && !line_dirty_q[line] && !line_pinned_q[line])) begin
          found_clean = 1'b1;
          clean_way   = WayW'(w);
        end else if (line_state_q[line] == LINE_VALID && !line_pinned_q[line]) begin
          found_dirty = 1'b1;
          dirty_way   = WayW'(w);
        end
      end
    end
    if (!victim_found && found_clean) begin
      victim_found = 1'b1;
      victim_way   = clean_way;
    end else if (!victim_found && found_dirty) begin
      victim_found = 1'b1;
      victim_way   = dirty_way;
      victim_dirty = 1'b1;
    end
  end

  assign victim_line = {s2_set, victim_way};

  // What the request in this stage does. The last miss entry belongs to the replayed head,
  // which may need one while every other entry waits on requests queued behind it. New
  // requests never start or join a miss in that entry. A new request that cannot start its
  // miss is parked without one, so that it never blocks the replays, and looks again from
  // the head. A head that finds no free entry gives up its own and parks again without one.
  localparam int unsigned HeadMiss = Misses - 1;

  logic             miss_room;
  logic [MissW-1:0] miss_free_idx;
  logic             wait_on_head;

  always_comb begin
    miss_room     = 1'b0;
    miss_free_idx = '0;
    for (int m = Misses - 1; m >= 0; m--) begin
      if (!miss_active[m] && (s2_replay_q || m != HeadMiss)) begin
        miss_room     = 1'b1;
        miss_free_idx = MissW'(m);
      end
    end
    if (s2_replay_q && !miss_active[HeadMiss]) begin
      miss_free_idx = MissW'(HeadMiss);
    end
  end

  assign miss_alloc_idx = miss_free_idx;
  assign wait_on_head   = !s2_replay_q && (wait_idx == MissW'(HeadMiss));

  always_comb begin
    logic park_ok;
    park_ok           = s2_replay_q || park_room;
    s2_advance        = 1'b0;
    s2_park           = 1'b0;
    s2_op             = OP_RAM;
    start_fill        = 1'b0;
    start_refill      = 1'b0;
    start_evict       = 1'b0;
    clear_claim       = 1'b0;
    miss_alloc_valid  = 1'b0;
    miss_alloc_evict  = 1'b0;
    miss_alloc_refill = 1'b0;
    miss_alloc_line   = victim_line;
    park_target_valid = 1'b0;
    park_target       = wait_idx;
    if (s2_valid_q && !freeze) begin
      if (own_failed) begin
        // The refill of this line failed, so only the poisoned tile has a state
        s2_advance = !hazard;
        s2_op = (hit && hit_state == LINE_PARTIAL && poison_tile) ? OP_POISON_SLOT : OP_FILL_FAILED;
      end else if (wait_any) begin
        s2_park           = park_ok;
        park_target_valid = !wait_on_head;
      end else if (hit && hit_state == LINE_VALID) begin
        s2_op = s2_request_q.is_clear ? OP_CLEAR : OP_RAM;
        s2_park = ordered_wait && park_room;
        s2_advance = !ordered_wait && !hazard && !wb_ram_read && (s2_request_q.is_clear || fault_room);
      end else if (hit && hit_state == LINE_PARTIAL && s2_request_q.is_clear && mask_full) begin
        s2_op       = OP_CLEAR_FULL;
        s2_park     = ordered_wait && park_room;
        s2_advance  = !ordered_wait && !hazard;
        clear_claim = !ordered_wait && !hazard;
      end else if (hit && hit_state == LINE_PARTIAL && !s2_request_q.is_clear && poison_tile) begin
        s2_op      = OP_POISON_SLOT;
        s2_park    = ordered_wait && park_room;
        s2_advance = !ordered_wait && !hazard;
      end else if (hit && hit_state == LINE_PARTIAL) begin
        miss_alloc_line = hit_line;
        miss_alloc_refill = 1'b1;
        miss_alloc_valid = !hazard && miss_room && park_ok;
        start_fill = miss_alloc_valid;
        start_refill = 1'b1;
        s2_park = miss_alloc_valid || (!s2_replay_q && park_room) || (!miss_room && s2_has_miss_q);
        park_target_valid = miss_alloc_valid;
        park_target = miss_alloc_idx;
      end else if (!hit && victim_found && s2_request_q.is_clear && mask_full && !victim_dirty) begin
        // A whole line of cleared tiles needs no fill
        s2_op       = OP_CLEAR_FULL;
        s2_park     = ordered_wait && park_room;
        s2_advance  = !ordered_wait;
        clear_claim = !ordered_wait;
      end else if (!hit) begin
        miss_alloc_evict = victim_dirty;
        miss_alloc_valid = victim_found && miss_room && park_ok && (!victim_dirty || job_ready);
        start_fill = miss_alloc_valid && !victim_dirty;
        start_evict = miss_alloc_valid && victim_dirty;
        s2_park = miss_alloc_valid || (!s2_replay_q && park_room) || (!miss_room && s2_has_miss_q);
        park_target_valid = miss_alloc_valid;
        park_target = miss_alloc_idx;
      end else begin
        // Line still being written back
        s2_park = !s2_replay_q && park_room;
      end
    end
  end

  assign s2_leave         = s2_advance || s2_park;

  // Parking: a new request enters the queue, a replayed one stays at its head
  assign park_push        = s2_park && !s2_replay_q;
  assign park_pop         = s2_advance && s2_replay_q;
  assign miss_park_valid  = s2_park && park_target_valid;
  assign miss_park_idx    = park_target;
  assign miss_leave_valid = s2_leave && s2_replay_q && s2_has_miss_q;
  assign miss_leave_idx   = s2_miss_q;

  always_comb begin
    park_in          = '0;
    park_in.request  = s2_request_q;
    park_in.block    = s2_block_q;
    park_in.tile     = s2_tile_q;
    park_in.has_miss = park_target_valid;
    park_in.miss     = park_target;
  end

  assign park_has_miss = retarget_q ? retarget_has_miss_q : park_head.has_miss;

  // Lines of the parked requests, kept beside the queue in the same order, so that a new
  // request to a line with a request parked never passes it
  localparam int unsigned ParkPtrW = $clog2(ParkDepth);

  logic [ParkDepth-1:0]                 parked_line_valid_q;
  logic [ParkDepth-1:0][SURF_IDX_W-1:0] parked_line_surface_q;
  logic [ParkDepth-1:0][    BlockW-1:0] parked_line_block_q;
  logic [ ParkPtrW-1:0]                 parked_write_q;
  logic [ ParkPtrW-1:0]                 parked_read_q;

  always_comb begin
    parked_line_match = 1'b0;
    for (int i = 0; i < ParkDepth; i++) begin
      if (parked_line_valid_q[i] && parked_line_surface_q[i] == s2_request_q.surface &&
          parked_line_block_q[i] == s2_block_q) begin
        parked_line_match = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_line_valid_q <= '0;
      parked_write_q      <= '0;
      parked_read_q       <= '0;
    end else begin
      if (park_push) begin
        parked_line_valid_q[parked_write_q] <= 1'b1;
        parked_write_q                      <= parked_write_q + 1'b1;
      end
      if (park_pop) begin
        parked_line_valid_q[parked_read_q] <= 1'b0;
        parked_read_q                      <= parked_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_push) begin
      parked_line_surface_q[parked_write_q] <= s2_request_q.surface;
      parked_line_block_q[parked_write_q]   <= s2_block_q;
    end
  end
  assign park_miss  = retarget_q ? retarget_miss_q : park_head.miss;
  assign park_ready = park_head_valid && !head_in_s2_q && (!park_has_miss || miss_done[park_miss]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retarget_q          <= 1'b0;
      retarget_has_miss_q <= 1'b0;
      retarget_miss_q     <= '0;
      head_in_s2_q        <= 1'b0;
      cache_parked_q      <= '0;
    end else begin
      if (park_pop) begin
        retarget_q <= 1'b0;
      end else if (s2_park && s2_replay_q) begin
        retarget_q          <= 1'b1;
        retarget_has_miss_q <= park_target_valid;
        retarget_miss_q     <= park_target;
      end
      if (s2_load_replay) begin
        head_in_s2_q <= 1'b1;
      end else if (s2_leave && s2_replay_q) begin
        head_in_s2_q <= 1'b0;
      end
      cache_parked_q <= cache_parked_q + ParkCountW'(park_push && !s2_request_q.from_hiz &&
          !s2_request_q.is_clear) - ParkCountW'(park_pop && !s2_request_q.from_hiz && !s2_request_q.is_clear);
    end
  end

  // Stage load: the ready head of the parked queue goes before a new request. A new request
  // enters only with room to park it, so it can always leave the stage to the replays.
  logic park_space;

  assign park_space     = (ParkCountW + 1)'(park_count) + (ParkCountW + 1)'(park_push) <
      (ParkCountW + 1)'(ParkDepth) + (ParkCountW + 1)'(park_pop);
  assign s2_free = !s2_valid_q || s2_leave;
  assign s2_load_replay = s2_free && park_ready;
  assign s2_load_new = s2_free && !park_ready && s1_valid_q && !walk_hold && park_space;
  assign s1_ready = !s1_valid_q || s2_load_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (s2_free) begin
      s2_valid_q <= s2_load_replay || s2_load_new;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_load_replay) begin
      s2_request_q  <= park_head.request;
      s2_block_q    <= park_head.block;
      s2_tile_q     <= park_head.tile;
      s2_replay_q   <= 1'b1;
      s2_has_miss_q <= park_has_miss;
      s2_miss_q     <= park_miss;
    end else if (s2_load_new) begin
      s2_request_q  <= s1_request_q;
      s2_block_q    <= s1_block_q;
      s2_tile_q     <= s1_tile_q;
      s2_replay_q   <= 1'b0;
      s2_has_miss_q <= 1'b0;
      s2_miss_q     <= '0;
    end
  end

  // ===========================================================================
  // Line RAM, SECDED (6,2) per tile
  // ===========================================================================

  logic                ram_read;
  logic [LineIdxW-1:0] ram_raddr;
  logic [LineBits-1:0] ram_rdata;
  logic                ram_write;
  logic [LineIdxW-1:0] ram_waddr;
  logic [LineBits-1:0] ram_wdata;

  logic                s3_ram_write;
  logic [LineBits-1:0] s3_ram_wdata;
  logic                fill_write;
  logic [LineBits-1:0] fill_line_wdata;

  // The write-back engine reads first, the request waits a cycle
  assign ram_read        = wb_ram_read || (s2_advance && (s2_op == OP_RAM || s2_op == OP_CLEAR));
  assign ram_raddr       = wb_ram_read ? wb_ram_addr : hit_line;

  // A fill waits for a cycle without a request write, a failed fill writes nothing
  assign fill_write      = miss_fill_valid && !miss_fill_error && !s3_ram_write;
  assign miss_fill_taken = fill_write || (miss_fill_valid && miss_fill_error);
  assign ram_write       = s3_ram_write || fill_write;
  assign ram_waddr       = s3_ram_write ? s3_line_q : miss_fill_line;
  assign ram_wdata       = s3_ram_write ? s3_ram_wdata : fill_line_wdata;

  wz_ram_1r1w #(
      .DEPTH(Lines),
      .WIDTH(LineBits)
  ) u_line_ram (
      .clk      (clk),
      .ram_write(ram_write),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata),
      .ram_read (ram_read),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata)
  );

  // ===========================================================================
  // Stage 3: tile decode, response, update and scrub
  // ===========================================================================

  request_t                    s3_request_q;
  logic           [       5:0] s3_tile_q;
  op_e                         s3_op_q;
  logic           [BlockW-1:0] s3_block_q;
  logic           [       5:0] s3_code;
  wz_tile_state_e              s3_state_fixed;
  logic           [       1:0] s3_state_bits;
  logic                        s3_single;
  logic                        s3_double;
  wz_tile_state_e              s3_new_state;
  logic           [       3:0] s3_new_check;
  logic                        s3_poisoned;
  wz_tile_state_e              s3_answer;
  logic                        s3_line_poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_advance) begin
      s3_request_q <= s2_request_q;
      s3_tile_q    <= s2_tile_q;
      s3_op_q      <= s2_op;
      s3_line_q    <= clear_claim && !hit ? victim_line : hit_line;
      s3_block_q   <= s2_block_q;
    end
  end

  assign s3_code = ram_rdata[s3_tile_q*CodeW+:CodeW];

  wz_secded_dec #(
      .DATA_W(2)
  ) u_tile_dec (
      .dec_data      (s3_code[1:0]),
      .dec_check     (s3_code[5:2]),
      .dec_data_fixed(s3_state_bits),
      .dec_single    (s3_single),
      .dec_double    (s3_double)
  );

  assign s3_state_fixed = wz_tile_state_e'(s3_state_bits);

  // The state written back: the update, the corrected state, or raw after a loss
  always_comb begin
    s3_new_state = s3_state_fixed;
    if (s3_request_q.is_update) begin
      s3_new_state = s3_request_q.state;
    end else if (s3_double) begin
      s3_new_state = TSTATE_RAW;
    end
  end

  wz_secded_enc #(
      .DATA_W(2)
  ) u_tile_enc (
      .enc_data (s3_new_state),
      .enc_check(s3_new_check)
  );

  assign s3_line_poison = line_poison_q[s3_line_q] && (line_poison_tile_q[s3_line_q] == s3_tile_q);

  // Cleared tiles carry the code of state 0
  logic [3:0] cleared_check;

  wz_secded_enc #(
      .DATA_W(2)
  ) u_cleared_enc (
      .enc_data (TSTATE_CLEARED),
      .enc_check(cleared_check)
  );

  always_comb begin
    s3_ram_wdata = ram_rdata;
    if (s3_op_q == OP_RAM) begin
      s3_ram_wdata[s3_tile_q*CodeW+:CodeW] = {s3_new_check, s3_new_state};
    end else begin
      for (int t = 0; t < Tiles; t++) begin
        if (s3_op_q == OP_CLEAR_FULL || s3_request_q.clear_mask[t]) begin
          s3_ram_wdata[t*CodeW+:CodeW] = {cleared_check, TSTATE_CLEARED};
        end
      end
    end
  end

  assign s3_ram_write = s3_valid_q && (((s3_op_q == OP_RAM) && (s3_request_q.is_update || s3_single || s3_double)) ||
                                       s3_op_q == OP_CLEAR || s3_op_q == OP_CLEAR_FULL);

  always_comb begin
    s3_answer   = s3_state_fixed;
    s3_poisoned = 1'b0;
    case (s3_op_q)
      OP_RAM: begin
        s3_answer   = s3_double ? TSTATE_RAW : s3_state_fixed;
        s3_poisoned = s3_double || s3_line_poison;
      end
      OP_POISON_SLOT: begin
        s3_answer   = line_poison_state_q[s3_line_q];
        s3_poisoned = 1'b1;
      end
      default: begin
        s3_answer   = TSTATE_RAW;
        s3_poisoned = 1'b1;
      end
    endcase
  end

  logic                              state_valid_q;
  logic                              state_hiz_q;
  wz_ttab_state_t                    state_q;
  logic           [HIZ_REQ_ID_W-1:0] state_hiz_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= 1'b0;
      state_hiz_q   <= 1'b0;
    end else begin
      state_valid_q <= s3_valid_q && !s3_request_q.is_update && !s3_request_q.is_clear;
      state_hiz_q   <= s3_request_q.from_hiz;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      state_q.cache_entry <= s3_request_q.cache_entry;
      state_q.state       <= s3_answer;
      state_q.poisoned    <= s3_poisoned;
      state_hiz_id_q      <= s3_request_q.hiz_id;
    end
  end

  assign ttab_cache_state_valid = state_valid_q && !state_hiz_q;
  assign ttab_cache_state       = state_q;
  assign ttab_hiz_state_valid   = state_valid_q && state_hiz_q;
  assign ttab_hiz_state.id      = state_hiz_id_q;
  assign ttab_hiz_state.state   = state_q.state;

  // Fault record for an uncorrectable state
  logic          ecc_fault;
  wz_fault_rec_t ecc_fault_rec;
  logic          ecc_fault_ready;
  logic          ecc_fault_out_valid;
  logic          ecc_fault_out_ready;
  wz_fault_rec_t ecc_fault_out;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile-state base is used here
  wz_surface_t   s3_surface;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s3_surface             = front_all_surface[s3_request_q.surface];
  assign ecc_fault              = s3_valid_q && (s3_op_q == OP_RAM) && s3_double;
  assign ecc_fault_rec.cause    = FAULT_ECC_TTAB;
  assign ecc_fault_rec.addr     = s3_surface.tstate_base + ADDR_W'({s3_block_q, s3_tile_q[5:2]});
  assign ecc_fault_rec.surface  = s3_request_q.surface;
  assign ecc_fault_rec.tile_x   = s3_request_q.tile_x;
  assign ecc_fault_rec.tile_y   = s3_request_q.tile_y;
  assign ecc_fault_rec.draw_idx = '0;

  // Room is checked before a request enters this stage
  wz_fifo #(
      .WIDTH($bits(wz_fault_rec_t)),
      .DEPTH(FaultDepth)
  ) u_fault_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ecc_fault),
      .fifo_in_ready (ecc_fault_ready),
      .fifo_in_data  (ecc_fault_rec),
      .fifo_out_valid(ecc_fault_out_valid),
      .fifo_out_ready(ecc_fault_out_ready),
      .fifo_out_data (ecc_fault_out),
      .fifo_count    (fault_count)
  );

  // ===========================================================================
  // Line fill
  // ===========================================================================

  // A refill keeps the state of the poisoned tile
  for (genvar t = 0; t < Tiles; t++) begin : g_fill_encode
    logic [1:0] fill_state;
    logic [3:0] fill_check;

    assign fill_state = (miss_fill_refill && line_poison_tile_q[miss_fill_line] == 6'(t)) ?
        line_poison_state_q[miss_fill_line] : miss_fill_data[2*t+:2];

    wz_secded_enc #(
        .DATA_W(2)
    ) u_enc (
        .enc_data (fill_state),
        .enc_check(fill_check)
    );

    assign fill_line_wdata[t*CodeW+:CodeW] = {fill_check, fill_state};
  end

  // ===========================================================================
  // Write-back engine and the flush and invalidate walk
  // ===========================================================================

  typedef struct packed {
    logic [LineIdxW-1:0]   line;
    logic                  evict;
    logic                  force_drop;
    logic [SURF_IDX_W-1:0] surface;
    logic [BlockW-1:0]     block;
  } job_t;

  job_t                           job_in;
  job_t                           job_out;
  logic                           job_valid;
  logic                           job_out_valid;
  logic                           job_out_ready;
  logic          [           2:0] job_count;
  logic                           walk_job;
  logic          [  LineIdxW-1:0] walk_line_q;
  walk_state_e                    walk_state_q;
  logic                           walk_flush_q;
  logic          [SURF_IDX_W-1:0] walk_surface_q;
  logic                           flush_pending_q;
  logic                           inval_pending_q;
  logic          [SURF_IDX_W-1:0] inval_surface_q;
  logic                           walk_match;
  logic                           partner_pending_q;
  logic          [  LineIdxW-1:0] partner_line_q;
  logic                           partner_found;
  logic          [  LineIdxW-1:0] partner_line;
  logic                           partner_job;
  logic                           partner_settled;
  logic                           walk_step;
  logic                           walk_drop;

  logic                           wb_fault_valid;
  logic                           wb_fault_ready;
  wz_fault_rec_t                  wb_fault;
  logic                           wb_corrected;
  logic                           wb_idle;

  always_comb begin
    job_in = '0;
    if (partner_job) begin
      job_in.line       = partner_line_q;
      job_in.evict      = !walk_flush_q;
      job_in.force_drop = !walk_flush_q;
      job_in.surface    = line_surface_q[partner_line_q];
      job_in.block      = line_block_q[partner_line_q];
    end else if (walk_job) begin
      job_in.line       = walk_line_q;
      job_in.evict      = !walk_flush_q;
      job_in.force_drop = !walk_flush_q;
      job_in.surface    = line_surface_q[walk_line_q];
      job_in.block      = line_block_q[walk_line_q];
    end else begin
      job_in.line    = victim_line;
      job_in.evict   = 1'b1;
      job_in.surface = line_surface_q[victim_line];
      job_in.block   = line_block_q[victim_line];
    end
  end

  assign job_valid = start_evict || walk_job || partner_job;

  wz_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(4)
  ) u_job_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (job_valid),
      .fifo_in_ready (job_ready),
      .fifo_in_data  (job_in),
      .fifo_out_valid(job_out_valid),
      .fifo_out_ready(job_out_ready),
      .fifo_out_data (job_out),
      .fifo_count    (job_count)
  );

  wz_ttab_wb #(
      .LINES    (Lines),
      .LINE_BITS(LineBits)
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
      .ttab_mem_wr_valid   (ttab_mem_wr_valid),
      .mem_ttab_wr_ready   (mem_ttab_wr_ready),
      .ttab_mem_wr_req     (ttab_mem_wr_req),
      .ttab_mem_wdata_valid(ttab_mem_wdata_valid),
      .mem_ttab_wdata_ready(mem_ttab_wdata_ready),
      .ttab_mem_wdata      (ttab_mem_wdata),
      .mem_ttab_wresp_valid(mem_ttab_wresp_valid),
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

  // Walk every line once. New requests are held from the start, and the walk begins once the
  // parked requests and their misses have finished.
  assign walk_hold  = (walk_state_q != WALK_IDLE);
  assign freeze     = (walk_state_q == WALK_RUN) || (walk_state_q == WALK_WAIT);
  assign walk_match = walk_flush_q || (line_surface_q[walk_line_q] == walk_surface_q);

  // The other line of the same 32-byte beat follows at once, so the two writes merge
  always_comb begin
    logic [BlockW-1:0] partner_block;
    partner_block = line_block_q[walk_line_q] ^ BlockW'(1);
    partner_found = 1'b0;
    partner_line  = '0;
    for (int w = 0; w < Ways; w++) begin
      logic [LineIdxW-1:0] line;
      line = {partner_block[SetW-1:0], WayW'(w)};
      if (line_state_q[line] == LINE_VALID && line_dirty_q[line] &&
          line_surface_q[line] == line_surface_q[walk_line_q] && line_block_q[line] == partner_block) begin
        partner_found = 1'b1;
        partner_line  = line;
      end
    end
  end

  assign partner_settled = (line_state_q[partner_line_q] == LINE_VALID) && line_dirty_q[partner_line_q];
  assign partner_job = partner_pending_q && partner_settled && job_ready;

  always_comb begin
    walk_job  = 1'b0;
    walk_drop = 1'b0;
    walk_step = 1'b0;
    if (walk_state_q == WALK_RUN && !partner_pending_q) begin
      case (line_state_q[walk_line_q])
        LINE_VALID: begin
          if (walk_match && line_dirty_q[walk_line_q]) begin
            walk_job  = job_ready;
            walk_step = job_ready;
          end else begin
            walk_drop = walk_match && !walk_flush_q;
            walk_step = 1'b1;
          end
        end
        LINE_PARTIAL: begin
          walk_drop = walk_match && !walk_flush_q;
          walk_step = 1'b1;
        end
        LINE_FILLING, LINE_WRITEBACK: begin
          // An invalidate waits for the line to settle
          walk_step = !walk_match || walk_flush_q;
        end
        default: begin
          walk_step = 1'b1;
        end
      endcase
    end
  end

  logic flush_done_q;
  logic inval_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q      <= WALK_IDLE;
      walk_line_q       <= '0;
      walk_flush_q      <= 1'b0;
      walk_surface_q    <= '0;
      flush_pending_q   <= 1'b0;
      inval_pending_q   <= 1'b0;
      inval_surface_q   <= '0;
      flush_done_q      <= 1'b0;
      inval_done_q      <= 1'b0;
      partner_pending_q <= 1'b0;
      partner_line_q    <= '0;
    end else begin
      flush_done_q <= 1'b0;
      inval_done_q <= 1'b0;
      if (walk_job && partner_found) begin
        partner_pending_q <= 1'b1;
        partner_line_q    <= partner_line;
      end else if (partner_job || (partner_pending_q && !partner_settled)) begin
        partner_pending_q <= 1'b0;
      end
      if (ctrl_ttab_flush_req) begin
        flush_pending_q <= 1'b1;
      end
      if (front_ttab_surf_inval_valid) begin
        inval_pending_q <= 1'b1;
        inval_surface_q <= front_ttab_surf_inval_idx;
      end
      case (walk_state_q)
        WALK_IDLE: begin
          if (flush_pending_q || inval_pending_q) begin
            walk_state_q   <= WALK_START;
            walk_flush_q   <= flush_pending_q;
            walk_surface_q <= inval_surface_q;
            walk_line_q    <= '0;
            if (flush_pending_q) begin
              flush_pending_q <= ctrl_ttab_flush_req;
            end else begin
              inval_pending_q <= front_ttab_surf_inval_valid;
            end
          end
        end
        WALK_START: begin
          if (!s2_valid_q && !s3_valid_q && !park_head_valid && (miss_active == '0)) begin
            walk_state_q <= WALK_RUN;
          end
        end
        WALK_RUN: begin
          if (walk_step && !(walk_job && partner_found)) begin
            walk_line_q <= walk_line_q + 1'b1;
            if (walk_line_q == LineIdxW'(Lines - 1)) begin
              walk_state_q <= WALK_WAIT;
            end
          end
        end
        default: begin
          if (job_count == '0 && !job_valid && wb_idle) begin
            walk_state_q <= WALK_IDLE;
            flush_done_q <= walk_flush_q;
            inval_done_q <= !walk_flush_q;
          end
        end
      endcase
    end
  end

  assign ttab_ctrl_flush_done       = flush_done_q;
  assign ttab_front_surf_inval_done = inval_done_q;

  // ===========================================================================
  // Line status updates
  // ===========================================================================

  // A write-back that frees the victim of a miss hands the line straight to its fill
  logic             evict_take;
  logic [MissW-1:0] evict_miss;

  always_comb begin
    evict_take = 1'b0;
    evict_miss = '0;
    for (int m = Misses - 1; m >= 0; m--) begin
      if (wb_done_valid && wb_done_evict && !wb_kept && miss_evicting[m] && miss_line[m] == wb_done_line) begin
        evict_take = 1'b1;
        evict_miss = MissW'(m);
      end
    end
  end

  logic s3_clears_poison;

  assign s3_clears_poison = s3_valid_q && (s3_op_q == OP_CLEAR) &&
      s3_request_q.clear_mask[line_poison_tile_q[s3_line_q]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < Lines; l++) begin
        line_state_q[l] <= LINE_INVALID;
      end
      line_dirty_q  <= '0;
      line_pinned_q <= '0;
      line_poison_q <= '0;
    end else begin
      // Fill finished. A failed first read stays filling for its refill.
      if (miss_fill_taken) begin
        if (!miss_fill_error) begin
          line_state_q[miss_fill_line] <= LINE_VALID;
          line_dirty_q[miss_fill_line] <= miss_fill_refill;
        end else if (!miss_fill_refill) begin
          line_poison_q[miss_fill_line] <= 1'b1;
        end else begin
          line_state_q[miss_fill_line] <= LINE_PARTIAL;
        end
      end

      // Write-back answered
      if (wb_done_valid) begin
        if (wb_kept) begin
          line_state_q[wb_done_line]  <= LINE_VALID;
          line_dirty_q[wb_done_line]  <= 1'b1;
          line_pinned_q[wb_done_line] <= 1'b1;
        end else if (evict_take) begin
          line_state_q[wb_done_line]  <= LINE_FILLING;
          line_dirty_q[wb_done_line]  <= 1'b0;
          line_pinned_q[wb_done_line] <= 1'b0;
          line_poison_q[wb_done_line] <= 1'b0;
        end else if (wb_done_evict) begin
          line_state_q[wb_done_line] <= LINE_INVALID;
        end else begin
          line_state_q[wb_done_line]  <= LINE_VALID;
          line_dirty_q[wb_done_line]  <= 1'b0;
          line_pinned_q[wb_done_line] <= 1'b0;
        end
      end

      // Request stage allocates, evicts or claims a line
      if (start_fill) begin
        line_state_q[miss_alloc_line] <= LINE_FILLING;
        if (!start_refill) begin
          line_dirty_q[miss_alloc_line]  <= 1'b0;
          line_pinned_q[miss_alloc_line] <= 1'b0;
          line_poison_q[miss_alloc_line] <= 1'b0;
        end
      end
      if (start_evict) begin
        line_state_q[victim_line] <= LINE_WRITEBACK;
      end
      if (clear_claim) begin
        line_state_q[hit?hit_line : victim_line]  <= LINE_VALID;
        line_dirty_q[hit?hit_line : victim_line]  <= 1'b1;
        line_pinned_q[hit?hit_line : victim_line] <= 1'b0;
        line_poison_q[hit?hit_line : victim_line] <= 1'b0;
      end

      // Request writes and lost states
      if (s3_ram_write) begin
        line_dirty_q[s3_line_q] <= 1'b1;
      end
      if (s3_valid_q && s3_op_q == OP_POISON_SLOT && s3_request_q.is_update) begin
        line_dirty_q[s3_line_q] <= 1'b1;
      end
      if (s3_clears_poison) begin
        line_poison_q[s3_line_q] <= 1'b0;
      end
      if (ecc_fault && !line_poison_q[s3_line_q]) begin
        line_poison_q[s3_line_q] <= 1'b1;
      end

      // Walk
      if (walk_job) begin
        line_state_q[walk_line_q] <= LINE_WRITEBACK;
      end
      if (partner_job) begin
        line_state_q[partner_line_q] <= LINE_WRITEBACK;
      end
      if (walk_drop) begin
        line_state_q[walk_line_q] <= LINE_INVALID;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_fill && !start_refill) begin
      line_surface_q[miss_alloc_line]      <= s2_request_q.surface;
      line_block_q[miss_alloc_line]        <= s2_block_q;
      line_poison_tile_q[miss_alloc_line]  <= s2_tile_q;
      line_poison_state_q[miss_alloc_line] <= TSTATE_RAW;
    end
    if (evict_take) begin
      line_surface_q[wb_done_line]      <= miss_surface[evict_miss];
      line_block_q[wb_done_line]        <= miss_block[evict_miss];
      line_poison_tile_q[wb_done_line]  <= miss_tile[evict_miss];
      line_poison_state_q[wb_done_line] <= TSTATE_RAW;
    end
    if (clear_claim && !hit) begin
      line_surface_q[victim_line] <= s2_request_q.surface;
      line_block_q[victim_line]   <= s2_block_q;
    end
    if (s3_valid_q && s3_op_q == OP_POISON_SLOT && s3_request_q.is_update) begin
      line_poison_state_q[s3_line_q] <= s3_request_q.state;
    end
    if (ecc_fault && !line_poison_q[s3_line_q]) begin
      line_poison_tile_q[s3_line_q] <= s3_tile_q;
    end
  end

  // ===========================================================================
  // Faults, corrections and idle
  // ===========================================================================

  logic          fault_valid_q;
  wz_fault_rec_t fault_q;
  logic          fault_last_wb_q;
  logic          fault_take_wb;
  logic          fault_load;

  assign fault_load          = !fault_valid_q || ctrl_ttab_fault_ready;
  assign fault_take_wb       = wb_fault_valid && (!ecc_fault_out_valid || !fault_last_wb_q);
  assign ecc_fault_out_ready = fault_load && !fault_take_wb;
  assign wb_fault_ready      = fault_load && fault_take_wb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q   <= 1'b0;
      fault_last_wb_q <= 1'b0;
    end else if (fault_load) begin
      fault_valid_q <= ecc_fault_out_valid || wb_fault_valid;
      if (ecc_fault_out_valid || wb_fault_valid) begin
        fault_last_wb_q <= fault_take_wb;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fault_load) begin
      fault_q <= fault_take_wb ? wb_fault : ecc_fault_out;
    end
  end

  assign ttab_ctrl_fault_valid = fault_valid_q;
  assign ttab_ctrl_fault       = fault_q;

  // Corrections from both sources, one count per cycle
  logic [1:0] corrected_pending_q;
  logic       s3_corrected;

  assign s3_corrected = s3_valid_q && (s3_op_q == OP_RAM) && s3_single;

  // Fast clear, lines handed to the pipeline and not yet written
  logic       clear_quiet;
  logic       clear_settled;
  logic       clear_busy;
  logic [4:0] clear_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_open_q <= '0;
    end else begin
      clear_open_q <= clear_open_q + 5'(clear_req_valid && clear_req_ready) -
          5'(s3_valid_q && s3_request_q.is_clear);
    end
  end

  assign clear_settled = (clear_open_q == '0);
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
      .clear_busy            (clear_busy),
      .clear_req_valid       (clear_req_valid),
      .clear_req_ready       (clear_req_ready),
      .clear_req_surface     (clear_req_surface),
      .clear_req_tile_x      (clear_req_tile_x),
      .clear_req_tile_y      (clear_req_tile_y),
      .clear_req_single      (clear_req_single),
      .clear_req_mask        (clear_req_mask)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_pending_q <= '0;
    end else begin
      corrected_pending_q <= corrected_pending_q + 2'(s3_corrected) + 2'(wb_corrected) -
          2'(corrected_pending_q != '0);
    end
  end

  assign ttab_ctrl_ecc_corrected = (corrected_pending_q != '0);

  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !in_valid && (in_count == '0) && !s1_valid_q && !s2_valid_q && !s3_valid_q && !state_valid_q &&
          (park_count == '0) && (miss_active == '0) && !clear_busy && (walk_state_q == WALK_IDLE) && !flush_pending_q && !inval_pending_q &&
          (job_count == '0) && wb_idle && (fault_count == '0) && !fault_valid_q && (corrected_pending_q == '0);
    end
  end

  assign ttab_ctrl_idle = idle_q;

  /* verilator lint_off UNUSEDSIGNAL */  // kept for the bound checker
  logic unused_ecc_fault_ready;
  logic unused_clear_single;
  assign unused_ecc_fault_ready = ecc_fault_ready;
  assign unused_clear_single    = s3_request_q.clear_single;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
