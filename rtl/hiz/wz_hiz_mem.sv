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
    output logic [    HIZ_SLOT_W-1:0]      fill_pipe_req_slot,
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

  logic [     Fills-1:0]                          busy_q;
  logic [     Fills-1:0]                          request_q;
  logic [     Fills-1:0]                          data_q;
  logic [     Fills-1:0]                          states_q;
  logic [     Fills-1:0]                          installing_q;
  logic [     Fills-1:0][HIZ_LINE_MAX_W-1:0]      line_q;
  logic [     Fills-1:0][    SURF_IDX_W-1:0]      surface_q;
  logic [     Fills-1:0][  LINE_INDEX_W-1:0]      line_index_q;
  logic [     Fills-1:0][    HIZ_SLOT_W-1:0]      req_slot_q;
  logic [     Fills-1:0][    AXI_DATA_W-1:0]      rdata_q;
  logic [     Fills-1:0]                          error_q;
  logic [     Fills-1:0][         Tiles-1:0][1:0] tstate_q;

  logic                                           alloc_free;
  logic [HIZ_FILL_W-1:0]                          alloc_slot;
  logic                                           alloc;

  always_comb begin
    alloc_free = 1'b0;
    alloc_slot = '0;
    for (int f = Fills - 1; f >= 0; f--) begin
      if (!busy_q[f]) begin
        alloc_free = 1'b1;
        alloc_slot = HIZ_FILL_W'(f);
      end
    end
  end

  assign fill_alloc_ready = alloc_free;
  assign alloc = fill_alloc_valid && alloc_free;

  // Memory request, lowest waiting slot first
  logic                          request_any;
  logic         [HIZ_FILL_W-1:0] request_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts of a surface entry are read here
  wz_surface_t                   request_surface;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_tile_ref_t                  request_tile;

  always_comb begin
    request_any  = 1'b0;
    request_slot = '0;
    for (int f = Fills - 1; f >= 0; f--) begin
      if (request_q[f]) begin
        request_any  = 1'b1;
        request_slot = HIZ_FILL_W'(f);
      end
    end
  end

  assign request_surface = front_all_surface[surface_q[request_slot]];
  assign request_tile = tile_of_index(
      surface_q[request_slot],
      {
        line_index_q[request_slot], 3'b000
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

  logic                              query_head_valid;
  logic        [     HIZ_FILL_W-1:0] query_slot;
  logic        [       HIZ_SLOT_W:0] query_sent_q;
  logic        [       HIZ_SLOT_W:0] query_answered_q;
  logic                              query_done;
  logic                              query_fifo_ready;
  logic        [$clog2(Fills+1)-1:0] query_count;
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

  assign query_surface = front_all_surface[surface_q[query_slot]];
  assign hiz_ttab_lookup_valid = query_head_valid && (query_sent_q != 4'(Tiles));
  assign hiz_ttab_lookup.id = HIZ_REQ_ID_W'(query_sent_q);
  assign hiz_ttab_lookup.tile = tile_of_index(
      surface_q[query_slot],
      {
        line_index_q[query_slot], query_sent_q[HIZ_SLOT_W-1:0]
      },
      query_surface.tiles_x_log2,
      query_surface.tiles_y_log2
  );

  assign query_done = query_head_valid && (query_answered_q == 4'(Tiles));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_sent_q     <= '0;
      query_answered_q <= '0;
    end else if (query_done) begin
      query_sent_q     <= '0;
      query_answered_q <= '0;
    end else begin
      if (hiz_ttab_lookup_valid && ttab_hiz_lookup_ready) begin
        query_sent_q <= query_sent_q + 1'b1;
      end
      if (ttab_hiz_state_valid) begin
        query_answered_q <= query_answered_q + 1'b1;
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
      busy_q       <= '0;
      request_q    <= '0;
      data_q       <= '0;
      states_q     <= '0;
      installing_q <= '0;
    end else begin
      if (alloc) begin
        busy_q[alloc_slot]    <= 1'b1;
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
        busy_q[fill_release_slot]       <= 1'b0;
        installing_q[fill_release_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      line_q[alloc_slot]       <= fill_alloc_line;
      surface_q[alloc_slot]    <= fill_alloc_surface;
      line_index_q[alloc_slot] <= fill_alloc_line_index;
      req_slot_q[alloc_slot]   <= fill_alloc_req_slot;
    end
    if (mem_hiz_rdata_valid) begin
      rdata_q[rdata_slot] <= mem_hiz_rdata.data;
      error_q[rdata_slot] <= mem_hiz_rdata.error;
    end
    if (ttab_hiz_state_valid) begin
      tstate_q[query_slot][ttab_hiz_state.id] <= ttab_hiz_state.state;
    end
  end

  // Install when the line and all its tile states are in
  logic [Fills-1:0] ready_to_install;

  assign ready_to_install = busy_q & data_q & states_q & ~installing_q;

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

  assign fill_install_line       = line_q[fill_install_slot];
  assign fill_install_surface    = surface_q[fill_install_slot];
  assign fill_install_line_index = line_index_q[fill_install_slot];

  assign fill_pipe_data          = rdata_q[pipe_fill_slot];
  assign fill_pipe_states        = tstate_q[pipe_fill_slot];
  assign fill_pipe_error         = error_q[pipe_fill_slot];
  assign fill_pipe_req_slot      = req_slot_q[pipe_fill_slot];
  assign fill_busy               = busy_q;

  // ===========================================================================
  // Write-back slots
  // ===========================================================================

  logic         [     Wbs-1:0]                     wb_busy_q;
  logic         [     Wbs-1:0][HIZ_LINE_MAX_W-1:0] wb_line_q;
  hiz_wb_kind_e [     Wbs-1:0]                     wb_kind_q;
  logic         [     Wbs-1:0][    SURF_IDX_W-1:0] wb_surface_q;
  logic         [     Wbs-1:0][  LINE_INDEX_W-1:0] wb_line_index_q;
  logic         [HIZ_WB_W-1:0]                     resp_id;

  always_comb begin
    wb_alloc_ready = 1'b0;
    wb_alloc_id    = '0;
    for (int w = Wbs - 1; w >= 0; w--) begin
      if (!wb_busy_q[w]) begin
        wb_alloc_ready = 1'b1;
        wb_alloc_id    = HIZ_WB_W'(w);
      end
    end
  end

  assign resp_id = HIZ_WB_W'(mem_hiz_wresp.id - AXI_ID_W'(HIZ_WB_ID_BASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_busy_q <= '0;
    end else begin
      if (wb_alloc_take) begin
        wb_busy_q[wb_alloc_id] <= 1'b1;
      end
      if (mem_hiz_wresp_valid) begin
        wb_busy_q[resp_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_alloc_take) begin
      wb_line_q[wb_alloc_id]       <= wb_alloc_line;
      wb_kind_q[wb_alloc_id]       <= wb_alloc_kind;
      wb_surface_q[wb_alloc_id]    <= wb_alloc_surface;
      wb_line_index_q[wb_alloc_id] <= wb_alloc_line_index;
    end
  end

  assign wb_done_valid = mem_hiz_wresp_valid;
  assign wb_done_line  = wb_line_q[resp_id];
  assign wb_done_kind  = wb_kind_q[resp_id];
  assign wb_done_error = mem_hiz_wresp.error;
  assign wb_busy       = wb_busy_q;
  assign wb_surface    = wb_surface_q;
  assign wb_line_index = wb_line_index_q;

  // Requests leave from their own queue, so the next line's request does not wait until this
  // line's data has passed the memory interface's address stages
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wb_entry_t;

  localparam int unsigned WbQueueDepth = 4;
  localparam int unsigned WbQueueCountW = $clog2(WbQueueDepth + 1);

  wb_entry_t                        push_entry;
  wb_entry_t                        head;
  logic                             head_valid;
  logic                             push_ready;
  logic                             head_pop;
  logic                             wb_request_valid;
  logic                             wb_request_ready;
  logic                             wb_request_pop;
  logic         [     HIZ_WB_W-1:0] wb_request_id;
  logic         [WbQueueCountW-1:0] wb_request_count;
  logic         [WbQueueCountW-1:0] wb_requests_ahead_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts of a surface entry are read here
  wz_surface_t                      wb_request_surface;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_tile_ref_t                     wb_request_tile;

  assign push_entry.data = wb_push_data;
  assign push_entry.strb = wb_push_strb;

  wz_fifo #(
      .WIDTH($bits(wb_entry_t)),
      .DEPTH(WbQueueDepth)
  ) u_wb_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (wb_push_valid),
      .fifo_in_ready (push_ready),
      .fifo_in_data  (push_entry),
      .fifo_out_valid(head_valid),
      .fifo_out_ready(head_pop),
      .fifo_out_data (head),
      .fifo_count    (wb_queue_count)
  );

  wz_fifo #(
      .WIDTH(HIZ_WB_W),
      .DEPTH(WbQueueDepth)
  ) u_wb_request_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (wb_push_valid),
      .fifo_in_ready (wb_request_ready),
      .fifo_in_data  (wb_push_id),
      .fifo_out_valid(wb_request_valid),
      .fifo_out_ready(wb_request_pop),
      .fifo_out_data (wb_request_id),
      .fifo_count    (wb_request_count)
  );

  assign wb_request_surface = front_all_surface[wb_surface_q[wb_request_id]];
  assign wb_request_tile = tile_of_index(
      wb_surface_q[wb_request_id],
      {
        wb_line_index_q[wb_request_id], 3'b000
      },
      wb_request_surface.tiles_x_log2,
      wb_request_surface.tiles_y_log2
  );

  assign hiz_mem_wr_valid = wb_request_valid;
  assign hiz_mem_wr_req.id = AXI_ID_W'(HIZ_WB_ID_BASE) + AXI_ID_W'(wb_request_id);
  assign hiz_mem_wr_req.obj = OBJ_HIZ;
  assign hiz_mem_wr_req.surface = wb_request_tile.surface;
  assign hiz_mem_wr_req.tile_x = wb_request_tile.tile_x;
  assign hiz_mem_wr_req.tile_y = wb_request_tile.tile_y;
  assign hiz_mem_wr_req.first_beat = '0;
  assign hiz_mem_wr_req.beats = 7'd1;
  assign wb_request_pop = wb_request_valid && mem_hiz_wr_ready;

  // Data goes out only behind its own request
  assign hiz_mem_wdata_valid = head_valid && (wb_requests_ahead_q != '0);
  assign hiz_mem_wdata.data = head.data;
  assign hiz_mem_wdata.strb = head.strb;
  assign hiz_mem_wdata.last = 1'b1;
  assign head_pop = hiz_mem_wdata_valid && mem_hiz_wdata_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_requests_ahead_q <= '0;
    end else begin
      wb_requests_ahead_q <= wb_requests_ahead_q + WbQueueCountW'(wb_request_pop) - WbQueueCountW'(head_pop);
    end
  end

  assign mem_idle = (busy_q == '0) && (wb_busy_q == '0) && !head_valid;

  // The issue stage reserves room in the write queue, and the query queue holds every fill slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = push_ready || wb_request_ready || (wb_request_count != '0) || query_fifo_ready ||
      (query_count != '0) || (mem_hiz_rdata.beat != '0);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
