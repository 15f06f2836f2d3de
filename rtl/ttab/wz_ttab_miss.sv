// =============================================================================
// wz_ttab_miss.sv : Tile-table line misses in flight
// =============================================================================

module wz_ttab_miss
  import wz_pkg::*;
#(
    parameter int unsigned MISSES     = 4,
    parameter int unsigned LINE_IDX_W = 7,
    parameter int unsigned BLOCK_W    = 14,
    parameter int unsigned FILL_ID    = 32
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               miss_alloc_valid,
    input  logic                                               miss_alloc_evict,
    input  logic                                               miss_alloc_refill,
    input  logic          [    LINE_IDX_W-1:0]                 miss_alloc_line,
    input  logic          [    SURF_IDX_W-1:0]                 miss_alloc_surface,
    input  logic          [       BLOCK_W-1:0]                 miss_alloc_block,
    input  logic          [  TILE_COORD_W-1:0]                 miss_alloc_tile_x,
    input  logic          [  TILE_COORD_W-1:0]                 miss_alloc_tile_y,
    input  logic          [               5:0]                 miss_alloc_tile,
    input  logic          [$clog2(MISSES)-1:0]                 miss_alloc_idx,
    input  logic                                               miss_park_valid,
    input  logic          [$clog2(MISSES)-1:0]                 miss_park_idx,
    input  logic                                               miss_leave_valid,
    input  logic          [$clog2(MISSES)-1:0]                 miss_leave_idx,
    output logic          [        MISSES-1:0]                 miss_active,
    output logic          [        MISSES-1:0]                 miss_done,
    output logic          [        MISSES-1:0]                 miss_failed,
    output logic          [        MISSES-1:0]                 miss_retry,
    output logic          [        MISSES-1:0]                 miss_evicting,
    output logic          [        MISSES-1:0][LINE_IDX_W-1:0] miss_line,
    output logic          [        MISSES-1:0][SURF_IDX_W-1:0] miss_surface,
    output logic          [        MISSES-1:0][   BLOCK_W-1:0] miss_block,
    output logic          [        MISSES-1:0][           5:0] miss_tile,
    input  logic                                               miss_wb_done_valid,
    input  logic          [    LINE_IDX_W-1:0]                 miss_wb_done_line,
    input  logic                                               miss_wb_done_kept,
    output logic                                               ttab_mem_rd_valid,
    input  logic                                               mem_ttab_rd_ready,
    output wz_mem_req_t                                        ttab_mem_rd_req,
    input  logic                                               mem_ttab_rdata_valid,
    input  wz_mem_rdata_t                                      mem_ttab_rdata,
    output logic                                               miss_fill_valid,
    output logic          [    LINE_IDX_W-1:0]                 miss_fill_line,
    output logic          [             127:0]                 miss_fill_data,
    output logic                                               miss_fill_error,
    output logic                                               miss_fill_refill,
    input  logic                                               miss_fill_taken
);

  localparam int unsigned MissW = $clog2(MISSES);
  localparam int unsigned CountW = 4;

  typedef enum logic [2:0] {
    MISS_IDLE,
    MISS_EVICT,
    MISS_READ,
    MISS_WAIT,
    MISS_DATA,
    MISS_DONE
  } miss_state_e;

  typedef struct packed {
    logic [SURF_IDX_W-1:0]   surface;
    logic [BLOCK_W-1:0]      block;
    logic [LINE_IDX_W-1:0]   line;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [5:0]              tile;
    logic                    refill;
    logic                    error;
    logic                    failed;
    logic                    retry;
  } miss_entry_t;

  miss_state_e [MISSES-1:0]             state_q;
  miss_entry_t [MISSES-1:0]             entry_q;
  logic        [MISSES-1:0][CountW-1:0] parked_q;
  logic        [MISSES-1:0][     127:0] data_q;

  for (genvar m = 0; m < MISSES; m++) begin : g_status
    assign miss_active[m]   = (state_q[m] != MISS_IDLE);
    assign miss_done[m]     = (state_q[m] == MISS_DONE);
    assign miss_failed[m]   = entry_q[m].failed;
    assign miss_retry[m]    = entry_q[m].retry;
    assign miss_evicting[m] = (state_q[m] == MISS_EVICT);
    assign miss_line[m]     = entry_q[m].line;
    assign miss_surface[m]  = entry_q[m].surface;
    assign miss_block[m]    = entry_q[m].block;
    assign miss_tile[m]     = entry_q[m].tile;
  end

  // ===========================================================================
  // Read requests, one presented at a time
  // ===========================================================================

  logic             read_valid_q;
  logic [MissW-1:0] read_idx_q;
  logic             read_pick;
  logic [MissW-1:0] read_pick_idx;
  logic             read_taken;

  assign read_taken = read_valid_q && mem_ttab_rd_ready;

  always_comb begin
    read_pick     = 1'b0;
    read_pick_idx = '0;
    for (int m = MISSES - 1; m >= 0; m--) begin
      if (state_q[m] == MISS_READ && !(read_valid_q && read_idx_q == MissW'(m))) begin
        read_pick     = 1'b1;
        read_pick_idx = MissW'(m);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_idx_q   <= '0;
    end else if (!read_valid_q || read_taken) begin
      read_valid_q <= read_pick;
      read_idx_q   <= read_pick_idx;
    end
  end

  always_comb begin
    ttab_mem_rd_req            = '0;
    ttab_mem_rd_req.id         = AXI_ID_W'(FILL_ID + int'(read_idx_q));
    ttab_mem_rd_req.obj        = OBJ_TSTATE;
    ttab_mem_rd_req.surface    = entry_q[read_idx_q].surface;
    ttab_mem_rd_req.tile_x     = entry_q[read_idx_q].tile_x;
    ttab_mem_rd_req.tile_y     = entry_q[read_idx_q].tile_y;
    ttab_mem_rd_req.first_beat = '0;
    ttab_mem_rd_req.beats      = 7'd1;
  end

  assign ttab_mem_rd_valid = read_valid_q;

  // ===========================================================================
  // Fill data, written into the line RAM one entry at a time
  // ===========================================================================

  logic [MissW-1:0] rdata_idx;
  logic             fill_pick;
  logic [MissW-1:0] fill_idx;

  assign rdata_idx = MissW'(mem_ttab_rdata.id - AXI_ID_W'(FILL_ID));

  always_comb begin
    fill_pick = 1'b0;
    fill_idx  = '0;
    for (int m = MISSES - 1; m >= 0; m--) begin
      if (state_q[m] == MISS_DATA) begin
        fill_pick = 1'b1;
        fill_idx  = MissW'(m);
      end
    end
  end

  assign miss_fill_valid  = fill_pick;
  assign miss_fill_line   = entry_q[fill_idx].line;
  assign miss_fill_data   = data_q[fill_idx];
  assign miss_fill_error  = entry_q[fill_idx].error;
  assign miss_fill_refill = entry_q[fill_idx].refill;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  for (genvar m = 0; m < MISSES; m++) begin : g_entry
    logic alloc_here;
    logic park_here;
    logic leave_here;
    logic wb_here;
    logic data_here;
    logic fill_here;
    logic [CountW-1:0] parked_next;

    assign alloc_here = miss_alloc_valid && (miss_alloc_idx == MissW'(m));
    assign park_here = miss_park_valid && (miss_park_idx == MissW'(m));
    assign leave_here = miss_leave_valid && (miss_leave_idx == MissW'(m));
    assign wb_here    = miss_wb_done_valid && (state_q[m] == MISS_EVICT) && (miss_wb_done_line == entry_q[m].line);
    assign data_here  = mem_ttab_rdata_valid && (state_q[m] == MISS_WAIT) && (rdata_idx == MissW'(m));
    assign fill_here = miss_fill_taken && (fill_idx == MissW'(m));
    assign parked_next = parked_q[m] + CountW'(park_here) - CountW'(leave_here);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[m]  <= MISS_IDLE;
        parked_q[m] <= '0;
      end else begin
        parked_q[m] <= parked_next;
        unique case (state_q[m])
          MISS_IDLE: begin
            if (alloc_here) begin
              state_q[m] <= miss_alloc_evict ? MISS_EVICT : MISS_READ;
            end
          end
          MISS_EVICT: begin
            if (wb_here) begin
              state_q[m] <= miss_wb_done_kept ? MISS_DONE : MISS_READ;
            end
          end
          MISS_READ: begin
            if (read_taken && read_idx_q == MissW'(m)) begin
              state_q[m] <= MISS_WAIT;
            end
          end
          MISS_WAIT: begin
            if (data_here) begin
              state_q[m] <= MISS_DATA;
            end
          end
          MISS_DATA: begin
            // A failed first read is tried once more as a refill that keeps the poisoned tile
            if (fill_here) begin
              state_q[m] <= (entry_q[m].error && !entry_q[m].refill) ? MISS_READ : MISS_DONE;
            end
          end
          MISS_DONE: begin
            if (parked_next == '0) begin
              state_q[m] <= MISS_IDLE;
            end
          end
          default: begin
            state_q[m] <= MISS_IDLE;
          end
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        entry_q[m].surface <= miss_alloc_surface;
        entry_q[m].block   <= miss_alloc_block;
        entry_q[m].line    <= miss_alloc_line;
        entry_q[m].tile_x  <= miss_alloc_tile_x;
        entry_q[m].tile_y  <= miss_alloc_tile_y;
        entry_q[m].tile    <= miss_alloc_tile;
        entry_q[m].refill  <= miss_alloc_refill;
        entry_q[m].error   <= 1'b0;
        entry_q[m].failed  <= 1'b0;
        entry_q[m].retry   <= 1'b0;
      end
      if (wb_here && miss_wb_done_kept) begin
        entry_q[m].retry <= 1'b1;
      end
      if (data_here) begin
        data_q[m]        <= mem_ttab_rdata.data[127:0];
        entry_q[m].error <= mem_ttab_rdata.error;
      end
      if (fill_here && entry_q[m].error) begin
        entry_q[m].failed <= entry_q[m].refill;
        entry_q[m].refill <= 1'b1;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // single-beat reads
  logic unused_beat;
  assign unused_beat = ^mem_ttab_rdata.beat;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
