// =============================================================================
// wz_ttab_input.sv : Tile-table request choice and tile index stage
// =============================================================================

module wz_ttab_input
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  wz_surface_t         [    SURFACES-1:0] front_all_surface,
    input  logic                                   clear_req_valid,
    output logic                                   clear_req_ready,
    input  ttab_request_t                          clear_req,
    input  logic                                   cache_ttab_lookup_valid,
    output logic                                   ttab_cache_lookup_ready,
    input  wz_ttab_lookup_t                        cache_ttab_lookup,
    input  logic                                   cache_ttab_update_valid,
    output logic                                   ttab_cache_update_ready,
    input  wz_ttab_update_t                        cache_ttab_update,
    input  logic                                   hiz_ttab_lookup_valid,
    output logic                                   ttab_hiz_lookup_ready,
    input  wz_hiz_ttab_lookup_t                    hiz_ttab_lookup,
    input  logic                                   hiz_ttab_update_valid,
    output logic                                   ttab_hiz_update_ready,
    input  wz_ttab_update_t                        hiz_ttab_update,
    output logic                                   s1_valid_q,
    output ttab_request_t                          s1_request_q,
    output logic                [TTAB_BLOCK_W-1:0] s1_block_q,
    output logic                [             5:0] s1_tile_q,
    input  logic                                   s1_ready,
    input  logic                                   intake_hold,
    output logic                                   input_empty,
    output logic                                   input_idle
);

  localparam int unsigned IndexW = TILE_INDEX_W;

  // ===========================================================================
  // Request choice
  // ===========================================================================

  // Fast-clear lines go first, then updates, then lookups. The depth cache and HiZ take
  // turns within each kind.
  ttab_request_t       in_request;
  ttab_request_t       head_request;
  logic                in_valid;
  logic                in_ready;
  logic                fifo_ready;
  logic                head_valid;
  logic                head_ready;
  logic          [2:0] in_count;
  logic                prefer_hiz_q;
  logic                take_clear;
  logic                take_cache_update;
  logic                take_hiz_update;
  logic                take_cache_lookup;
  logic                take_hiz_lookup;
  logic                any_update;

  assign in_valid = clear_req_valid || cache_ttab_update_valid || hiz_ttab_update_valid ||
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
      in_request = clear_req;
    end else if (take_cache_update) begin
      in_request.is_update    = 1'b1;
      in_request.tile.surface = cache_ttab_update.surface;
      in_request.tile.tile_x  = cache_ttab_update.tile_x;
      in_request.tile.tile_y  = cache_ttab_update.tile_y;
      in_request.state        = cache_ttab_update.state;
    end else if (take_hiz_update) begin
      in_request.is_update    = 1'b1;
      in_request.from_hiz     = 1'b1;
      in_request.tile.surface = hiz_ttab_update.surface;
      in_request.tile.tile_x  = hiz_ttab_update.tile_x;
      in_request.tile.tile_y  = hiz_ttab_update.tile_y;
      in_request.state        = hiz_ttab_update.state;
    end else if (take_cache_lookup) begin
      in_request.cache_entry  = cache_ttab_lookup.cache_entry;
      in_request.tile.surface = cache_ttab_lookup.surface;
      in_request.tile.tile_x  = cache_ttab_lookup.tile_x;
      in_request.tile.tile_y  = cache_ttab_lookup.tile_y;
    end else begin
      in_request.from_hiz = 1'b1;
      in_request.hiz_id   = hiz_ttab_lookup.id;
      in_request.tile     = hiz_ttab_lookup.tile;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_hiz_q <= 1'b0;
    end else if (in_valid && in_ready && !take_clear) begin
      prefer_hiz_q <= !(take_hiz_update || take_hiz_lookup);
    end
  end

  assign in_ready                = fifo_ready && !intake_hold;
  assign clear_req_ready         = in_ready && take_clear;
  assign ttab_cache_update_ready = in_ready && take_cache_update;
  assign ttab_hiz_update_ready   = in_ready && take_hiz_update;
  assign ttab_cache_lookup_ready = in_ready && take_cache_lookup;
  assign ttab_hiz_lookup_ready   = in_ready && take_hiz_lookup;

  wz_fifo #(
      .WIDTH($bits(ttab_request_t)),
      .DEPTH(4)
  ) u_in_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (in_valid && !intake_hold),
      .fifo_in_ready (fifo_ready),
      .fifo_in_data  (in_request),
      .fifo_out_valid(head_valid),
      .fifo_out_ready(head_ready),
      .fifo_out_data (head_request),
      .fifo_count    (in_count)
  );

  // ===========================================================================
  // Stage 1: tile index
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts are used here
  wz_surface_t              head_surface;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [IndexW-1:0] head_index;

  assign head_surface = front_all_surface[head_request.tile.surface];
  assign head_index = tile_index(
      head_request.tile.tile_x, head_request.tile.tile_y, head_surface.tiles_x_log2, head_surface.tiles_y_log2
  );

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

  assign input_empty = (in_count == '0) && !s1_valid_q;
  assign input_idle  = !in_valid && input_empty;

endmodule
