// =============================================================================
// wz_hiz_walk.sv : HiZ flush, surface invalidate and fast-clear walk
// =============================================================================

module wz_hiz_walk
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned LINES = 512,
    parameter int unsigned LINE_TAG_W = 17
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  wz_surface_t   [  SURFACES-1:0] front_all_surface,
    input  logic                           ctrl_hiz_flush_req,
    input  logic                           front_hiz_surf_inval_valid,
    input  logic          [SURF_IDX_W-1:0] front_hiz_surf_inval_idx,
    input  logic                           front_hiz_clear_valid,
    output logic                           hiz_front_clear_ready,
    input  wz_clear_cmd_t                  front_hiz_clear,

    // Line state
    input logic [LINES-1:0]                     meta_valid_q,
    input logic [LINES-1:0][    LINE_TAG_W-1:0] meta_tag_q,
    input logic [LINES-1:0]                     meta_dirty_q,
    input logic [LINES-1:0][HIZ_LINE_TILES-1:0] meta_tile_valid_q,
    input logic [LINES-1:0]                     meta_evicting_q,

    // Progress of the rest of the unit
    input logic                        pipeline_empty,
    input logic         [         3:0] pipe_count,
    input logic         [ HIZ_WBS-1:0] wb_busy,
    input logic         [         2:0] wb_queue_count,
    input logic         [HIZ_WB_W-1:0] wb_alloc_id,
    input logic                        wb_done_valid,
    input hiz_wb_kind_e                wb_done_kind,
    input logic                        wb_done_error,

    // Operations and results
    output logic                        walk_active,
    output logic                        walk_issue_valid,
    output hiz_op_t                     walk_op,
    input  logic                        walk_take,
    output logic                        walk_inval_now,
    output logic    [$clog2(LINES)-1:0] walk_line,
    output logic                        walk_idle,
    output logic                        walk_clear_whole,
    output logic    [   SURF_IDX_W-1:0] walk_clear_surface,
    output logic                        hiz_ctrl_flush_done,
    output logic                        hiz_front_surf_inval_done,
    output logic                        hiz_front_clear_done
);

  localparam int unsigned Lines = LINES;
  localparam int unsigned LineW = $clog2(LINES);
  localparam int unsigned Sets = LINES / HIZ_WAYS;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned TagW = LINE_TAG_W;
  localparam int unsigned Tiles = HIZ_LINE_TILES;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_DRAIN,
    WALK_LINES,
    WALK_WAIT,
    WALK_DONE
  } walk_state_e;

  typedef enum logic [1:0] {
    JOB_FLUSH,
    JOB_INVAL,
    JOB_CLEAR
  } walk_job_e;

  walk_state_e                      walk_state_q;
  walk_job_e                        walk_job_q;
  logic                             flush_pending_q;
  logic                             inval_pending_q;
  logic          [  SURF_IDX_W-1:0] inval_surface_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the clear value is coded when the command is taken
  wz_clear_cmd_t                    clear_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hiz_range_t                       clear_range_q;
  logic                             clear_whole_q;
  logic                             walk_start;
  logic                             clear_take;
  logic                             walk_skip;
  logic          [  SURF_IDX_W-1:0] walk_surface;
  logic          [        SetW-1:0] walk_set;
  logic          [LINE_INDEX_W-1:0] walk_line_index;
  logic          [       Tiles-1:0] walk_clear_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts and format of a surface entry are read here
  wz_surface_t                      walk_surface_entry;
  wz_surface_t                      clear_surface_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  logic          [       LineW-1:0] walk_line_q;
  logic                             retry_q;
  logic                             drop_q;
  logic          [ HIZ_TRIES_W-1:0] tries_q;
  logic                             wb_settled;

  if (HIZ_INVAL_TRIES < 2 || HIZ_INVAL_TRIES > (1 << HIZ_TRIES_W)) begin : g_bad_tries
    $error("wz_hiz_walk: HIZ_INVAL_TRIES does not fit its counter");
  end

  // ===========================================================================
  // Line scan
  // ===========================================================================

  // The walk looks at eight lines at a time and moves straight to the next line that needs
  // work, so a walk takes one cycle per group plus one per line it acts on
  localparam int unsigned ScanLines = 8;
  localparam int unsigned ScanW = $clog2(ScanLines);
  localparam int unsigned Groups = Lines / ScanLines;
  localparam int unsigned GroupW = LineW - ScanW;

  if (Lines % ScanLines != 0 || Lines < ScanLines) begin : g_bad_lines
    $error("wz_hiz_walk: line count must be a multiple of the scan group");
  end

  logic [   GroupW-1:0] scan_group;
  logic [    ScanW-1:0] scan_offset;
  logic [ScanLines-1:0] scan_wanted;
  logic                 scan_found;
  logic [    ScanW-1:0] scan_next;

  assign scan_group  = walk_line_q[LineW-1:ScanW];
  assign scan_offset = walk_line_q[ScanW-1:0];

  always_comb begin
    for (int i = 0; i < ScanLines; i++) begin
      logic [     LineW-1:0] line;
      logic [SURF_IDX_W-1:0] surface;
      line           = {scan_group, ScanW'(i)};
      surface        = meta_tag_q[line][TagW-1-:SURF_IDX_W];
      scan_wanted[i] = meta_valid_q[line] && !meta_evicting_q[line] && (ScanW'(i) > scan_offset);
      case (walk_job_q)
        JOB_FLUSH: scan_wanted[i] = scan_wanted[i] && meta_dirty_q[line];
        JOB_INVAL: scan_wanted[i] = scan_wanted[i] && (surface == inval_surface_q);
        default:   scan_wanted[i] = scan_wanted[i] && (surface == clear_q.surface);
      endcase
    end
    scan_found = 1'b0;
    scan_next  = '0;
    for (int i = ScanLines - 1; i >= 0; i--) begin
      if (scan_wanted[i]) begin
        scan_found = 1'b1;
        scan_next  = ScanW'(i);
      end
    end
  end

  assign walk_active = (walk_state_q != WALK_IDLE);
  assign walk_line   = walk_line_q;
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign hiz_front_clear_ready = active_q && (walk_state_q == WALK_IDLE) && !flush_pending_q && !inval_pending_q;
  assign clear_take = front_hiz_clear_valid && hiz_front_clear_ready;
  assign walk_start = (walk_state_q == WALK_IDLE) && (flush_pending_q || inval_pending_q || clear_take);

  assign walk_set = walk_line_q[SetW-1:0];
  assign walk_surface = meta_tag_q[walk_line_q][TagW-1:TagW-SURF_IDX_W];
  assign walk_line_index = {meta_tag_q[walk_line_q][TagW-SURF_IDX_W-1:0], walk_set};
  assign walk_surface_entry = front_all_surface[walk_surface];
  assign clear_surface_entry = front_all_surface[front_hiz_clear.surface];

  always_comb begin
    for (int t = 0; t < Tiles; t++) begin
      /* verilator lint_off UNUSEDSIGNAL */  // the surface of the walk is known
      wz_tile_ref_t tile;
      /* verilator lint_on UNUSEDSIGNAL */
      tile = tile_of_index(
        walk_surface,
        {
          walk_line_index, HIZ_SLOT_W'(t)
        },
        walk_surface_entry.tiles_x_log2,
        walk_surface_entry.tiles_y_log2
      );
      walk_clear_mask[t] = (tile.tile_x >= clear_q.x0) && (tile.tile_x <= clear_q.x1) &&
          (tile.tile_y >= clear_q.y0) && (tile.tile_y <= clear_q.y1) && meta_tile_valid_q[walk_line_q][t];
    end
  end

  always_comb begin
    walk_issue_valid     = 1'b0;
    walk_inval_now       = 1'b0;
    walk_op              = '0;
    walk_op.line         = HIZ_LINE_MAX_W'(walk_line_q);
    walk_op.tile.surface = walk_surface;
    walk_op.line_index   = walk_line_index;
    walk_op.wb_id        = wb_alloc_id;
    walk_op.clear_range  = clear_range_q;
    walk_op.clear_mask   = walk_clear_mask;
    if (walk_state_q == WALK_LINES && meta_valid_q[walk_line_q] && !meta_evicting_q[walk_line_q]) begin
      case (walk_job_q)
        JOB_FLUSH: begin
          walk_op.kind     = OP_WB;
          walk_op.wb_kind  = WB_FLUSH;
          walk_issue_valid = meta_dirty_q[walk_line_q];
        end
        JOB_INVAL: begin
          walk_op.kind = OP_WB;
          walk_op.wb_kind = WB_INVAL;
          walk_issue_valid = (walk_surface == inval_surface_q) && meta_dirty_q[walk_line_q] && !drop_q;
          walk_inval_now   = (walk_surface == inval_surface_q) && (!meta_dirty_q[walk_line_q] || drop_q);
        end
        default: begin
          walk_op.kind     = OP_CLEAR;
          walk_issue_valid = (walk_surface == clear_q.surface) && (walk_clear_mask != '0);
        end
      endcase
    end
  end

  assign walk_skip  = (walk_state_q == WALK_LINES) && (!walk_issue_valid || walk_take);
  assign wb_settled = (wb_busy == '0) && (wb_queue_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q    <= WALK_IDLE;
      walk_job_q      <= JOB_FLUSH;
      walk_line_q     <= '0;
      flush_pending_q <= 1'b0;
      inval_pending_q <= 1'b0;
      retry_q         <= 1'b0;
      drop_q          <= 1'b0;
      tries_q         <= '0;
    end else begin
      if (ctrl_hiz_flush_req) begin
        flush_pending_q <= 1'b1;
      end
      if (front_hiz_surf_inval_valid) begin
        inval_pending_q <= 1'b1;
      end
      if (wb_done_valid && wb_done_error && wb_done_kind == WB_INVAL) begin
        retry_q <= 1'b1;
      end
      case (walk_state_q)
        WALK_IDLE: begin
          if (walk_start) begin
            walk_state_q <= WALK_DRAIN;
            walk_line_q  <= '0;
            retry_q      <= 1'b0;
            drop_q       <= 1'b0;
            tries_q      <= '0;
            if (inval_pending_q) begin
              walk_job_q      <= JOB_INVAL;
              inval_pending_q <= front_hiz_surf_inval_valid;
            end else if (flush_pending_q) begin
              walk_job_q      <= JOB_FLUSH;
              flush_pending_q <= ctrl_hiz_flush_req;
            end else begin
              walk_job_q <= JOB_CLEAR;
            end
          end
        end
        WALK_DRAIN: begin
          // A fast clear and a surface invalidate also wait for earlier write-backs, so a failed
          // eviction of the surface is seen by the invalidate's own passes
          if (pipeline_empty && (walk_job_q == JOB_FLUSH || wb_settled)) begin
            walk_state_q <= WALK_LINES;
          end
        end
        WALK_LINES: begin
          if (walk_skip && scan_found) begin
            walk_line_q <= {scan_group, scan_next};
          end else if (walk_skip) begin
            walk_line_q <= {scan_group + 1'b1, ScanW'(0)};
            if (scan_group == GroupW'(Groups - 1)) begin
              walk_state_q <= WALK_WAIT;
            end
          end
        end
        WALK_WAIT: begin
          // A line of the invalidated surface whose write-back failed is written again to its
          // old address, because the commit copies the new entry only after this walk. After
          // the last try the line is dropped, so it never serves the new entry.
          if ((pipe_count == '0) && wb_settled) begin
            if (walk_job_q == JOB_INVAL && retry_q) begin
              walk_state_q <= WALK_LINES;
              walk_line_q  <= '0;
              retry_q      <= 1'b0;
              if (tries_q == HIZ_TRIES_W'(HIZ_INVAL_TRIES - 1)) begin
                drop_q <= 1'b1;
              end else begin
                tries_q <= tries_q + 1'b1;
              end
            end else begin
              walk_state_q <= WALK_DONE;
            end
          end
        end
        default: walk_state_q <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (front_hiz_surf_inval_valid) begin
      inval_surface_q <= front_hiz_surf_inval_idx;
    end
    if (clear_take) begin
      clear_q <= front_hiz_clear;
      clear_range_q.lo <= hiz_floor_code(depth_value_key(clear_surface_entry.format, front_hiz_clear.clear_depth));
      clear_range_q.hi <= hiz_ceil_code(depth_value_key(clear_surface_entry.format, front_hiz_clear.clear_depth));
      clear_whole_q    <= (front_hiz_clear.x0 == '0) && (front_hiz_clear.y0 == '0) &&
          ({1'b0, front_hiz_clear.x1} >= ((TILE_COORD_W + 1)'(1) << clear_surface_entry.tiles_x_log2) - 1'b1) &&
          ({1'b0, front_hiz_clear.y1} >= ((TILE_COORD_W + 1)'(1) << clear_surface_entry.tiles_y_log2) - 1'b1);
    end
  end

  assign hiz_ctrl_flush_done = (walk_state_q == WALK_DONE) && (walk_job_q == JOB_FLUSH);
  assign hiz_front_surf_inval_done = (walk_state_q == WALK_DONE) && (walk_job_q == JOB_INVAL);
  assign hiz_front_clear_done = (walk_state_q == WALK_DONE) && (walk_job_q == JOB_CLEAR);

  assign walk_idle = (walk_state_q == WALK_IDLE) && !flush_pending_q && !inval_pending_q;
  assign walk_clear_whole = clear_whole_q;
  assign walk_clear_surface = clear_q.surface;

endmodule
