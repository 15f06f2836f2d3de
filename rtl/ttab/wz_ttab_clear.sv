// =============================================================================
// wz_ttab_clear.sv : Fast-clear line requests of a tile rectangle
// =============================================================================

module wz_ttab_clear
  import wz_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  wz_surface_t   [    SURFACES-1:0] front_all_surface,
    input  logic                             front_ttab_clear_valid,
    output logic                             ttab_front_clear_ready,
    input  wz_clear_cmd_t                    front_ttab_clear,
    output logic                             ttab_front_clear_done,
    input  logic                             clear_quiet,
    input  logic                             clear_settled,
    output logic                             clear_busy,
    output logic                             clear_req_valid,
    input  logic                             clear_req_ready,
    output logic          [  SURF_IDX_W-1:0] clear_req_surface,
    output logic          [TILE_COORD_W-1:0] clear_req_tile_x,
    output logic          [TILE_COORD_W-1:0] clear_req_tile_y,
    output logic                             clear_req_single,
    output logic          [            63:0] clear_req_mask
);

  typedef enum logic [2:0] {
    CLEAR_IDLE,
    CLEAR_WAIT,
    CLEAR_RUN,
    CLEAR_DRAIN,
    CLEAR_DONE
  } clear_state_e;

  clear_state_e                     state_q;
  wz_clear_cmd_t                    cmd_q;
  logic                             block_mode_q;
  logic          [TILE_COORD_W-1:0] x_q;
  logic          [TILE_COORD_W-1:0] y_q;
  logic          [TILE_COORD_W-1:0] x_first;
  logic          [TILE_COORD_W-1:0] x_last;
  logic          [TILE_COORD_W-1:0] y_last;
  logic                             step;
  logic                             row_end;
  logic                             rect_end;
  logic                             cmd_block_mode;
  logic                             cmd_empty;

  // Whole 8x8-tile lines need both dimensions at least 8 tiles, otherwise tiles go one at a time
  assign cmd_block_mode = (front_all_surface[front_ttab_clear.surface].tiles_x_log2 >= 4'd3) &&
      (front_all_surface[front_ttab_clear.surface].tiles_y_log2 >= 4'd3);
  assign cmd_empty = (front_ttab_clear.x0 > front_ttab_clear.x1) || (front_ttab_clear.y0 > front_ttab_clear.y1);

  assign ttab_front_clear_ready = rst_n && (state_q == CLEAR_IDLE);
  assign clear_busy = (state_q != CLEAR_IDLE);

  // ===========================================================================
  // Rectangle walk
  // ===========================================================================

  assign x_first = block_mode_q ? {cmd_q.x0[TILE_COORD_W-1:3], 3'b000} : cmd_q.x0;
  assign x_last = block_mode_q ? {cmd_q.x1[TILE_COORD_W-1:3], 3'b000} : cmd_q.x1;
  assign y_last = block_mode_q ? {cmd_q.y1[TILE_COORD_W-1:3], 3'b000} : cmd_q.y1;
  assign row_end = (x_q == x_last);
  assign rect_end = row_end && (y_q == y_last);
  assign step = (state_q == CLEAR_RUN) && (!clear_req_valid || clear_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CLEAR_IDLE;
      block_mode_q <= 1'b0;
      x_q          <= '0;
      y_q          <= '0;
    end else begin
      unique case (state_q)
        CLEAR_IDLE: begin
          if (front_ttab_clear_valid) begin
            state_q <= cmd_empty ? CLEAR_DONE : CLEAR_WAIT;
            block_mode_q <= cmd_block_mode;
            x_q          <= cmd_block_mode ? {front_ttab_clear.x0[TILE_COORD_W-1:3], 3'b000} :
                front_ttab_clear.x0;
            y_q          <= cmd_block_mode ? {front_ttab_clear.y0[TILE_COORD_W-1:3], 3'b000} :
                front_ttab_clear.y0;
          end
        end
        CLEAR_WAIT: begin
          if (clear_quiet) begin
            state_q <= CLEAR_RUN;
          end
        end
        CLEAR_RUN: begin
          if (step) begin
            if (rect_end) begin
              state_q <= CLEAR_DRAIN;
            end else if (row_end) begin
              x_q <= x_first;
              y_q <= y_q + (block_mode_q ? TILE_COORD_W'(8) : TILE_COORD_W'(1));
            end else begin
              x_q <= x_q + (block_mode_q ? TILE_COORD_W'(8) : TILE_COORD_W'(1));
            end
          end
        end
        CLEAR_DRAIN: begin
          if (!clear_req_valid && clear_settled) begin
            state_q <= CLEAR_DONE;
          end
        end
        default: begin
          state_q <= CLEAR_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CLEAR_IDLE && front_ttab_clear_valid) begin
      cmd_q <= front_ttab_clear;
    end
  end

  assign ttab_front_clear_done = (state_q == CLEAR_DONE);

  // ===========================================================================
  // Line request with its tile mask
  // ===========================================================================

  logic [ 7:0] column_in;
  logic [ 7:0] row_in;
  logic [63:0] block_mask;

  for (genvar i = 0; i < 8; i++) begin : g_edges
    logic [TILE_COORD_W:0] column;
    logic [TILE_COORD_W:0] row;
    assign column       = {1'b0, x_q} + (TILE_COORD_W + 1)'(i);
    assign row          = {1'b0, y_q} + (TILE_COORD_W + 1)'(i);
    assign column_in[i] = (column >= {1'b0, cmd_q.x0}) && (column <= {1'b0, cmd_q.x1});
    assign row_in[i]    = (row >= {1'b0, cmd_q.y0}) && (row <= {1'b0, cmd_q.y1});
  end

  // Line order interleaves x and y bits, x in the even positions
  for (genvar t = 0; t < 64; t++) begin : g_mask
    assign block_mask[t] = column_in[{t[4], t[2], t[0]}] && row_in[{t[5], t[3], t[1]}];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_req_valid <= 1'b0;
    end else if (!clear_req_valid || clear_req_ready) begin
      clear_req_valid <= (state_q == CLEAR_RUN);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      clear_req_surface <= cmd_q.surface;
      clear_req_tile_x  <= x_q;
      clear_req_tile_y  <= y_q;
      clear_req_single  <= !block_mode_q;
      clear_req_mask    <= block_mask;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the clear values are used by the tile front and depth cache
  logic unused_cmd;
  assign unused_cmd = ^{cmd_q.clear_depth, cmd_q.clear_stencil};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
