// =============================================================================
// wz_tile_table.sv : Tile-state cache with SECDED per tile
// =============================================================================

// Requests are handled in arrival order, and an update offered in the same cycle as a
// lookup goes first. A miss holds the requests behind it until its line is filled.
module wz_tile_table
  import wz_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // the tile table is the same size in every build
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  wz_surface_t     [  SURFACES-1:0] front_all_surface,
    input  logic                             cache_ttab_lookup_valid,
    output logic                             ttab_cache_lookup_ready,
    input  wz_ttab_lookup_t                  cache_ttab_lookup,
    output logic                             ttab_cache_state_valid,
    output wz_ttab_state_t                   ttab_cache_state,
    input  logic                             cache_ttab_update_valid,
    output logic                             ttab_cache_update_ready,
    input  wz_ttab_update_t                  cache_ttab_update,
    input  logic                             hiz_ttab_lookup_valid,
    output logic                             ttab_hiz_lookup_ready,
    input  wz_hiz_ttab_lookup_t              hiz_ttab_lookup,
    output logic                             ttab_hiz_state_valid,
    output wz_hiz_ttab_state_t               ttab_hiz_state,
    input  logic                             hiz_ttab_update_valid,
    output logic                             ttab_hiz_update_ready,
    input  wz_ttab_update_t                  hiz_ttab_update,
    output logic                             ttab_mem_rd_valid,
    input  logic                             mem_ttab_rd_ready,
    output wz_mem_req_t                      ttab_mem_rd_req,
    input  logic                             mem_ttab_rdata_valid,
    input  wz_mem_rdata_t                    mem_ttab_rdata,
    output logic                             ttab_mem_wr_valid,
    input  logic                             mem_ttab_wr_ready,
    output wz_mem_req_t                      ttab_mem_wr_req,
    output logic                             ttab_mem_wdata_valid,
    input  logic                             mem_ttab_wdata_ready,
    output wz_mem_wdata_t                    ttab_mem_wdata,
    input  logic                             mem_ttab_wresp_valid,
    input  wz_mem_wresp_t                    mem_ttab_wresp,
    input  logic                             ctrl_ttab_flush_req,
    output logic                             ttab_ctrl_flush_done,
    input  logic                             front_ttab_surf_inval_valid,
    input  logic            [SURF_IDX_W-1:0] front_ttab_surf_inval_idx,
    output logic                             ttab_front_surf_inval_done,
    output logic                             ttab_ctrl_fault_valid,
    input  logic                             ctrl_ttab_fault_ready,
    output wz_fault_rec_t                    ttab_ctrl_fault,
    output logic                             ttab_ctrl_ecc_corrected,
    output logic                             ttab_ctrl_idle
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

  typedef enum logic [2:0] {
    LINE_INVALID,
    LINE_FILLING,
    LINE_VALID,
    LINE_PARTIAL,
    LINE_WRITEBACK
  } line_state_e;

  typedef enum logic [1:0] {
    OP_RAM,
    OP_POISON_SLOT,
    OP_FILL_FAILED
  } op_e;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_START,
    WALK_RUN,
    WALK_WAIT
  } walk_state_e;

  typedef struct packed {
    logic                     is_update;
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

  line_state_e    [Lines-1:0]                 line_state_q;
  logic           [Lines-1:0][SURF_IDX_W-1:0] line_surface_q;
  logic           [Lines-1:0][    BlockW-1:0] line_block_q;
  logic           [Lines-1:0]                 line_dirty_q;
  logic           [Lines-1:0]                 line_pinned_q;
  logic           [Lines-1:0]                 line_poison_q;
  logic           [Lines-1:0][           5:0] line_poison_tile_q;
  wz_tile_state_e [Lines-1:0]                 line_poison_state_q;

  // ===========================================================================
  // Input, one request stream
  // ===========================================================================

  request_t                                   in_request;
  request_t                                   head_request;
  logic                                       in_valid;
  logic                                       in_ready;
  logic                                       head_valid;
  logic                                       head_ready;
  logic           [      2:0]                 in_count;

  // Updates go ahead of lookups, and the two sources take turns within each kind
  logic prefer_hiz_q;
  logic take_cache_update;
  logic take_hiz_update;
  logic take_cache_lookup;
  logic take_hiz_lookup;
  logic any_update;

  assign in_valid   = cache_ttab_update_valid || hiz_ttab_update_valid || cache_ttab_lookup_valid ||
      hiz_ttab_lookup_valid;
  assign any_update = cache_ttab_update_valid || hiz_ttab_update_valid;

  assign take_cache_update = cache_ttab_update_valid && (!prefer_hiz_q || !hiz_ttab_update_valid);
  assign take_hiz_update   = hiz_ttab_update_valid && !take_cache_update;
  assign take_cache_lookup = !any_update && cache_ttab_lookup_valid && (!prefer_hiz_q || !hiz_ttab_lookup_valid);
  assign take_hiz_lookup   = !any_update && hiz_ttab_lookup_valid && !take_cache_lookup;

  always_comb begin
    in_request = '0;
    if (take_cache_update) begin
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
    end else if (in_valid && in_ready) begin
      prefer_hiz_q <= !(take_hiz_update || take_hiz_lookup);
    end
  end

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
    end
  end

  // ===========================================================================
  // Stage 2: tag compare, miss handling
  // ===========================================================================

  logic                       s2_valid_q;
  request_t                   s2_request_q;
  logic        [  BlockW-1:0] s2_block_q;
  logic        [         5:0] s2_tile_q;
  logic        [    SetW-1:0] s2_set;
  logic                       s2_ready;
  logic                       s2_advance;
  op_e                        s2_op;

  logic                       freeze;
  logic                       s3_valid_q;
  logic        [LineIdxW-1:0] s3_line_q;
  logic                       wb_ram_read;
  logic        [LineIdxW-1:0] wb_ram_addr;
  logic                       fill_busy_q;
  logic                       fill_failed_q;
  logic        [LineIdxW-1:0] fill_line_q;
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

  logic                       start_fill;
  logic                       start_refill;
  logic        [LineIdxW-1:0] start_fill_line;
  logic                       start_evict;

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

  // Victim: an invalid way, then a clean one, then a dirty one to write back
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
      line = {s2_set, WayW'(w)};
      if (!(s3_valid_q && s3_line_q == line)) begin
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

  // What the head request does this cycle
  always_comb begin
    s2_advance      = 1'b0;
    s2_op           = OP_RAM;
    start_fill      = 1'b0;
    start_refill    = 1'b0;
    start_fill_line = victim_line;
    start_evict     = 1'b0;
    if (s2_valid_q && !freeze) begin
      if (fill_failed_q && hit && hit_line == fill_line_q) begin
        s2_advance = 1'b1;
        s2_op      = OP_FILL_FAILED;
      end else if (hit && hit_state == LINE_VALID) begin
        s2_advance = !hazard && !wb_ram_read && (fault_count < 3'(FaultDepth - 1));
        s2_op      = OP_RAM;
      end else if (hit && hit_state == LINE_PARTIAL && line_poison_tile_q[hit_line] == s2_tile_q) begin
        s2_advance = !hazard;
        s2_op      = OP_POISON_SLOT;
      end else if (hit && hit_state == LINE_PARTIAL) begin
        start_fill      = !fill_busy_q && !hazard;
        start_refill    = 1'b1;
        start_fill_line = hit_line;
      end else if (!hit && victim_found && !victim_dirty) begin
        start_fill = !fill_busy_q;
      end else if (!hit && victim_found && victim_dirty) begin
        start_evict = job_ready;
      end
    end
  end

  assign s2_ready = !s2_valid_q || s2_advance;
  assign s1_ready = s2_ready || !s1_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_ready && s1_valid_q) begin
      s2_request_q <= s1_request_q;
      s2_block_q   <= s1_block_q;
      s2_tile_q    <= s1_tile_q;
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
  logic                fill_data_valid_q;

  // The write-back engine reads first, the head request waits a cycle
  assign ram_read   = wb_ram_read || (s2_advance && s2_op == OP_RAM);
  assign ram_raddr  = wb_ram_read ? wb_ram_addr : hit_line;

  // A fill waits for a cycle without a request write
  assign fill_write = fill_data_valid_q && !s3_ram_write;
  assign ram_write  = s3_ram_write || fill_write;
  assign ram_waddr  = s3_ram_write ? s3_line_q : fill_line_q;
  assign ram_wdata  = s3_ram_write ? s3_ram_wdata : fill_line_wdata;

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
      s3_line_q    <= hit_line;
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

  always_comb begin
    s3_ram_wdata = ram_rdata;
    s3_ram_wdata[s3_tile_q*CodeW+:CodeW] = {s3_new_check, s3_new_state};
  end

  assign s3_ram_write = s3_valid_q && (s3_op_q == OP_RAM) && (s3_request_q.is_update || s3_single || s3_double);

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

  logic                     state_valid_q;
  logic                     state_hiz_q;
  wz_ttab_state_t           state_q;
  logic [HIZ_REQ_ID_W-1:0]  state_hiz_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= 1'b0;
      state_hiz_q   <= 1'b0;
    end else begin
      state_valid_q <= s3_valid_q && !s3_request_q.is_update;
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

  logic                fill_req_valid_q;
  wz_mem_req_t         fill_req_q;
  logic                fill_refill_q;
  logic        [127:0] fill_data_q;
  logic                fill_error_q;
  logic                fill_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_busy_q       <= 1'b0;
      fill_req_valid_q  <= 1'b0;
      fill_data_valid_q <= 1'b0;
      fill_failed_q     <= 1'b0;
    end else begin
      if (start_fill) begin
        fill_busy_q      <= 1'b1;
        fill_req_valid_q <= 1'b1;
      end else if (fill_req_valid_q && mem_ttab_rd_ready) begin
        fill_req_valid_q <= 1'b0;
      end
      if (mem_ttab_rdata_valid && fill_busy_q && !fill_data_valid_q) begin
        fill_data_valid_q <= 1'b1;
      end else if (fill_done) begin
        fill_data_valid_q <= 1'b0;
        fill_busy_q       <= 1'b0;
      end
      if (fill_done && fill_error_q && fill_refill_q) begin
        fill_failed_q <= 1'b1;
      end else if (s2_advance && s2_op == OP_FILL_FAILED) begin
        fill_failed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_fill) begin
      fill_line_q           <= start_fill_line;
      fill_refill_q         <= start_refill;
      fill_req_q.id         <= AXI_ID_W'(FillId);
      fill_req_q.obj        <= OBJ_TSTATE;
      fill_req_q.surface    <= s2_request_q.surface;
      fill_req_q.tile_x     <= s2_request_q.tile_x;
      fill_req_q.tile_y     <= s2_request_q.tile_y;
      fill_req_q.first_beat <= '0;
      fill_req_q.beats      <= 7'd1;
    end
    if (mem_ttab_rdata_valid && fill_busy_q && !fill_data_valid_q) begin
      fill_data_q  <= mem_ttab_rdata.data[127:0];
      fill_error_q <= mem_ttab_rdata.error;
    end
  end

  assign ttab_mem_rd_valid = fill_req_valid_q;
  assign ttab_mem_rd_req = fill_req_q;

  // A failed read leaves only the poisoned tile. A refill keeps that tile's state.
  assign fill_done = fill_write || (fill_data_valid_q && fill_error_q);

  for (genvar t = 0; t < Tiles; t++) begin : g_fill_encode
    logic [1:0] fill_state;
    logic [3:0] fill_check;

    assign fill_state = (fill_refill_q && line_poison_tile_q[fill_line_q] == 6'(t)) ?
        line_poison_state_q[fill_line_q] : fill_data_q[2*t+:2];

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

  logic                           wb_done_valid;
  logic          [  LineIdxW-1:0] wb_done_line;
  logic                           wb_done_evict;
  logic                           wb_done_force;
  logic                           wb_done_error;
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

  // Walk every line once, with requests held while it runs
  assign freeze     = (walk_state_q != WALK_IDLE);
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
  assign partner_job     = partner_pending_q && partner_settled && job_ready;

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
          if (!s3_valid_q) begin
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < Lines; l++) begin
        line_state_q[l] <= LINE_INVALID;
      end
      line_dirty_q  <= '0;
      line_pinned_q <= '0;
      line_poison_q <= '0;
    end else begin
      // Fill finished
      if (fill_done) begin
        if (!fill_error_q) begin
          line_state_q[fill_line_q] <= LINE_VALID;
          line_dirty_q[fill_line_q] <= fill_refill_q;
        end else if (!fill_refill_q) begin
          line_state_q[fill_line_q]  <= LINE_PARTIAL;
          line_poison_q[fill_line_q] <= 1'b1;
        end else begin
          line_state_q[fill_line_q] <= LINE_PARTIAL;
        end
      end

      // Write-back answered
      if (wb_done_valid) begin
        if (wb_done_error && !wb_done_force) begin
          line_state_q[wb_done_line]  <= LINE_VALID;
          line_dirty_q[wb_done_line]  <= 1'b1;
          line_pinned_q[wb_done_line] <= 1'b1;
        end else if (wb_done_evict) begin
          line_state_q[wb_done_line] <= LINE_INVALID;
        end else begin
          line_state_q[wb_done_line]  <= LINE_VALID;
          line_dirty_q[wb_done_line]  <= 1'b0;
          line_pinned_q[wb_done_line] <= 1'b0;
        end
      end

      // Head request allocates or evicts
      if (start_fill) begin
        line_state_q[start_fill_line] <= LINE_FILLING;
        if (!start_refill) begin
          line_dirty_q[start_fill_line]  <= 1'b0;
          line_pinned_q[start_fill_line] <= 1'b0;
          line_poison_q[start_fill_line] <= 1'b0;
        end
      end
      if (start_evict) begin
        line_state_q[victim_line] <= LINE_WRITEBACK;
      end

      // Request writes and lost states
      if (s3_ram_write) begin
        line_dirty_q[s3_line_q] <= 1'b1;
      end
      if (s3_valid_q && s3_op_q == OP_POISON_SLOT && s3_request_q.is_update) begin
        line_dirty_q[s3_line_q] <= 1'b1;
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
      line_surface_q[start_fill_line]      <= s2_request_q.surface;
      line_block_q[start_fill_line]        <= s2_block_q;
      line_poison_tile_q[start_fill_line]  <= s2_tile_q;
      line_poison_state_q[start_fill_line] <= TSTATE_RAW;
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
          !fill_busy_q && (walk_state_q == WALK_IDLE) && !flush_pending_q && !inval_pending_q &&
          (job_count == '0) && wb_idle && (fault_count == '0) && !fault_valid_q && (corrected_pending_q == '0);
    end
  end

  assign ttab_ctrl_idle = idle_q;

  /* verilator lint_off UNUSEDSIGNAL */  // kept for the bound checker
  logic        unused_ecc_fault_ready;
  logic [11:0] unused_rdata_fields;
  assign unused_ecc_fault_ready = ecc_fault_ready;
  assign unused_rdata_fields    = {mem_ttab_rdata.id, mem_ttab_rdata.beat};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
