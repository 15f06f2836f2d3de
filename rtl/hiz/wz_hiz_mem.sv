// =============================================================================
// wz_hiz_mem.sv : HiZ line fills, tile-state queries and write-backs
// =============================================================================

module wz_hiz_mem
  import wz_pkg::*;
  import wz_hiz_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Fill slots
    input  logic                           fill_alloc_valid,
    output logic                           fill_alloc_ready,
    input  logic [HIZ_LINE_MAX_W-1:0]      fill_alloc_line,
    input  logic [    SURF_IDX_W-1:0]      fill_alloc_surface,
    input  logic [  LINE_INDEX_W-1:0]      fill_alloc_line_index,
    input  logic [    HIZ_SLOT_W-1:0]      fill_alloc_req_slot,
    output logic                           fill_install_valid,
    output logic [    HIZ_FILL_W-1:0]      fill_install_slot,
    output logic [HIZ_LINE_MAX_W-1:0]      fill_install_line,
    output logic [    SURF_IDX_W-1:0]      fill_install_surface,
    output logic [  LINE_INDEX_W-1:0]      fill_install_line_index,
    input  logic                           fill_install_take,
    input  logic                           fill_release_valid,
    input  logic [    HIZ_FILL_W-1:0]      fill_release_slot,
    input  logic [    HIZ_FILL_W-1:0]      pipe_fill_slot,
    output logic [    AXI_DATA_W-1:0]      fill_pipe_data,
    output logic [HIZ_LINE_TILES-1:0][1:0] fill_pipe_states,
    output logic                           fill_pipe_error,
    output logic [HIZ_LINE_TILES-1:0]      fill_pipe_poison,
    output logic [    HIZ_SLOT_W-1:0]      fill_pipe_req_slot,
    output logic [    SURF_IDX_W-1:0]      fill_pipe_surface,
    output logic [  LINE_INDEX_W-1:0]      fill_pipe_line_index,
    output logic [     HIZ_FILLS-1:0]      fill_busy,

    // Write-back slots
    output logic                                                wb_alloc_ready,
    output logic         [      HIZ_WB_W-1:0]                   wb_alloc_id,
    input  logic                                                wb_alloc_take,
    input  logic         [HIZ_LINE_MAX_W-1:0]                   wb_alloc_line,
    input  hiz_wb_kind_e                                        wb_alloc_kind,
    input  logic         [    SURF_IDX_W-1:0]                   wb_alloc_surface,
    input  logic         [  LINE_INDEX_W-1:0]                   wb_alloc_line_index,
    input  logic                                                wb_push_valid,
    input  logic         [      HIZ_WB_W-1:0]                   wb_push_id,
    input  logic         [    AXI_DATA_W-1:0]                   wb_push_data,
    input  logic         [    AXI_STRB_W-1:0]                   wb_push_strb,
    output logic         [               2:0]                   wb_queue_count,
    output logic                                                wb_done_valid,
    output logic         [HIZ_LINE_MAX_W-1:0]                   wb_done_line,
    output hiz_wb_kind_e                                        wb_done_kind,
    output logic                                                wb_done_error,
    output logic         [       HIZ_WBS-1:0]                   wb_busy,
    output logic         [       HIZ_WBS-1:0][  SURF_IDX_W-1:0] wb_surface,
    output logic         [       HIZ_WBS-1:0][LINE_INDEX_W-1:0] wb_line_index,

    // Tile table
    output logic                hiz_ttab_lookup_valid,
    input  logic                ttab_hiz_lookup_ready,
    output wz_hiz_ttab_lookup_t hiz_ttab_lookup,
    input  logic                ttab_hiz_state_valid,
    input  wz_hiz_ttab_state_t  ttab_hiz_state,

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
    input  wz_mem_wresp_t mem_hiz_wresp,

    output logic mem_idle
);

  localparam int unsigned Fills = HIZ_FILLS;
  localparam int unsigned Tiles = HIZ_LINE_TILES;
  localparam int unsigned Wbs = HIZ_WBS;

  // ===========================================================================
  // Fill slots
  // ===========================================================================

  typedef struct packed {
    logic [HIZ_LINE_MAX_W-1:0] line;
    logic [SURF_IDX_W-1:0]     surface;
    logic [LINE_INDEX_W-1:0]   line_index;
    logic [HIZ_SLOT_W-1:0]     req_slot;
  } fill_record_t;

  logic         [     Fills-1:0]                      busy;
  fill_record_t [     Fills-1:0]                      record;
  fill_record_t                                       alloc_record;
  logic         [     Fills-1:0]                      request_q;
  logic         [     Fills-1:0]                      data_q;
  logic         [     Fills-1:0]                      states_q;
  logic         [     Fills-1:0]                      installing_q;
  logic         [     Fills-1:0][AXI_DATA_W-1:0]      rdata_q;
  logic         [     Fills-1:0]                      error_q;
  logic         [     Fills-1:0][     Tiles-1:0][1:0] tstate_q;
  logic         [     Fills-1:0][     Tiles-1:0]      tpoison_q;
  logic         [     Fills-1:0]                      state_failed_q;

  logic                                               alloc_free;
  logic         [HIZ_FILL_W-1:0]                      alloc_slot;
  logic                                               alloc;

  assign alloc_record.line       = fill_alloc_line;
  assign alloc_record.surface    = fill_alloc_surface;
  assign alloc_record.line_index = fill_alloc_line_index;
  assign alloc_record.req_slot   = fill_alloc_req_slot;

  wz_id_pool #(
      .IDS  (Fills),
      .REC_W($bits(fill_record_t))
  ) u_fill_ids (
      .clk             (clk),
      .rst_n           (rst_n),
      .pool_free_valid (alloc_free),
      .pool_free_id    (alloc_slot),
      .pool_take       (alloc),
      .pool_take_id    (alloc_slot),
      .pool_take_record(alloc_record),
      .pool_release    (fill_release_valid),
      .pool_release_id (fill_release_slot),
      .pool_busy       (busy),
      .pool_record     (record)
  );

  assign fill_alloc_ready = alloc_free;
  assign alloc = fill_alloc_valid && alloc_free;

  // Memory request, lowest waiting slot first, held until taken
  logic                          request_any;
  logic         [HIZ_FILL_W-1:0] request_slot;
  logic                          lowest_any;
  logic         [HIZ_FILL_W-1:0] lowest_slot;
  logic                          offer_held_q;
  logic         [HIZ_FILL_W-1:0] offer_slot_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts of a surface entry are read here
  wz_surface_t                   request_surface;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_tile_ref_t                  request_tile;

  always_comb begin
    lowest_any  = 1'b0;
    lowest_slot = '0;
    for (int f = Fills - 1; f >= 0; f--) begin
      if (request_q[f]) begin
        lowest_any  = 1'b1;
        lowest_slot = HIZ_FILL_W'(f);
      end
    end
  end

  assign request_any  = offer_held_q || lowest_any;
  assign request_slot = offer_held_q ? offer_slot_q : lowest_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held_q <= 1'b0;
      offer_slot_q <= '0;
    end else begin
      offer_held_q <= request_any && !mem_hiz_rd_ready;
      offer_slot_q <= request_slot;
    end
  end

  assign request_surface = front_all_surface[record[request_slot].surface];
  // The request names the tile that missed, so a fault record of a failed fill names it too
  assign request_tile = tile_of_index(
      record[request_slot].surface,
      {
        record[request_slot].line_index, record[request_slot].req_slot
      },
      request_surface.tiles_x_log2,
      request_surface.tiles_y_log2
  );

  assign hiz_mem_rd_valid = request_any;
  assign hiz_mem_rd_req.id = AXI_ID_W'(HIZ_FILL_ID_BASE) + AXI_ID_W'(request_slot);
  assign hiz_mem_rd_req.obj = OBJ_HIZ;
  assign hiz_mem_rd_req.surface = request_tile.surface;
  assign hiz_mem_rd_req.tile_x = request_tile.tile_x;
  assign hiz_mem_rd_req.tile_y = request_tile.tile_y;
  assign hiz_mem_rd_req.first_beat = '0;
  assign hiz_mem_rd_req.beats = 7'd1;

  // ===========================================================================
  // Tile-state queries, one slot at a time so the tile position is the query ID
  // ===========================================================================

  // The requesting tile is asked first and alone, so a tile-state fill that this query starts
  // names it. When its answer is poisoned the other tiles are not asked, because their lookups
  // would start fills of their own and poison them if the line cannot be read.
  logic                              query_head_valid;
  logic        [     HIZ_FILL_W-1:0] query_slot;
  logic        [       HIZ_SLOT_W:0] query_sent_q;
  logic        [       HIZ_SLOT_W:0] query_answered_q;
  logic                              query_stop_q;
  logic                              query_first_poisoned;
  logic                              query_done;
  logic                              query_fifo_ready;
  logic        [$clog2(Fills+1)-1:0] query_count;
  logic        [     HIZ_SLOT_W-1:0] query_position;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts of a surface entry are read here
  wz_surface_t                       query_surface;
  /* verilator lint_on UNUSEDSIGNAL */

  wz_fifo #(
      .WIDTH(HIZ_FILL_W),
      .DEPTH(Fills)
  ) u_query_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (alloc),
      .fifo_in_ready (query_fifo_ready),
      .fifo_in_data  (alloc_slot),
      .fifo_out_valid(query_head_valid),
      .fifo_out_ready(query_done),
      .fifo_out_data (query_slot),
      .fifo_count    (query_count)
  );

  assign query_surface = front_all_surface[record[query_slot].surface];
  assign query_position = record[query_slot].req_slot + query_sent_q[HIZ_SLOT_W-1:0];
  assign hiz_ttab_lookup_valid = query_head_valid && !query_stop_q && (query_sent_q != 4'(Tiles)) &&
      ((query_sent_q == '0) || (query_answered_q != '0));
  assign hiz_ttab_lookup.id = HIZ_REQ_ID_W'(query_position);
  assign hiz_ttab_lookup.tile = tile_of_index(
      record[query_slot].surface,
      {
        record[query_slot].line_index, query_position
      },
      query_surface.tiles_x_log2,
      query_surface.tiles_y_log2
  );

  assign query_first_poisoned = ttab_hiz_state_valid && (query_answered_q == '0) && ttab_hiz_state.poisoned;
  assign query_done = query_head_valid && ((query_answered_q == 4'(Tiles)) || query_stop_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_sent_q     <= '0;
      query_answered_q <= '0;
      query_stop_q     <= 1'b0;
    end else if (query_done) begin
      query_sent_q     <= '0;
      query_answered_q <= '0;
      query_stop_q     <= 1'b0;
    end else begin
      if (hiz_ttab_lookup_valid && ttab_hiz_lookup_ready) begin
        query_sent_q <= query_sent_q + 1'b1;
      end
      if (ttab_hiz_state_valid) begin
        query_answered_q <= query_answered_q + 1'b1;
      end
      if (query_first_poisoned) begin
        query_stop_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [HIZ_FILL_W-1:0] rdata_slot;

  assign rdata_slot = mem_hiz_rdata.id[HIZ_FILL_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q    <= '0;
      data_q       <= '0;
      states_q     <= '0;
      installing_q <= '0;
    end else begin
      if (alloc) begin
        request_q[alloc_slot] <= 1'b1;
        data_q[alloc_slot]    <= 1'b0;
        states_q[alloc_slot]  <= 1'b0;
      end
      if (request_any && mem_hiz_rd_ready) begin
        request_q[request_slot] <= 1'b0;
      end
      if (mem_hiz_rdata_valid) begin
        data_q[rdata_slot] <= 1'b1;
      end
      if (query_done) begin
        states_q[query_slot] <= 1'b1;
      end
      if (fill_install_valid && fill_install_take) begin
        installing_q[fill_install_slot] <= 1'b1;
      end
      if (fill_release_valid) begin
        installing_q[fill_release_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mem_hiz_rdata_valid) begin
      rdata_q[rdata_slot] <= mem_hiz_rdata.data;
      error_q[rdata_slot] <= mem_hiz_rdata.error;
    end
    if (ttab_hiz_state_valid) begin
      tstate_q[query_slot][ttab_hiz_state.id]  <= ttab_hiz_state.state;
      tpoison_q[query_slot][ttab_hiz_state.id] <= ttab_hiz_state.poisoned;
    end
    if (query_done) begin
      state_failed_q[query_slot] <= query_stop_q;
    end
  end

  // Install when the line and all its tile states are in
  logic [Fills-1:0] ready_to_install;

  assign ready_to_install = busy & data_q & states_q & ~installing_q;

  always_comb begin
    fill_install_valid = 1'b0;
    fill_install_slot  = '0;
    for (int f = Fills - 1; f >= 0; f--) begin
      if (ready_to_install[f]) begin
        fill_install_valid = 1'b1;
        fill_install_slot  = HIZ_FILL_W'(f);
      end
    end
  end

  assign fill_install_line       = record[fill_install_slot].line;
  assign fill_install_surface    = record[fill_install_slot].surface;
  assign fill_install_line_index = record[fill_install_slot].line_index;

  assign fill_pipe_data          = rdata_q[pipe_fill_slot];
  assign fill_pipe_states        = tstate_q[pipe_fill_slot];
  assign fill_pipe_error         = error_q[pipe_fill_slot] || state_failed_q[pipe_fill_slot];
  assign fill_pipe_poison        = tpoison_q[pipe_fill_slot];
  assign fill_pipe_req_slot      = record[pipe_fill_slot].req_slot;
  assign fill_pipe_surface       = record[pipe_fill_slot].surface;
  assign fill_pipe_line_index    = record[pipe_fill_slot].line_index;
  assign fill_busy               = busy;

  // ===========================================================================
  // Write-back records
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts of a surface entry are read here
  wz_surface_t        wb_alloc_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_tile_ref_t       wb_alloc_tile;
  logic         [1:0] wb_done_kind_bits;
  logic               wb_push_ready;
  logic               wb_idle;

  assign wb_alloc_entry = front_all_surface[wb_alloc_surface];
  assign wb_alloc_tile = tile_of_index(
      wb_alloc_surface,
      {
        wb_alloc_line_index, 3'b000
      },
      wb_alloc_entry.tiles_x_log2,
      wb_alloc_entry.tiles_y_log2
  );

  wz_line_wb #(
      .IDS        (Wbs),
      .ID_BASE    (HIZ_WB_ID_BASE),
      .LINE_NUM_W (HIZ_LINE_MAX_W),
      .KIND_W     (2),
      .INDEX_W    (LINE_INDEX_W),
      .QUEUE_DEPTH(4),
      .OBJ        (OBJ_HIZ)
  ) u_wb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wb_alloc_ready      (wb_alloc_ready),
      .wb_alloc_id         (wb_alloc_id),
      .wb_alloc_take       (wb_alloc_take),
      .wb_alloc_line       (wb_alloc_line),
      .wb_alloc_kind       (wb_alloc_kind),
      .wb_alloc_tile       (wb_alloc_tile),
      .wb_alloc_line_index (wb_alloc_line_index),
      .wb_push_valid       (wb_push_valid),
      .wb_push_ready       (wb_push_ready),
      .wb_push_id          (wb_push_id),
      .wb_push_data        (wb_push_data),
      .wb_push_strb        (wb_push_strb),
      .wb_queue_count      (wb_queue_count),
      .line_mem_wr_valid   (hiz_mem_wr_valid),
      .mem_line_wr_ready   (mem_hiz_wr_ready),
      .line_mem_wr_req     (hiz_mem_wr_req),
      .line_mem_wdata_valid(hiz_mem_wdata_valid),
      .mem_line_wdata_ready(mem_hiz_wdata_ready),
      .line_mem_wdata      (hiz_mem_wdata),
      .mem_line_wresp_valid(mem_hiz_wresp_valid),
      .mem_line_wresp      (mem_hiz_wresp),
      .wb_done_valid       (wb_done_valid),
      .wb_done_line        (wb_done_line),
      .wb_done_kind        (wb_done_kind_bits),
      .wb_done_error       (wb_done_error),
      .wb_busy             (wb_busy),
      .wb_surface          (wb_surface),
      .wb_line_index       (wb_line_index),
      .wb_idle             (wb_idle)
  );

  assign wb_done_kind = hiz_wb_kind_e'(wb_done_kind_bits);

  assign mem_idle = (busy == '0) && wb_idle;

  // The issue stage reserves room in the write queue, and the query queue holds every fill slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = wb_push_ready || query_fifo_ready || (query_count != '0) || (mem_hiz_rdata.beat != '0);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
