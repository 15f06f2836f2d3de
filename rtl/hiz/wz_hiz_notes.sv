// =============================================================================
// wz_hiz_notes.sv : Queue of tile notes, one tile per transfer
// =============================================================================

// A note names one line and a mask of its tiles. The head note leaves its queue
// after the last tile of its mask has been taken.
module wz_hiz_notes
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter  int unsigned DEPTH  = 8,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Notes in
    input  logic                      note_in_valid,
    output logic                      note_in_ready,
    input  logic [    SURF_IDX_W-1:0] note_in_surface,
    input  logic [  LINE_INDEX_W-1:0] note_in_line_index,
    input  logic [HIZ_LINE_TILES-1:0] note_in_mask,
    input  logic [    DRAW_IDX_W-1:0] note_in_draw_idx,
    input  logic                      note_in_queue,
    output logic [        CountW-1:0] note_count,

    // Tiles out
    output logic                            note_out_valid,
    input  logic                            note_out_ready,
    output logic         [TILE_INDEX_W-1:0] note_out_index,
    output wz_tile_ref_t                    note_out_tile,
    output wz_surface_t                     note_out_surface,
    output logic         [  DRAW_IDX_W-1:0] note_out_draw_idx,
    output logic                            note_out_queue
);

  localparam int unsigned Tiles = HIZ_LINE_TILES;

  typedef struct packed {
    logic [SURF_IDX_W-1:0]   surface;
    logic [LINE_INDEX_W-1:0] line_index;
    logic [Tiles-1:0]        mask;
    logic [DRAW_IDX_W-1:0]   draw_idx;
    logic                    from_queue;
  } note_t;

  function automatic logic [HIZ_SLOT_W-1:0] next_slot(input logic [Tiles-1:0] mask);
    for (int t = 0; t < Tiles; t++) begin
      if (mask[t]) return HIZ_SLOT_W'(t);
    end
    return '0;
  endfunction

  // ===========================================================================
  // Queue
  // ===========================================================================

  note_t                  note_in;
  note_t                  head;
  logic                   head_pop;
  logic                   tile_take;
  logic  [     Tiles-1:0] done_q;
  logic  [     Tiles-1:0] left;
  logic  [HIZ_SLOT_W-1:0] pick;

  assign note_in.surface    = note_in_surface;
  assign note_in.line_index = note_in_line_index;
  assign note_in.mask       = note_in_mask;
  assign note_in.draw_idx   = note_in_draw_idx;
  assign note_in.from_queue = note_in_queue;

  wz_fifo #(
      .WIDTH($bits(note_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (note_in_valid),
      .fifo_in_ready (note_in_ready),
      .fifo_in_data  (note_in),
      .fifo_out_valid(note_out_valid),
      .fifo_out_ready(head_pop),
      .fifo_out_data (head),
      .fifo_count    (note_count)
  );

  // ===========================================================================
  // Tile walk of the head note
  // ===========================================================================

  assign left      = head.mask & ~done_q;
  assign pick      = next_slot(left);
  assign tile_take = note_out_valid && note_out_ready;
  assign head_pop  = tile_take && ((left & ~(Tiles'(1) << pick)) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (head_pop) begin
      done_q <= '0;
    end else if (tile_take) begin
      done_q <= done_q | (Tiles'(1) << pick);
    end
  end

  assign note_out_index = {head.line_index, pick};
  assign note_out_surface = front_all_surface[head.surface];
  assign note_out_tile = tile_of_index(
      head.surface, note_out_index, note_out_surface.tiles_x_log2, note_out_surface.tiles_y_log2
  );
  assign note_out_draw_idx = head.draw_idx;
  assign note_out_queue = head.from_queue;

endmodule
