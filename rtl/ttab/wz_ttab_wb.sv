// =============================================================================
// wz_ttab_wb.sv : Tile-table line write-back engine
// =============================================================================

module wz_ttab_wb
  import wz_pkg::*;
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
    input  logic          [             17:0] wb_job_block,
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
  localparam int unsigned Ids = 16;
  localparam int unsigned IdBase = 32;
  localparam int unsigned IndexW = 2 * TILE_COORD_W;

  // ===========================================================================
  // Tile of a line index, inverse of the interleaved layout
  // ===========================================================================

  function automatic logic [2*TILE_COORD_W-1:0] tile_of_index(
      input logic [IndexW-1:0] index, input logic [3:0] log2_x, input logic [3:0] log2_y);
    logic [3:0] lx;
    logic [3:0] ly;
    logic [3:0] common;
    logic [TILE_COORD_W-1:0] even;
    logic [TILE_COORD_W-1:0] odd;
    logic [TILE_COORD_W-1:0] low_mask;
    logic [TILE_COORD_W-1:0] high;
    logic [TILE_COORD_W-1:0] x;
    logic [TILE_COORD_W-1:0] y;
    lx = (log2_x > 4'(TILE_COORD_W)) ? 4'(TILE_COORD_W) : log2_x;
    ly = (log2_y > 4'(TILE_COORD_W)) ? 4'(TILE_COORD_W) : log2_y;
    common = (lx < ly) ? lx : ly;
    for (int i = 0; i < TILE_COORD_W; i++) begin
      even[i] = index[2*i];
      odd[i]  = index[2*i+1];
    end
    low_mask = ~({TILE_COORD_W{1'b1}} << common);
    high = TILE_COORD_W'(index >> {common, 1'b0}) << common;
    x = even & low_mask;
    y = odd & low_mask;
    if (lx > ly) begin
      x = x | high;
    end else begin
      y = y | high;
    end
    return {x, y};
  endfunction

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // ID pool and outstanding writes
  // ===========================================================================

  logic [Ids-1:0]           id_busy_q;
  logic [Ids-1:0][WayW-1:0] id_way_q;
  logic [Ids-1:0]           id_evict_q;
  logic [Ids-1:0]           id_force_q;
  logic                     id_free;
  logic [    3:0]           id_next;

  always_comb begin
    id_free = 1'b0;
    id_next = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_free = 1'b1;
        id_next = 4'(i);
      end
    end
  end

  // ===========================================================================
  // Stage 1: line read
  // ===========================================================================

  logic                  e2_valid_q;
  logic [SURF_IDX_W-1:0] e2_surface_q;
  logic [          17:0] e2_block_q;
  logic [           3:0] e2_id_q;
  logic                  e3_free;
  logic [           1:0] fault_count;

  assign wb_job_ready = active_q && id_free && e3_free && !e2_valid_q && (fault_count != 2'd2);
  assign wb_ram_read  = wb_job_valid && wb_job_ready;
  assign wb_ram_addr  = wb_job_way;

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
  logic                  bad_found;
  logic [      5:0]      bad_tile;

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

  always_comb begin
    bad_found = 1'b0;
    bad_tile  = '0;
    for (int t = Tiles - 1; t >= 0; t--) begin
      if (tile_double[t]) begin
        bad_found = 1'b1;
        bad_tile  = 6'(t);
      end
    end
  end

  // ===========================================================================
  // Stage 3: request and data to the memory interface
  // ===========================================================================

  logic                             e3_valid_q;
  logic                             data_in_ready;
  logic        [               2:0] data_count;
  logic        [    SURF_IDX_W-1:0] e3_surface_q;
  logic        [              17:0] e3_block_q;
  logic        [               3:0] e3_id_q;
  logic        [             127:0] e3_payload_q;
  logic                             e3_done;
  logic        [2*TILE_COORD_W-1:0] e3_tile;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile-count fields name the tile
  wz_surface_t                      e3_surface_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // The data waits in its own queue, so the next line's request can follow at once
  assign e3_done = ttab_mem_wr_valid && mem_ttab_wr_ready;
  assign e3_free = !e3_valid_q || e3_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_valid_q <= 1'b0;
    end else if (e2_valid_q) begin
      e3_valid_q <= 1'b1;
    end else if (e3_done) begin
      e3_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (e2_valid_q) begin
      e3_surface_q <= e2_surface_q;
      e3_block_q   <= e2_block_q;
      e3_id_q      <= e2_id_q;
      e3_payload_q <= line_payload;
    end
  end

  assign e3_surface_entry = front_all_surface[e3_surface_q];
  assign e3_tile = tile_of_index(
      {e3_block_q, 6'd0}, e3_surface_entry.tiles_x_log2, e3_surface_entry.tiles_y_log2
  );

  assign ttab_mem_wr_valid = e3_valid_q && data_in_ready;
  assign ttab_mem_wr_req.id = AXI_ID_W'(IdBase + e3_id_q);
  assign ttab_mem_wr_req.obj = OBJ_TSTATE;
  assign ttab_mem_wr_req.surface = e3_surface_q;
  assign ttab_mem_wr_req.tile_x = e3_tile[2*TILE_COORD_W-1:TILE_COORD_W];
  assign ttab_mem_wr_req.tile_y = e3_tile[TILE_COORD_W-1:0];
  assign ttab_mem_wr_req.first_beat = '0;
  assign ttab_mem_wr_req.beats = 7'd1;

  logic [127:0] data_out;

  wz_fifo #(
      .WIDTH(128),
      .DEPTH(4)
  ) u_data_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (e3_done),
      .fifo_in_ready (data_in_ready),
      .fifo_in_data  (e3_payload_q),
      .fifo_out_valid(ttab_mem_wdata_valid),
      .fifo_out_ready(mem_ttab_wdata_ready),
      .fifo_out_data (data_out),
      .fifo_count    (data_count)
  );

  assign ttab_mem_wdata.data = {128'b0, data_out};
  assign ttab_mem_wdata.strb = {16'h0000, 16'hFFFF};
  assign ttab_mem_wdata.last = 1'b1;

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic [3:0] resp_index;

  assign resp_index = mem_ttab_wresp.id[3:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
    end else begin
      if (wb_ram_read) begin
        id_busy_q[id_next] <= 1'b1;
      end
      if (mem_ttab_wresp_valid) begin
        id_busy_q[resp_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wb_ram_read) begin
      id_way_q[id_next]   <= wb_job_way;
      id_evict_q[id_next] <= wb_job_evict;
      id_force_q[id_next] <= wb_job_force;
    end
  end

  assign wb_done_valid = mem_ttab_wresp_valid;
  assign wb_done_way   = id_way_q[resp_index];
  assign wb_done_evict = id_evict_q[resp_index];
  assign wb_done_force = id_force_q[resp_index];
  assign wb_done_error = mem_ttab_wresp.error;

  // ===========================================================================
  // Errors found while reading the line out
  // ===========================================================================

  logic                               fault_in_valid;
  wz_fault_rec_t                      fault_in;
  logic                               fault_in_ready;
  logic          [2*TILE_COORD_W-1:0] bad_coord;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile-count fields and base are used
  wz_surface_t                        e2_surface_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign e2_surface_entry = front_all_surface[e2_surface_q];
  assign bad_coord = tile_of_index(
      {e2_block_q, bad_tile}, e2_surface_entry.tiles_x_log2, e2_surface_entry.tiles_y_log2
  );

  assign fault_in_valid = e2_valid_q && bad_found;
  assign fault_in.cause = FAULT_ECC_TTAB;
  assign fault_in.addr = e2_surface_entry.tstate_base + ADDR_W'({e2_block_q, bad_tile[5:2]});
  assign fault_in.surface = e2_surface_q;
  assign fault_in.tile_x = bad_coord[2*TILE_COORD_W-1:TILE_COORD_W];
  assign fault_in.tile_y = bad_coord[TILE_COORD_W-1:0];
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
  assign wb_idle = (id_busy_q == '0) && !e2_valid_q && !e3_valid_q && (data_count == '0) && (fault_count == '0);

  /* verilator lint_off UNUSEDSIGNAL */  // kept for the bound checker
  logic unused_fault_in_ready;
  assign unused_fault_in_ready = fault_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
