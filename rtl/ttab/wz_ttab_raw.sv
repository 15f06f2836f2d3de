// =============================================================================
// wz_ttab_raw.sv : Raw tiles of an old clear value for a fast clear
// =============================================================================

// Each cleared tile of a job is written as a raw depth tile, a raw stencil tile for D32F S8,
// and a HiZ record of the full code range. The record is the full range because the HiZ
// line in memory may be older than the tile, and the tile no longer takes the union with
// the clear value once its state is raw.
module wz_ttab_raw
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Jobs
    input  logic          raw_job_valid,
    output logic          raw_job_ready,
    input  ttab_raw_job_t raw_job,

    // Memory writes
    output logic          raw_mem_wr_valid,
    input  logic          mem_raw_wr_ready,
    output wz_mem_req_t   raw_mem_wr_req,
    output logic          raw_mem_wdata_valid,
    input  logic          mem_raw_wdata_ready,
    output wz_mem_wdata_t raw_mem_wdata,
    input  logic          mem_raw_wresp_valid,
    input  wz_mem_wresp_t mem_raw_wresp,

    // Tiles whose write failed
    output logic           raw_poison_valid,
    input  logic           raw_poison_ready,
    output wz_hiz_poison_t raw_poison,

    output logic raw_idle
);

  localparam int unsigned Ids = TTAB_RAW_IDS;
  localparam int unsigned IdW = $clog2(Ids);
  localparam int unsigned OrderDepth = 4;
  localparam logic [31:0] FullRecord = 32'hFFFF_0000;

  typedef enum logic [1:0] {
    PART_DEPTH,
    PART_STENCIL,
    PART_HIZ
  } part_e;

  typedef struct packed {
    logic [6:0]            beats;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } order_t;

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Current job
  // ===========================================================================

  logic                            job_valid_q;
  logic         [  SURF_IDX_W-1:0] job_surface_q;
  logic         [TTAB_BLOCK_W-1:0] job_block_q;
  logic         [            63:0] job_mask_q;
  part_e                           part_q;
  logic         [             5:0] tile;
  logic                            tile_found;
  logic                            request_done;
  logic                            tile_done;
  logic                            stencil_plane;
  /* verilator lint_off UNUSEDSIGNAL */  // the tile counts, format and clear value are read here
  // The surface entry is taken with the job, which keeps the surface table out of the
  // request path. The entry does not change while a fast clear runs.
  wz_surface_t                     surface_q;
  wz_surface_t                     surface;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_tile_ref_t                    coord;
  /* verilator lint_off UNUSEDSIGNAL */  // the request carries the surface of the job
  wz_tile_ref_t                    line_coord;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    tile_found = 1'b0;
    tile       = '0;
    for (int t = 63; t >= 0; t--) begin
      if (job_mask_q[t]) begin
        tile_found = 1'b1;
        tile       = 6'(t);
      end
    end
  end

  assign surface = surface_q;
  assign stencil_plane = (surface.format == FMT_D32FS8);
  assign coord = tile_of_index(
      job_surface_q, {job_block_q, tile}, surface.tiles_x_log2, surface.tiles_y_log2
  );
  assign line_coord = tile_of_index(
      job_surface_q, {job_block_q, tile[5:3], 3'b000}, surface.tiles_x_log2, surface.tiles_y_log2
  );

  assign tile_done = request_done && (part_q == PART_HIZ);
  assign raw_job_ready = active_q && (!job_valid_q || (tile_done && (job_mask_q & ~(64'(1) << tile)) == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      part_q      <= PART_DEPTH;
    end else begin
      if (raw_job_valid && raw_job_ready) begin
        job_valid_q <= 1'b1;
      end else if (tile_done && (job_mask_q & ~(64'(1) << tile)) == '0) begin
        job_valid_q <= 1'b0;
      end
      if (request_done) begin
        unique case (part_q)
          PART_DEPTH: part_q <= stencil_plane ? PART_STENCIL : PART_HIZ;
          PART_STENCIL: part_q <= PART_HIZ;
          default: part_q <= PART_DEPTH;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (raw_job_valid && raw_job_ready) begin
      job_surface_q <= raw_job.surface;
      surface_q     <= front_all_surface[raw_job.surface];
      job_block_q   <= raw_job.block;
      job_mask_q    <= raw_job.mask;
    end else if (tile_done) begin
      job_mask_q[tile] <= 1'b0;
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic         [Ids-1:0] id_busy;
  wz_tile_ref_t [Ids-1:0] id_tile;
  wz_tile_ref_t           id_take_tile;
  logic                   id_free;
  logic         [IdW-1:0] id_next;
  logic         [IdW-1:0] id_pick;
  logic                   id_held_q;
  logic         [IdW-1:0] id_held_value_q;
  logic                   order_room;
  logic         [    6:0] beats;
  order_t                 order_in;
  logic         [   31:0] depth_word;

  // Sample words of the old clear value
  always_comb begin
    unique case (surface.format)
      FMT_D16:   depth_word = {2{surface.clear_depth[15:0]}};
      FMT_D24S8: depth_word = {surface.clear_depth[23:0], surface.clear_stencil};
      default:   depth_word = surface.clear_depth;
    endcase
  end

  always_comb begin
    order_in = '0;
    unique case (part_q)
      PART_DEPTH: begin
        beats         = (surface.format == FMT_D16) ? (7'd4 << surface.samples_log2) : (7'd8 << surface.samples_log2);
        order_in.data = {(AXI_DATA_W / 32) {depth_word}};
        order_in.strb = '1;
      end
      PART_STENCIL: begin
        beats         = 7'd2 << surface.samples_log2;
        order_in.data = {(AXI_DATA_W / 8) {surface.clear_stencil}};
        order_in.strb = '1;
      end
      default: begin
        beats         = 7'd1;
        order_in.data = {(AXI_DATA_W / 32) {FullRecord}};
        order_in.strb = AXI_STRB_W'(4'hF) << {tile[2:0], 2'b00};
      end
    endcase
    order_in.beats = beats;
  end

  // An offered request keeps its ID until it is taken
  assign id_pick = id_held_q ? id_held_value_q : id_next;
  assign raw_mem_wr_valid = active_q && job_valid_q && tile_found && (id_free || id_held_q) && order_room;
  assign request_done = raw_mem_wr_valid && mem_raw_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_held_q <= 1'b0;
    end else begin
      id_held_q <= raw_mem_wr_valid && !mem_raw_wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (raw_mem_wr_valid) begin
      id_held_value_q <= id_pick;
    end
  end

  always_comb begin
    raw_mem_wr_req            = '0;
    raw_mem_wr_req.id         = AXI_ID_W'(TTAB_RAW_ID_BASE) + AXI_ID_W'(id_pick);
    raw_mem_wr_req.surface    = job_surface_q;
    raw_mem_wr_req.first_beat = '0;
    raw_mem_wr_req.beats      = beats;
    unique case (part_q)
      PART_DEPTH: raw_mem_wr_req.obj = OBJ_DEPTH;
      PART_STENCIL: raw_mem_wr_req.obj = OBJ_STENCIL;
      default: raw_mem_wr_req.obj = OBJ_HIZ;
    endcase
    if (part_q == PART_HIZ) begin
      raw_mem_wr_req.tile_x = line_coord.tile_x;
      raw_mem_wr_req.tile_y = line_coord.tile_y;
    end else begin
      raw_mem_wr_req.tile_x = coord.tile_x;
      raw_mem_wr_req.tile_y = coord.tile_y;
    end
  end

  // ===========================================================================
  // Data, one constant beat repeated per request
  // ===========================================================================

  order_t       order_head;
  logic         order_valid;
  logic         order_pop;
  logic   [2:0] order_count;
  logic   [6:0] beat_q;
  logic         order_in_ready;

  assign order_room = (order_count < 3'(OrderDepth));

  wz_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(OrderDepth)
  ) u_order_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (request_done),
      .fifo_in_ready (order_in_ready),
      .fifo_in_data  (order_in),
      .fifo_out_valid(order_valid),
      .fifo_out_ready(order_pop),
      .fifo_out_data (order_head),
      .fifo_count    (order_count)
  );

  assign raw_mem_wdata_valid = order_valid;
  assign raw_mem_wdata.data = order_head.data;
  assign raw_mem_wdata.strb = order_head.strb;
  assign raw_mem_wdata.last = (beat_q + 7'd1 == order_head.beats);
  assign order_pop = raw_mem_wdata_valid && mem_raw_wdata_ready && raw_mem_wdata.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (raw_mem_wdata_valid && mem_raw_wdata_ready) begin
      beat_q <= raw_mem_wdata.last ? '0 : beat_q + 7'd1;
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic           [IdW-1:0] resp_index;
  logic                     poison_in_ready;
  wz_hiz_poison_t           poison_in;
  logic           [    2:0] poison_count;

  assign resp_index   = IdW'(mem_raw_wresp.id - AXI_ID_W'(TTAB_RAW_ID_BASE));

  assign id_take_tile = coord;

  wz_id_pool #(
      .IDS  (Ids),
      .REC_W($bits(wz_tile_ref_t))
  ) u_ids (
      .clk             (clk),
      .rst_n           (rst_n),
      .pool_free_valid (id_free),
      .pool_free_id    (id_next),
      .pool_take       (request_done),
      .pool_take_id    (id_pick),
      .pool_take_record(id_take_tile),
      .pool_release    (mem_raw_wresp_valid),
      .pool_release_id (resp_index),
      .pool_busy       (id_busy),
      .pool_record     (id_tile)
  );

  // A failed write loses the tile's memory image, so the tile is poisoned. The queue holds
  // one entry per ID, so it never overflows.
  assign poison_in.tile     = id_tile[resp_index];
  assign poison_in.draw_idx = '0;

  wz_fifo #(
      .WIDTH($bits(wz_hiz_poison_t)),
      .DEPTH(Ids)
  ) u_poison_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (mem_raw_wresp_valid && mem_raw_wresp.error),
      .fifo_in_ready (poison_in_ready),
      .fifo_in_data  (poison_in),
      .fifo_out_valid(raw_poison_valid),
      .fifo_out_ready(raw_poison_ready),
      .fifo_out_data (raw_poison),
      .fifo_count    (poison_count)
  );

  assign raw_idle = !job_valid_q && (id_busy == '0) && !order_valid && (poison_count == '0);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  assign unused_ready = poison_in_ready || order_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
