// =============================================================================
// wz_dc_pkg.sv : Depth cache internal types and helpers
// =============================================================================

package wz_dc_pkg;

  import wz_pkg::*;

  localparam int unsigned DC_RD_LAT = 3;

  // ===========================================================================
  // Bank arbiter requesters, highest priority first
  // ===========================================================================

  localparam int unsigned REQ_LATE_WR0 = 0;
  localparam int unsigned REQ_LATE_WR1 = 1;
  localparam int unsigned REQ_LATE_RD0 = 2;
  localparam int unsigned REQ_LATE_RD1 = 3;
  localparam int unsigned REQ_SCRUB = 4;
  localparam int unsigned REQ_EARLY_WR0 = 5;
  localparam int unsigned REQ_EARLY_WR1 = 6;
  localparam int unsigned REQ_EARLY_RD0 = 7;
  localparam int unsigned REQ_EARLY_RD1 = 8;
  localparam int unsigned REQ_FILL = 9;
  localparam int unsigned REQ_EVICT = 10;
  localparam int unsigned REQ_FILL1 = 11;
  localparam int unsigned REQ_EVICT1 = 12;
  localparam int unsigned REQUESTERS = 13;
  localparam int unsigned REQ_W = 4;

  // Line reads that may take the interlock, in lock pool order
  localparam int unsigned LOCK_POOLS = 4;
  localparam int unsigned LOCKS_PER_POOL = DC_PORT_LOCKS;

  // Lines waiting in each bank's write queue
  localparam int unsigned DC_WRITE_QUEUE = 4;
  localparam int unsigned WQ_COUNT_W = $clog2(DC_WRITE_QUEUE + 1);

  // Descriptors that can sit between HiZ's request choice and the tag stage's allocation:
  // HiZ lookup (2), in-order queue (16), record pipeline and output queue (8), tag stage (1),
  // two taken while the first exact report of a run is on its way to the port, and one spare
  localparam int unsigned REPORT_BACKLOG = 30;

  // Line dirty bits of a tag entry: the depth plane from bit 0, the stencil plane above it
  localparam int unsigned DIRTY_DEPTH_LINES = 32;
  localparam int unsigned DIRTY_STENCIL_LINES = 8;
  localparam int unsigned DIRTY_W = DIRTY_DEPTH_LINES + DIRTY_STENCIL_LINES;

  localparam int unsigned LINE_WORDS = LINE_W / 64;
  localparam int unsigned LINE_CHECK_W = LINE_WORDS * 8;
  localparam int unsigned BANK_WORD_W = LINE_W + LINE_CHECK_W;

  // ===========================================================================
  // Requests into the bank arbiter
  // ===========================================================================

  typedef struct packed {
    logic              write;
    wz_line_addr_t     addr;
    logic              lock;
    logic              unlock;
    logic [LINE_W-1:0] data;
  } dc_bank_req_t;

  typedef struct packed {
    logic [REQ_W-1:0]  requester;
    logic              write;
    logic              lock;
    wz_line_addr_t     addr;
    logic [LINE_W-1:0] data;
  } dc_bank_cmd_t;

  // ===========================================================================
  // Tile geometry
  // ===========================================================================

  // Largest number of depth-plane units a tile can take in this build
  function automatic int unsigned max_depth_units(input int unsigned msaa_max);
    return (msaa_max >= 4) ? msaa_max / 2 : 1;
  endfunction

  // log2 of the depth-plane line count (1x D16 is 2 lines, 8x D32F is 32)
  function automatic logic [2:0] depth_lines_log2(input wz_format_e format, input logic [1:0] samples_log2);
    return 3'(samples_log2) + ((format == FMT_D16) ? 3'd1 : 3'd2);
  endfunction

  function automatic logic has_stencil_plane(input wz_format_e format);
    return format == FMT_D32FS8;
  endfunction

  // Data units of the depth plane
  function automatic logic [2:0] depth_units(input wz_format_e format, input logic [1:0] samples_log2);
    logic [2:0] lines_log2;
    lines_log2 = depth_lines_log2(format, samples_log2);
    return (lines_log2 <= 3'd3) ? 3'd1 : (3'd1 << (lines_log2 - 3'd3));
  endfunction

  function automatic logic [2:0] tile_units(input wz_format_e format, input logic [1:0] samples_log2);
    return depth_units(format, samples_log2) + 3'(has_stencil_plane(format));
  endfunction

  // Lines of one plane, and the stencil plane count is one line per sample
  function automatic logic [5:0] plane_lines(input wz_format_e format, input logic [1:0] samples_log2,
                                             input logic stencil_plane);
    if (stencil_plane) begin
      return 6'd1 << samples_log2;
    end
    return 6'd1 << depth_lines_log2(format, samples_log2);
  endfunction

  // Surface clear value repeated over one line
  function automatic logic [LINE_W-1:0] clear_line(input wz_format_e format, input logic stencil_plane,
                                                   input logic [SAMPLE_WORD_W-1:0] clear_depth,
                                                   input logic [STENCIL_W-1:0] clear_stencil);
    logic [LINE_W-1:0] line;
    for (int unsigned i = 0; i < LINE_W / 32; i++) begin
      if (stencil_plane) begin
        line[i*32+:32] = {4{clear_stencil}};
      end else if (format == FMT_D16) begin
        line[i*32+:32] = {2{clear_depth[15:0]}};
      end else if (format == FMT_D24S8) begin
        line[i*32+:32] = {clear_depth[23:0], clear_stencil};
      end else begin
        line[i*32+:32] = clear_depth;
      end
    end
    return line;
  endfunction

  // ===========================================================================
  // Depth keys
  // ===========================================================================

  function automatic logic [DEPTH_KEY_W-1:0] key_min(input logic [DEPTH_KEY_W-1:0] a, input logic [DEPTH_KEY_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  function automatic logic [DEPTH_KEY_W-1:0] key_max(input logic [DEPTH_KEY_W-1:0] a, input logic [DEPTH_KEY_W-1:0] b);
    return (b > a) ? b : a;
  endfunction

  // ===========================================================================
  // Tile records passed between the tag stage, miss tracker and write-back
  // ===========================================================================

  typedef struct packed {
    logic [CACHE_ENTRY_W-1:0] entry;
    logic [SURF_IDX_W-1:0]    surface;
    logic [TILE_COORD_W-1:0]  tile_x;
    logic [TILE_COORD_W-1:0]  tile_y;
    wz_format_e               format;
    logic [1:0]               samples_log2;
    logic [DRAW_IDX_W-1:0]    draw_idx;
  } dc_tile_t;

  // A job with no dirty line is read for its range and not written
  typedef struct packed {
    dc_tile_t           tile;
    logic               drop;
    logic [DIRTY_W-1:0] dirty;
    logic               raw_in_memory;
  } dc_evict_job_t;

  function automatic int unsigned dirty_index(input logic stencil_plane, input logic [LINE_IN_TILE_W-1:0] line);
    return stencil_plane ? DIRTY_DEPTH_LINES + 32'(line) : 32'(line);
  endfunction

endpackage
