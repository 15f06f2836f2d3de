// =============================================================================
// wz_hiz_lost.sv : Poison codes of dropped HiZ lines
// =============================================================================

module wz_hiz_lost
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Line dropped after its last failed write
    input logic                      drop_valid,
    input logic [    SURF_IDX_W-1:0] drop_surface,
    input logic [  LINE_INDEX_W-1:0] drop_line_index,
    input logic [HIZ_LINE_TILES-1:0] drop_poison,

    // Fast clear and surface commit
    input logic                           clear_take,
    input wz_clear_cmd_t                  clear_cmd,
    input logic                           clear_done,
    input logic                           inval_take,
    input logic          [SURF_IDX_W-1:0] inval_idx,
    input logic                           inval_done,

    // Line being installed
    input  logic [    SURF_IDX_W-1:0] fill_surface,
    input  logic [  LINE_INDEX_W-1:0] fill_line_index,
    output logic [HIZ_LINE_TILES-1:0] fill_poison,

    // Surfaces that lost more lines than the table holds
    output logic [SURFACES-1:0] lost_all_q
);

  localparam int unsigned Tiles = HIZ_LINE_TILES;
  localparam int unsigned EntryW = $clog2(DEPTH);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("wz_hiz_lost: DEPTH %0d below 2 or not a power of two", DEPTH);
  end

  logic          [     DEPTH-1:0]                   entry_valid_q;
  logic          [     DEPTH-1:0][  SURF_IDX_W-1:0] entry_surface_q;
  logic          [     DEPTH-1:0][LINE_INDEX_W-1:0] entry_line_index_q;
  logic          [     DEPTH-1:0][       Tiles-1:0] entry_poison_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the surface and rectangle are read here
  wz_clear_cmd_t                                    clear_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             clear_whole_q;
  logic          [SURF_IDX_W-1:0]                   inval_surface_q;

  // ===========================================================================
  // Fill lookup
  // ===========================================================================

  always_comb begin
    fill_poison = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (entry_valid_q[e] && entry_surface_q[e] == fill_surface && entry_line_index_q[e] == fill_line_index) begin
        fill_poison = fill_poison | entry_poison_q[e];
      end
    end
  end

  // ===========================================================================
  // Fast clear: tiles inside the rectangle leave their entries
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts of a surface entry are read here
  wz_surface_t clear_surface_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clear_surface_entry = front_all_surface[clear_cmd.surface];

  always_ff @(posedge clk) begin
    if (inval_take) begin
      inval_surface_q <= inval_idx;
    end
    if (clear_take) begin
      clear_q <= clear_cmd;
      clear_whole_q <= (clear_cmd.x0 == '0) && (clear_cmd.y0 == '0) &&
          ({1'b0, clear_cmd.x1} >= ((TILE_COORD_W + 1)'(1) << clear_surface_entry.tiles_x_log2) - 1'b1) &&
          ({1'b0, clear_cmd.y1} >= ((TILE_COORD_W + 1)'(1) << clear_surface_entry.tiles_y_log2) - 1'b1);
    end
  end

  logic [DEPTH-1:0][Tiles-1:0] entry_poison_kept;
  logic [DEPTH-1:0]            entry_kept;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      wz_surface_t surface;
      /* verilator lint_on UNUSEDSIGNAL */
      surface = front_all_surface[entry_surface_q[e]];
      entry_poison_kept[e] = entry_poison_q[e];
      for (int t = 0; t < Tiles; t++) begin
        /* verilator lint_off UNUSEDSIGNAL */  // the surface of the entry is known
        wz_tile_ref_t tile;
        /* verilator lint_on UNUSEDSIGNAL */
        tile = tile_of_index(entry_surface_q[e], {entry_line_index_q[e], HIZ_SLOT_W'(t)}, surface.tiles_x_log2,
                             surface.tiles_y_log2);
        if (clear_done && entry_surface_q[e] == clear_q.surface && (clear_whole_q ||
            ((tile.tile_x >= clear_q.x0) && (tile.tile_x <= clear_q.x1) &&
             (tile.tile_y >= clear_q.y0) && (tile.tile_y <= clear_q.y1)))) begin
          entry_poison_kept[e][t] = 1'b0;
        end
      end
      if (inval_done && entry_surface_q[e] == inval_surface_q) begin
        entry_poison_kept[e] = '0;
      end
      entry_kept[e] = entry_valid_q[e] && (entry_poison_kept[e] != '0);
    end
  end

  // ===========================================================================
  // Drops: merge with the entry of the same line, else take a free entry
  // ===========================================================================

  logic              drop_match;
  logic [EntryW-1:0] drop_match_entry;
  logic              drop_free;
  logic [EntryW-1:0] drop_free_entry;
  logic              drop_push;

  assign drop_push = drop_valid && (drop_poison != '0);

  always_comb begin
    drop_match       = 1'b0;
    drop_match_entry = '0;
    drop_free        = 1'b0;
    drop_free_entry  = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (entry_kept[e] && entry_surface_q[e] == drop_surface && entry_line_index_q[e] == drop_line_index) begin
        drop_match       = 1'b1;
        drop_match_entry = EntryW'(e);
      end
      if (!entry_kept[e]) begin
        drop_free       = 1'b1;
        drop_free_entry = EntryW'(e);
      end
    end
  end

  logic entry_write;

  assign entry_write = clear_done || inval_done || drop_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q  <= '0;
      entry_poison_q <= '0;
    end else if (entry_write) begin
      entry_valid_q  <= entry_kept;
      entry_poison_q <= entry_poison_kept;
      if (drop_push && drop_match) begin
        entry_poison_q[drop_match_entry] <= entry_poison_kept[drop_match_entry] | drop_poison;
      end else if (drop_push && drop_free) begin
        entry_valid_q[drop_free_entry]  <= 1'b1;
        entry_poison_q[drop_free_entry] <= drop_poison;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drop_push && !drop_match && drop_free) begin
      entry_surface_q[drop_free_entry]    <= drop_surface;
      entry_line_index_q[drop_free_entry] <= drop_line_index;
    end
  end

  // A drop that finds the table full poisons the whole surface until a whole-surface clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_all_q <= '0;
    end else begin
      for (int s = 0; s < SURFACES; s++) begin
        if (drop_push && !drop_match && !drop_free && drop_surface == SURF_IDX_W'(s)) begin
          lost_all_q[s] <= 1'b1;
        end else if ((clear_done && clear_whole_q && clear_q.surface == SURF_IDX_W'(s)) ||
                     (inval_done && inval_surface_q == SURF_IDX_W'(s))) begin
          lost_all_q[s] <= 1'b0;
        end
      end
    end
  end

endmodule
