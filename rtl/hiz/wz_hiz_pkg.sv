// =============================================================================
// wz_hiz_pkg.sv : HiZ unit types, codes and tile index helpers
// =============================================================================

package wz_hiz_pkg;

  import wz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned HIZ_LINE_TILES = 8;
  localparam int unsigned HIZ_SLOT_W = 3;
  localparam int unsigned HIZ_WAYS = 8;
  localparam int unsigned HIZ_WAY_W = 3;
  localparam int unsigned HIZ_LINE_MAX_W = 9;
  localparam int unsigned LINE_INDEX_W = TILE_INDEX_W - HIZ_SLOT_W;
  localparam int unsigned HIZ_RECORD_W = 2 * HIZ_CODE_W;
  localparam int unsigned HIZ_RECORD_CHK_W = secded_check_w(HIZ_RECORD_W);
  localparam int unsigned HIZ_SEQ_FIELD_W = HIZ_SEQ_W + 1;
  localparam int unsigned HIZ_SEQ_CHK_W = secded_check_w(HIZ_SEQ_FIELD_W);
  localparam int unsigned HIZ_WORD_W       = HIZ_RECORD_W + HIZ_RECORD_CHK_W + HIZ_SEQ_FIELD_W + HIZ_SEQ_CHK_W;
  localparam int unsigned HIZ_FILLS = 4;
  localparam int unsigned HIZ_FILL_W = 2;
  localparam int unsigned HIZ_WBS = 12;
  localparam int unsigned HIZ_WB_W = 4;
  localparam int unsigned HIZ_FILL_ID_BASE = 48;
  localparam int unsigned HIZ_WB_ID_BASE = 52;
  localparam int unsigned HIZ_INVAL_TRIES = 4;
  localparam int unsigned HIZ_TRIES_W = 2;
  localparam int unsigned HIZ_PEND_ENTRIES = 32;
  localparam int unsigned HIZ_PEND_W = $clog2(HIZ_PEND_ENTRIES);

  localparam logic [HIZ_CODE_W-1:0] HIZ_POISON_LO = 16'hFFFF;
  localparam logic [HIZ_CODE_W-1:0] HIZ_POISON_HI = 16'h0000;

  // ===========================================================================
  // Records and operations
  // ===========================================================================

  typedef struct packed {
    logic [HIZ_CODE_W-1:0] hi;
    logic [HIZ_CODE_W-1:0] lo;
  } hiz_range_t;

  // Record as held on chip: the range goes to memory, the writer number does not
  typedef struct packed {
    logic                 seq_valid;
    logic [HIZ_SEQ_W-1:0] seq;
    hiz_range_t           range;
  } hiz_entry_t;

  typedef enum logic [2:0] {
    OP_DESC    = 3'd0,
    OP_MARKER  = 3'd1,
    OP_REPORT  = 3'd2,
    OP_POISON  = 3'd3,
    OP_INSTALL = 3'd4,
    OP_WB      = 3'd5,
    OP_CLEAR   = 3'd6,
    OP_NONE    = 3'd7
  } hiz_op_e;

  typedef enum logic [1:0] {
    WB_EVICT = 2'd0,
    WB_FLUSH = 2'd1,
    WB_INVAL = 2'd2
  } hiz_wb_kind_e;

  // Provisional range of one tile, set by a full-coverage writer before its direct report
  typedef struct packed {
    logic [SURF_IDX_W-1:0]   surface;
    logic [LINE_INDEX_W-1:0] line_index;
    logic [HIZ_SEQ_W-1:0]    seq;
    hiz_range_t              range;
  } hiz_pend_t;

  // One operation of the record pipeline
  typedef struct packed {
    hiz_op_e                   kind;
    logic [HIZ_LINE_MAX_W-1:0] line;
    logic [HIZ_SLOT_W-1:0]     slot;
    wz_tile_ref_t              tile;
    logic [LINE_INDEX_W-1:0]   line_index;
    wz_desc_t                  desc;
    hiz_range_t                report_range;
    logic [HIZ_SEQ_W-1:0]      report_seq;
    logic [HIZ_FILL_W-1:0]     fill;
    logic [HIZ_WB_W-1:0]       wb_id;
    hiz_wb_kind_e              wb_kind;
    logic [HIZ_LINE_TILES-1:0] clear_mask;
    hiz_range_t                clear_range;
    logic                      queue_fixed;
    logic                      queue_bad;
  } hiz_op_t;

  // Copy of the fields of a queued operation that name its tile, its packet and its marker
  typedef struct packed {
    hiz_op_e                   kind;
    logic [HIZ_LINE_MAX_W-1:0] line;
    logic [HIZ_SLOT_W-1:0]     slot;
    wz_tile_ref_t              tile;
    logic [LINE_INDEX_W-1:0]   line_index;
    logic [STORE_IDX_W-1:0]    store_idx;
    logic [DRAW_IDX_W-1:0]     draw_idx;
    logic [TILE_QUADS-1:0]     quad_mask;
    logic [QUAD_COUNT_W-1:0]   quad_count;
    logic                      is_marker;
    wz_event_e                 marker_code;
    logic                      marker_flag;
    logic [31:0]               marker_arg;
  } hiz_queue_key_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the key is a copy of some fields only
  function automatic hiz_queue_key_t queue_key_of(input hiz_op_t op);
    hiz_queue_key_t key;
    key.kind        = op.kind;
    key.line        = op.line;
    key.slot        = op.slot;
    key.tile        = op.tile;
    key.line_index  = op.line_index;
    key.store_idx   = op.desc.store_idx;
    key.draw_idx    = op.desc.draw_idx;
    key.quad_mask   = op.desc.quad_mask;
    key.quad_count  = op.desc.quad_count;
    key.is_marker   = op.desc.is_marker;
    key.marker_code = op.desc.marker_code;
    key.marker_flag = op.desc.marker_flag;
    key.marker_arg  = op.desc.marker_arg;
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic hiz_op_t with_queue_key(input hiz_op_t op, input hiz_queue_key_t key);
    hiz_op_t result;
    result                  = op;
    result.kind             = key.kind;
    result.line             = key.line;
    result.slot             = key.slot;
    result.tile             = key.tile;
    result.line_index       = key.line_index;
    result.desc.store_idx   = key.store_idx;
    result.desc.draw_idx    = key.draw_idx;
    result.desc.quad_mask   = key.quad_mask;
    result.desc.quad_count  = key.quad_count;
    result.desc.is_marker   = key.is_marker;
    result.desc.marker_code = key.marker_code;
    result.desc.marker_flag = key.marker_flag;
    result.desc.marker_arg  = key.marker_arg;
    if (key.kind == OP_DESC) begin
      result.desc.surface = key.tile.surface;
      result.desc.tile_x  = key.tile.tile_x;
      result.desc.tile_y  = key.tile.tile_y;
    end
    return result;
  endfunction

  // floor(f * 2^24) of a float32 in [0, 1]
  function automatic logic [24:0] float_fixed24(input logic [FLOAT_W-1:0] value);
    logic [ 7:0] exponent;
    logic [23:0] mantissa;
    exponent = value[30:23];
    mantissa = {1'b1, value[22:0]};
    if (value[31] || exponent == 8'd0) begin
      return '0;
    end else if (exponent >= 8'd127) begin
      return 25'h100_0000;
    end else if (exponent < 8'd102) begin
      return '0;
    end else begin
      return 25'(mantissa >> (8'd126 - exponent));
    end
  endfunction

  // Viewport limit as a format value, one unit outward of the late test rounding
  function automatic logic [SAMPLE_WORD_W-1:0] viewport_value(
      input logic [FLOAT_W-1:0] value, input wz_format_e format, input logic upper);
    logic [24:0] fixed;
    logic [24:0] widened;
    logic [24:0] limit;
    if (format == FMT_D32FS8) begin
      return value[31] ? '0 : value;
    end
    fixed = float_fixed24(value);
    if (format == FMT_D16) begin
      fixed = fixed >> 8;
      limit = 25'h00_FFFF;
    end else begin
      limit = 25'hFF_FFFF;
    end
    if (upper) begin
      widened = fixed + 1'b1;
      widened = (widened > limit) ? limit : widened;
    end else begin
      widened = (fixed == '0) ? '0 : fixed - 1'b1;
      widened = (widened > limit) ? limit : widened;
    end
    return SAMPLE_WORD_W'(widened);
  endfunction

  // A descriptor of the tile whose depth-cache poison request is taken in this cycle
  /* verilator lint_off UNUSEDSIGNAL */  // only the kind and tile are compared
  function automatic logic op_marked(input hiz_op_t op, input logic mark_valid, input wz_tile_ref_t mark_tile);
    return mark_valid && (op.kind == OP_DESC) && (op.tile == mark_tile);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Provisional range slot of a tile: the low bits of its tile index
  /* verilator lint_off UNUSEDSIGNAL */  // only the low line index bits choose the slot
  function automatic logic [HIZ_PEND_W-1:0] pend_slot_of(input logic [LINE_INDEX_W-1:0] line_index,
                                                          input logic [HIZ_SLOT_W-1:0] slot);
    return {line_index[HIZ_PEND_W-HIZ_SLOT_W-1:0], slot};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_poison(input hiz_range_t range);
    return range.lo > range.hi;
  endfunction

  function automatic hiz_range_t range_union(input hiz_range_t a, input hiz_range_t b);
    hiz_range_t result;
    result.lo = (a.lo < b.lo) ? a.lo : b.lo;
    result.hi = (a.hi > b.hi) ? a.hi : b.hi;
    return result;
  endfunction

endpackage
