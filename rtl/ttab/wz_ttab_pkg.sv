// =============================================================================
// wz_ttab_pkg.sv : Tile-table sizes, line states and request types
// =============================================================================

package wz_ttab_pkg;
  import wz_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned TTAB_WAYS = 8;
  localparam int unsigned TTAB_SETS = 16;
  localparam int unsigned TTAB_LINES = TTAB_WAYS * TTAB_SETS;
  localparam int unsigned TTAB_LINE_W = $clog2(TTAB_LINES);
  localparam int unsigned TTAB_WAY_W = $clog2(TTAB_WAYS);
  localparam int unsigned TTAB_SET_W = $clog2(TTAB_SETS);
  localparam int unsigned TTAB_TILES = 64;
  localparam int unsigned TTAB_CODE_W = 6;
  localparam int unsigned TTAB_LINE_BITS = TTAB_TILES * TTAB_CODE_W;
  localparam int unsigned TTAB_BLOCK_W = TILE_INDEX_W - 6;
  localparam int unsigned TTAB_FILL_ID = 32;
  localparam int unsigned TTAB_MISSES = 4;
  localparam int unsigned TTAB_MISS_W = $clog2(TTAB_MISSES);
  localparam int unsigned TTAB_PARK_DEPTH = 8;
  localparam int unsigned TTAB_PARK_W = $clog2(TTAB_PARK_DEPTH);
  localparam int unsigned TTAB_PARK_CNT_W = $clog2(TTAB_PARK_DEPTH + 1);
  localparam int unsigned TTAB_FAULT_DEPTH = 4;

  // Write IDs 32 to 43 carry line write-backs, 44 to 47 the raw tiles of a fast clear
  localparam int unsigned TTAB_WB_ID_BASE = 32;
  localparam int unsigned TTAB_WB_IDS = 12;
  localparam int unsigned TTAB_RAW_ID_BASE = 44;
  localparam int unsigned TTAB_RAW_IDS = 4;

  // Failed writes of one line in a row before it is dropped
  localparam int unsigned TTAB_INVAL_TRIES = 4;
  localparam int unsigned TTAB_TRIES_W = 2;

  // ===========================================================================
  // Line and operation states
  // ===========================================================================

  typedef enum logic [2:0] {
    LINE_INVALID,
    LINE_FILLING,
    LINE_VALID,
    LINE_PARTIAL,
    LINE_WRITEBACK
  } ttab_line_state_e;

  typedef enum logic [2:0] {
    OP_RAM,
    OP_POISON_SLOT,
    OP_FILL_FAILED,
    OP_CLEAR,
    OP_CLEAR_FULL,
    OP_MATERIAL
  } ttab_op_e;

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A materialize request is a fast-clear line request that turns the cleared tiles of its
  // mask into raw tiles of the old clear value
  typedef struct packed {
    logic                     is_update;
    logic                     is_clear;
    logic                     materialize;
    logic                     clear_single;
    logic [63:0]              clear_mask;
    logic                     from_hiz;
    logic [HIZ_REQ_ID_W-1:0]  hiz_id;
    logic [CACHE_ENTRY_W-1:0] cache_entry;
    wz_tile_ref_t             tile;
    wz_tile_state_e           state;
  } ttab_request_t;

  typedef struct packed {
    ttab_request_t           request;
    logic [TTAB_BLOCK_W-1:0] block;
    logic [5:0]              tile;
    logic                    has_miss;
    logic [TTAB_MISS_W-1:0]  miss;
  } ttab_park_t;

  typedef struct packed {
    logic [TTAB_LINE_W-1:0]  line;
    logic                    evict;
    logic                    force_drop;
    logic [SURF_IDX_W-1:0]   surface;
    logic [TTAB_BLOCK_W-1:0] block;
  } ttab_job_t;

  // Cleared tiles of one line that a fast clear writes out as raw tiles
  typedef struct packed {
    logic [SURF_IDX_W-1:0]   surface;
    logic [TTAB_BLOCK_W-1:0] block;
    logic [63:0]             mask;
  } ttab_raw_job_t;

  // A tile record for the control unit, and whether HiZ must poison the tile as well
  typedef struct packed {
    wz_fault_rec_t rec;
    logic          log;
    logic          poison;
  } ttab_fault_t;

endpackage
