// =============================================================================
// wz_ttab_wb.sv : Tile-table line write-back engine
// =============================================================================

module wz_ttab_wb
  import wz_pkg::*;
  import wz_ttab_pkg::*;
#(
    parameter int unsigned LINES = 128,
    parameter int unsigned LINE_BITS = 384
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  wz_surface_t   [     SURFACES-1:0] front_all_surface,
    input  logic                              wb_job_valid,
    output logic                              wb_job_ready,
    input  logic          [$clog2(LINES)-1:0] wb_job_way,
    input  logic                              wb_job_evict,
    input  logic                              wb_job_force,
    input  logic          [   SURF_IDX_W-1:0] wb_job_surface,
    input  logic          [ TTAB_BLOCK_W-1:0] wb_job_block,
    output logic                              wb_ram_read,
    output logic          [$clog2(LINES)-1:0] wb_ram_addr,
    input  logic          [    LINE_BITS-1:0] wb_ram_rdata,
    output logic                              ttab_mem_wr_valid,
    input  logic                              mem_ttab_wr_ready,
    output wz_mem_req_t                       ttab_mem_wr_req,
    output logic                              ttab_mem_wdata_valid,
    input  logic                              mem_ttab_wdata_ready,
    output wz_mem_wdata_t                     ttab_mem_wdata,
    input  logic                              mem_ttab_wresp_valid,
    input  wz_mem_wresp_t                     mem_ttab_wresp,
    output logic                              wb_done_valid,
    output logic          [$clog2(LINES)-1:0] wb_done_way,
    output logic                              wb_done_evict,
    output logic                              wb_done_force,
    output logic                              wb_done_error,
    output logic                              wb_fault_valid,
    input  logic                              wb_fault_ready,
    output wz_fault_rec_t                     wb_fault,
    output logic                              wb_corrected,
    output logic                              wb_idle
);

  localparam int unsigned WayW = $clog2(LINES);
  localparam int unsigned Tiles = 64;
  localparam int unsigned CodeW = 6;
  localparam int unsigned Ids = TTAB_WB_IDS;
  localparam int unsigned IdW = $clog2(Ids);
  localparam int unsigned QueueDepth = 4;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Stage 1: line read and pending-write record
  // ===========================================================================

  logic                            id_free;
  logic         [         IdW-1:0] id_next;
  logic                            e2_valid_q;
  logic         [  SURF_IDX_W-1:0] e2_surface_q;
  logic         [TTAB_BLOCK_W-1:0] e2_block_q;
  logic         [         IdW-1:0] e2_id_q;
  logic         [             1:0] fault_count;
  logic         [             2:0] queue_count;
  logic         [             1:0] done_kind;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile-count fields name the tile
  wz_surface_t                     job_surface_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_tile_ref_t                    job_ref;

  logic                            bad_pending;

  // A job enters only with room for its record, its data and a fault record, and after the
  // records of the previous line have all been taken
  assign wb_job_ready = active_q && id_free && !e2_valid_q && !bad_pending && (fault_count != 2'd2) &&
      (queue_count < 3'(QueueDepth));
  assign wb_ram_read = wb_job_valid && wb_job_ready;
  assign wb_ram_addr = wb_job_way;

  assign job_surface_entry = front_all_surface[wb_job_surface];
  assign job_ref = tile_of_index(
      wb_job_surface,
      {
        wb_job_block, 6'd0
      },
      job_surface_entry.tiles_x_log2,
      job_surface_entry.tiles_y_log2
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= wb_ram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_ram_read) begin
      e2_surface_q <= wb_job_surface;
      e2_block_q   <= wb_job_block;
      e2_id_q      <= id_next;
    end
  end

  // ===========================================================================
  // Stage 2: decode every tile of the line
  // ===========================================================================

  logic [Tiles-1:0][1:0] tile_state;
  logic [Tiles-1:0]      tile_single;
  logic [Tiles-1:0]      tile_double;
  logic [    127:0]      line_payload;

  for (genvar t = 0; t < Tiles; t++) begin : g_decode
    wz_secded_dec #(
        .DATA_W(2)
    ) u_dec (
        .dec_data      (wb_ram_rdata[t*CodeW+:2]),
        .dec_check     (wb_ram_rdata[t*CodeW+2+:4]),
        .dec_data_fixed(tile_state[t]),
        .dec_single    (tile_single[t]),
        .dec_double    (tile_double[t])
    );

    // A state that cannot be decoded is written as raw
    assign line_payload[2*t+:2] = tile_double[t] ? 2'(TSTATE_RAW) : tile_state[t];
  end


  // ===========================================================================
  // Requests, data and responses
  // ===========================================================================

  logic                             push_ready;
  logic [Ids-1:0]                   wb_busy;
  /* verilator lint_off UNUSEDSIGNAL */  // the tile table checks no read against a write
  logic [Ids-1:0][  SURF_IDX_W-1:0] wb_surface;
  logic [Ids-1:0][TTAB_BLOCK_W-1:0] wb_block;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             records_idle;

  wz_line_wb #(
      .IDS        (Ids),
      .ID_BASE    (TTAB_WB_ID_BASE),
      .LINE_NUM_W (WayW),
      .KIND_W     (2),
      .INDEX_W    (TTAB_BLOCK_W),
      .QUEUE_DEPTH(QueueDepth),
      .OBJ        (OBJ_TSTATE)
  ) u_wb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wb_alloc_ready      (id_free),
      .wb_alloc_id         (id_next),
      .wb_alloc_take       (wb_ram_read),
      .wb_alloc_line       (wb_job_way),
      .wb_alloc_kind       ({wb_job_force, wb_job_evict}),
      .wb_alloc_tile       (job_ref),
      .wb_alloc_line_index (wb_job_block),
      .wb_push_valid       (e2_valid_q),
      .wb_push_ready       (push_ready),
      .wb_push_id          (e2_id_q),
      .wb_push_data        ({128'b0, line_payload}),
      .wb_push_strb        ({16'h0000, 16'hFFFF}),
      .wb_queue_count      (queue_count),
      .line_mem_wr_valid   (ttab_mem_wr_valid),
      .mem_line_wr_ready   (mem_ttab_wr_ready),
      .line_mem_wr_req     (ttab_mem_wr_req),
      .line_mem_wdata_valid(ttab_mem_wdata_valid),
      .mem_line_wdata_ready(mem_ttab_wdata_ready),
      .line_mem_wdata      (ttab_mem_wdata),
      .mem_line_wresp_valid(mem_ttab_wresp_valid),
      .mem_line_wresp      (mem_ttab_wresp),
      .wb_done_valid       (wb_done_valid),
      .wb_done_line        (wb_done_way),
      .wb_done_kind        (done_kind),
      .wb_done_error       (wb_done_error),
      .wb_busy             (wb_busy),
      .wb_surface          (wb_surface),
      .wb_line_index       (wb_block),
      .wb_idle             (records_idle)
  );

  assign wb_done_evict = done_kind[0];
  assign wb_done_force = done_kind[1];

  // ===========================================================================
  // Errors found while reading the line out
  // ===========================================================================

  // Every uncorrectable state of the line gives its own record, lowest tile first, one per
  // cycle, and the next job waits until the last one is taken
  logic                             fault_in_valid;
  wz_fault_rec_t                    fault_in;
  logic                             fault_in_ready;
  logic          [       Tiles-1:0] bad_mask_q;
  logic          [  SURF_IDX_W-1:0] bad_surface_q;
  logic          [TTAB_BLOCK_W-1:0] bad_block_q;
  logic          [             5:0] bad_tile;
  logic          [       Tiles-1:0] bad_taken;
  wz_tile_ref_t                     bad_ref;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile-count fields and base are used
  wz_surface_t                      bad_surface_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bad_pending = (bad_mask_q != '0);

  always_comb begin
    bad_tile = '0;
    for (int t = Tiles - 1; t >= 0; t--) begin
      if (bad_mask_q[t]) begin
        bad_tile = 6'(t);
      end
    end
  end

  assign bad_taken = (fault_in_valid && fault_in_ready) ? (Tiles'(1) << bad_tile) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_mask_q <= '0;
    end else if (e2_valid_q) begin
      bad_mask_q <= tile_double;
    end else begin
      bad_mask_q <= bad_mask_q & ~bad_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (e2_valid_q) begin
      bad_surface_q <= e2_surface_q;
      bad_block_q   <= e2_block_q;
    end
  end

  assign bad_surface_entry = front_all_surface[bad_surface_q];
  assign bad_ref = tile_of_index(
      bad_surface_q,
      {
        bad_block_q, bad_tile
      },
      bad_surface_entry.tiles_x_log2,
      bad_surface_entry.tiles_y_log2
  );

  assign fault_in_valid = bad_pending;
  assign fault_in.cause = FAULT_ECC_TTAB;
  assign fault_in.addr = bad_surface_entry.tstate_base + ADDR_W'({bad_block_q, bad_tile[5:2]});
  assign fault_in.surface = bad_ref.surface;
  assign fault_in.tile_x = bad_ref.tile_x;
  assign fault_in.tile_y = bad_ref.tile_y;
  assign fault_in.draw_idx = '0;

  // Jobs wait while a record could not be taken, so none is lost
  wz_fifo #(
      .WIDTH($bits(wz_fault_rec_t)),
      .DEPTH(2)
  ) u_fault_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fault_in_valid),
      .fifo_in_ready (fault_in_ready),
      .fifo_in_data  (fault_in),
      .fifo_out_valid(wb_fault_valid),
      .fifo_out_ready(wb_fault_ready),
      .fifo_out_data (wb_fault),
      .fifo_count    (fault_count)
  );

  logic corrected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q <= 1'b0;
    end else begin
      corrected_q <= e2_valid_q && (tile_single != '0);
    end
  end

  assign wb_corrected = corrected_q;
  assign wb_idle = records_idle && !e2_valid_q && !bad_pending && (fault_count == '0);

  /* verilator lint_off UNUSEDSIGNAL */  // room is checked before a job is taken
  logic unused_ready;
  assign unused_ready = fault_in_ready || push_ready || (wb_busy != '0);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
