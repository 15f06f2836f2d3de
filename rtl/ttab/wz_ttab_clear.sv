// =============================================================================
// wz_ttab_clear.sv : Fast-clear line requests of a tile rectangle
// =============================================================================

module wz_ttab_clear
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  wz_surface_t   [SURFACES-1:0] front_all_surface,
    input  logic                         front_ttab_clear_valid,
    output logic                         ttab_front_clear_ready,
    input  wz_clear_cmd_t                front_ttab_clear,
    output logic                         ttab_front_clear_done,
    input  logic                         clear_quiet,
    input  logic                         clear_settled,
    input  logic                         raw_idle,
    output logic                         clear_busy,
    output logic                         clear_req_valid,
    input  logic                         clear_req_ready,
    output ttab_request_t                clear_req
);

  typedef enum logic [2:0] {
    CLEAR_IDLE,
    CLEAR_WAIT,
    CLEAR_RAW_RUN,
    CLEAR_RAW_DRAIN,
    CLEAR_RUN,
    CLEAR_DRAIN,
    CLEAR_DONE
  } clear_state_e;

  clear_state_e                     state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the clear value is compared when the command is taken
  wz_clear_cmd_t                    cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             active_q;
  logic                             block_mode_q;
  logic                             new_value_q;
  logic                             empty_q;
  logic          [TILE_COORD_W-1:0] x_q;
  logic          [TILE_COORD_W-1:0] y_q;
  logic          [TILE_COORD_W-1:0] x_first;
  logic          [TILE_COORD_W-1:0] x_last;
  logic          [TILE_COORD_W-1:0] y_last;
  logic          [TILE_COORD_W-1:0] x_start;
  logic          [TILE_COORD_W-1:0] y_start;
  logic          [TILE_COORD_W-1:0] surface_x_last;
  logic          [TILE_COORD_W-1:0] surface_y_last;
  logic                             running;
  logic                             raw_phase;
  logic                             step;
  logic                             row_end;
  logic                             rect_end;
  logic                             cmd_block_mode;
  logic                             cmd_empty;
  logic                             cmd_new_value;
  /* verilator lint_off UNUSEDSIGNAL */  // the tile counts and clear value are read here
  wz_surface_t                      cmd_surface;
  wz_surface_t                      run_surface;
  /* verilator lint_on UNUSEDSIGNAL */

  // Out-of-reset flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Whole 8x8-tile lines need both dimensions at least 8 tiles, otherwise tiles go one at a time
  assign cmd_surface = front_all_surface[front_ttab_clear.surface];
  assign cmd_block_mode = (cmd_surface.tiles_x_log2 >= 4'd3) && (cmd_surface.tiles_y_log2 >= 4'd3);
  assign cmd_empty = (front_ttab_clear.x0 > front_ttab_clear.x1) || (front_ttab_clear.y0 > front_ttab_clear.y1);

  // The active entry still holds the old clear value until the clear is done
  assign cmd_new_value = (front_ttab_clear.clear_depth != cmd_surface.clear_depth) ||
      (front_ttab_clear.clear_stencil != cmd_surface.clear_stencil);

  assign ttab_front_clear_ready = active_q && (state_q == CLEAR_IDLE);
  assign clear_busy = (state_q != CLEAR_IDLE);

  // ===========================================================================
  // Walk over the surface, then over the rectangle
  // ===========================================================================

  // Coordinates are 12 bits, so larger log2 sizes act as 12
  assign run_surface = front_all_surface[cmd_q.surface];
  assign surface_x_last = (run_surface.tiles_x_log2 >= 4'(TILE_COORD_W)) ? '1 :
      ~({TILE_COORD_W{1'b1}} << run_surface.tiles_x_log2);
  assign surface_y_last = (run_surface.tiles_y_log2 >= 4'(TILE_COORD_W)) ? '1 :
      ~({TILE_COORD_W{1'b1}} << run_surface.tiles_y_log2);

  assign raw_phase = (state_q == CLEAR_RAW_RUN);
  assign running = (state_q == CLEAR_RUN) || raw_phase;
  assign x_start = raw_phase ? '0 : cmd_q.x0;
  assign x_first = block_mode_q ? {x_start[TILE_COORD_W-1:3], 3'b000} : x_start;
  assign x_last = raw_phase ? (block_mode_q ? {surface_x_last[TILE_COORD_W-1:3], 3'b000} : surface_x_last) :
      (block_mode_q ? {cmd_q.x1[TILE_COORD_W-1:3], 3'b000} : cmd_q.x1);
  assign y_last = raw_phase ? (block_mode_q ? {surface_y_last[TILE_COORD_W-1:3], 3'b000} : surface_y_last) :
      (block_mode_q ? {cmd_q.y1[TILE_COORD_W-1:3], 3'b000} : cmd_q.y1);
  assign y_start = block_mode_q ? {cmd_q.y0[TILE_COORD_W-1:3], 3'b000} : cmd_q.y0;
  assign row_end = (x_q == x_last);
  assign rect_end = row_end && (y_q == y_last);
  assign step = running && (!clear_req_valid || clear_req_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CLEAR_IDLE;
      block_mode_q <= 1'b0;
      new_value_q  <= 1'b0;
      empty_q      <= 1'b0;
      x_q          <= '0;
      y_q          <= '0;
    end else begin
      unique case (state_q)
        CLEAR_IDLE: begin
          if (front_ttab_clear_valid && ttab_front_clear_ready) begin
            state_q      <= (cmd_empty && !cmd_new_value) ? CLEAR_DONE : CLEAR_WAIT;
            block_mode_q <= cmd_block_mode;
            new_value_q  <= cmd_new_value;
            empty_q      <= cmd_empty;
            x_q          <= '0;
            y_q          <= '0;
          end
        end
        CLEAR_WAIT: begin
          if (clear_quiet) begin
            state_q <= new_value_q ? CLEAR_RAW_RUN : CLEAR_RUN;
            if (!new_value_q) begin
              x_q <= x_first;
              y_q <= y_start;
            end
          end
        end
        CLEAR_RAW_RUN, CLEAR_RUN: begin
          if (step) begin
            if (rect_end) begin
              state_q <= raw_phase ? CLEAR_RAW_DRAIN : CLEAR_DRAIN;
            end else if (row_end) begin
              x_q <= x_first;
              y_q <= y_q + (block_mode_q ? TILE_COORD_W'(8) : TILE_COORD_W'(1));
            end else begin
              x_q <= x_q + (block_mode_q ? TILE_COORD_W'(8) : TILE_COORD_W'(1));
            end
          end
        end
        CLEAR_RAW_DRAIN: begin
          // Every raw tile is written, and answered, before a tile of the rectangle is cleared
          if (!clear_req_valid && clear_settled && raw_idle) begin
            state_q <= empty_q ? CLEAR_DRAIN : CLEAR_RUN;
            x_q     <= x_first;
            y_q     <= y_start;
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
    if (front_ttab_clear_valid && ttab_front_clear_ready) begin
      cmd_q <= front_ttab_clear;
    end
  end

  assign ttab_front_clear_done = (state_q == CLEAR_DONE);

  // ===========================================================================
  // Line request with its tile mask
  // ===========================================================================

  logic [             7:0] column_in;
  logic [             7:0] row_in;
  logic [            63:0] block_mask;
  logic                    send;
  logic                    line_in_rect;
  logic [TILE_COORD_W-1:0] name_x;
  logic [TILE_COORD_W-1:0] name_y;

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

  // A line request names the first tile of the rectangle in its line, because a record of an
  // unreadable line carries that tile's state address. Tile order rises with x and with y, so
  // it is the smallest x and y of the rectangle within the line. A line outside the rectangle
  // names its own first tile.
  assign line_in_rect = (column_in != '0) && (row_in != '0);
  assign name_x = (block_mode_q && line_in_rect && (cmd_q.x0 > x_q)) ? cmd_q.x0 : x_q;
  assign name_y = (block_mode_q && line_in_rect && (cmd_q.y0 > y_q)) ? cmd_q.y0 : y_q;

  // The surface walk skips lines and tiles that lie wholly inside the rectangle
  assign send = !raw_phase || (block_mode_q ? (block_mask != '1) : !(column_in[0] && row_in[0]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_req_valid <= 1'b0;
    end else if (!clear_req_valid || clear_req_ready) begin
      clear_req_valid <= running && send;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      clear_req              <= '0;
      clear_req.is_clear     <= 1'b1;
      clear_req.materialize  <= raw_phase;
      clear_req.clear_single <= !block_mode_q;
      clear_req.clear_mask   <= raw_phase ? ~block_mask : block_mask;
      clear_req.tile.surface <= cmd_q.surface;
      clear_req.tile.tile_x  <= name_x;
      clear_req.tile.tile_y  <= name_y;
    end
  end

endmodule
