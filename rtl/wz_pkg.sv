// =============================================================================
// wz_pkg.sv : Shared parameters, types and register map
// =============================================================================

package wz_pkg;

  // ===========================================================================
  // Build parameters (defaults; the top level overrides per build)
  // ===========================================================================

  localparam int unsigned MSAA_MAX_DEFAULT        = 8;
  localparam int unsigned QUADS_IN_FLIGHT_DEFAULT = 512;
  localparam int unsigned DCACHE_KB_DEFAULT       = 64;
  localparam int unsigned HIZ_ENTRIES_DEFAULT     = 4096;

  // ===========================================================================
  // Fixed geometry
  // ===========================================================================

  localparam int unsigned TILE_DIM         = 8;
  localparam int unsigned TILE_PIXELS      = 64;
  localparam int unsigned TILE_QUADS       = 16;
  localparam int unsigned QUAD_PIXELS      = 4;
  localparam int unsigned MAX_SAMPLES      = 8;
  localparam int unsigned TILE_COV_W       = TILE_PIXELS * MAX_SAMPLES;
  localparam int unsigned QUAD_COV_W       = QUAD_PIXELS * MAX_SAMPLES;
  localparam int unsigned TILE_COORD_W     = 12;
  localparam int unsigned TILE_INDEX_W     = 2 * TILE_COORD_W;
  localparam int unsigned QUAD_IDX_W       = 4;
  localparam int unsigned QUAD_COUNT_W     = 5;
  localparam int unsigned TILE_SAMPLE_CNT_W = 10;
  localparam int unsigned SAMPLES_PER_CLK  = 32;
  localparam int unsigned LANES            = 2;

  // ===========================================================================
  // Depth representation
  // ===========================================================================

  localparam int unsigned PLANE_A_W        = 36;
  localparam int unsigned PLANE_BC_W       = 32;
  localparam int unsigned PLANE_FRAC_W     = 32;
  localparam int unsigned ZFIX_W           = 33;
  localparam int unsigned SAMPLE_POS_W     = 8;
  localparam int unsigned SAMPLE_WORD_W    = 32;
  localparam int unsigned STENCIL_W        = 8;
  localparam int unsigned HIZ_CODE_W       = 16;
  localparam int unsigned FLOAT_W          = 32;

  localparam logic [ZFIX_W-1:0]     ZFIX_ONE       = 33'h1_0000_0000;
  localparam logic [FLOAT_W-1:0]    FLOAT_ONE      = 32'h3F80_0000;
  localparam logic [HIZ_CODE_W-1:0] HIZ_FLOOR_MAX  = 16'hFFFE;
  localparam logic [HIZ_CODE_W-1:0] HIZ_CEIL_MAX   = 16'hFFFF;

  // ===========================================================================
  // Tables and tags
  // ===========================================================================

  localparam int unsigned DRAW_STATES      = 16;
  localparam int unsigned DRAW_IDX_W       = 4;
  localparam int unsigned SURFACES         = 4;
  localparam int unsigned SURF_IDX_W       = 2;
  localparam int unsigned QUERY_SLOTS      = 8;
  localparam int unsigned QUERY_IDX_W      = 3;
  localparam int unsigned TAG_W            = 10;
  localparam int unsigned TAG_EPOCH_W      = 2;
  localparam int unsigned SHADER_TAG_W     = TAG_EPOCH_W + TAG_W;
  localparam int unsigned SLOT_W           = 9;
  localparam int unsigned STORE_IDX_W      = 9;
  localparam int unsigned CACHE_ENTRY_W    = 7;
  localparam int unsigned LINE_IN_TILE_W   = 5;
  localparam int unsigned HIZ_SEQ_W        = 12;
  localparam int unsigned HIZ_REQ_ID_W     = 3;

  // ===========================================================================
  // Memory and buses
  // ===========================================================================

  localparam int unsigned ADDR_W           = 40;
  localparam int unsigned AXI_DATA_W       = 256;
  localparam int unsigned AXI_STRB_W       = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W         = 6;
  localparam int unsigned AXI_LEN_W        = 8;
  localparam int unsigned LINE_BYTES       = 64;
  localparam int unsigned LINE_W           = LINE_BYTES * 8;
  localparam int unsigned BEATS_PER_LINE   = LINE_W / AXI_DATA_W;
  localparam int unsigned UNIT_BYTES       = 512;
  localparam int unsigned UNIT_LINES       = UNIT_BYTES / LINE_BYTES;
  localparam int unsigned DC_BANKS         = 8;
  localparam int unsigned DC_PORT_LOCKS    = 16;
  localparam int unsigned MEM_BEAT_IDX_W   = 6;
  localparam int unsigned APB_ADDR_W       = 12;
  localparam int unsigned APB_DATA_W       = 32;

  // ===========================================================================
  // Derived sizes
  // ===========================================================================

  function automatic int unsigned secded_check_w(input int unsigned data_w);
    int unsigned check_bits;
    check_bits = 1;
    while ((1 << check_bits) < (data_w + check_bits + 1)) begin
      check_bits++;
    end
    return check_bits + 1;
  endfunction

  function automatic int unsigned order_ring_entries(input int unsigned quads_in_flight);
    return 2 * quads_in_flight;
  endfunction

  function automatic int unsigned dc_units(input int unsigned dcache_kb);
    return dcache_kb * 1024 / UNIT_BYTES;
  endfunction

  function automatic int unsigned dc_lines(input int unsigned dcache_kb);
    return dcache_kb * 1024 / LINE_BYTES;
  endfunction

  // Largest raw tile is 8x D32F with its stencil plane: 2.5 KB, 40 lines
  function automatic int unsigned dc_fill_lines(input int unsigned dcache_kb);
    int unsigned scaled;
    scaled = dcache_kb * 2;
    return (scaled < 40) ? 40 : scaled;
  endfunction

  function automatic int unsigned dc_miss_entries(input int unsigned dcache_kb);
    return dc_fill_lines(dcache_kb) / 4;
  endfunction

  function automatic bit build_params_legal(input int unsigned msaa_max, input int unsigned quads_in_flight,
                                            input int unsigned dcache_kb, input int unsigned hiz_entries);
    bit legal;
    legal = 1'b1;
    if (!(msaa_max == 1 || msaa_max == 2 || msaa_max == 4 || msaa_max == 8)) legal = 1'b0;
    if (quads_in_flight < 64 || quads_in_flight > 512) legal = 1'b0;
    if ((quads_in_flight & (quads_in_flight - 1)) != 0) legal = 1'b0;
    if (!(dcache_kb == 16 || dcache_kb == 32 || dcache_kb == 64)) legal = 1'b0;
    if (hiz_entries < 1024 || hiz_entries > 4096) legal = 1'b0;
    if ((hiz_entries & (hiz_entries - 1)) != 0) legal = 1'b0;
    return legal;
  endfunction

  // ===========================================================================
  // Enumerations
  // ===========================================================================

  typedef enum logic [1:0] {
    FMT_D16    = 2'd0,
    FMT_D24S8  = 2'd1,
    FMT_D32FS8 = 2'd2,
    FMT_RSVD   = 2'd3
  } wz_format_e;

  typedef enum logic [2:0] {
    CMP_NEVER    = 3'd0,
    CMP_LESS     = 3'd1,
    CMP_EQUAL    = 3'd2,
    CMP_LEQUAL   = 3'd3,
    CMP_GREATER  = 3'd4,
    CMP_NOTEQUAL = 3'd5,
    CMP_GEQUAL   = 3'd6,
    CMP_ALWAYS   = 3'd7
  } wz_cmp_e;

  typedef enum logic [2:0] {
    SOP_KEEP      = 3'd0,
    SOP_ZERO      = 3'd1,
    SOP_REPLACE   = 3'd2,
    SOP_INCR_SAT  = 3'd3,
    SOP_DECR_SAT  = 3'd4,
    SOP_INVERT    = 3'd5,
    SOP_INCR_WRAP = 3'd6,
    SOP_DECR_WRAP = 3'd7
  } wz_stencil_op_e;

  typedef enum logic [1:0] {
    CONS_OFF           = 2'd0,
    CONS_GREATER_EQUAL = 2'd1,
    CONS_LESS_EQUAL    = 2'd2,
    CONS_RSVD          = 2'd3
  } wz_cons_depth_e;

  typedef enum logic [1:0] {
    MODE_EARLY        = 2'd0,
    MODE_EARLY_REJECT = 2'd1,
    MODE_LATE         = 2'd2,
    MODE_NONE         = 2'd3
  } wz_test_mode_e;

  typedef enum logic [1:0] {
    TSTATE_CLEARED = 2'd0,
    TSTATE_C41     = 2'd1,
    TSTATE_C21     = 2'd2,
    TSTATE_RAW     = 2'd3
  } wz_tile_state_e;

  typedef enum logic [2:0] {
    EVT_NOP          = 3'd0,
    EVT_DRAW_COMMIT  = 3'd1,
    EVT_SURF_COMMIT  = 3'd2,
    EVT_QUERY_BEGIN  = 3'd3,
    EVT_QUERY_END    = 3'd4,
    EVT_FAST_CLEAR   = 3'd5,
    EVT_FENCE        = 3'd6,
    EVT_RSVD         = 3'd7
  } wz_event_e;

  typedef enum logic [3:0] {
    FAULT_NONE          = 4'd0,
    FAULT_ECC_DCACHE    = 4'd1,
    FAULT_ECC_HIZ       = 4'd2,
    FAULT_ECC_TTAB      = 4'd3,
    FAULT_AXI_SLVERR    = 4'd4,
    FAULT_AXI_DECERR    = 4'd5,
    FAULT_CODEC_REJECT  = 4'd6,
    FAULT_PARITY_ORDER  = 4'd7,
    FAULT_PARITY_HAZARD = 4'd8,
    FAULT_WATCHDOG      = 4'd9,
    FAULT_BAD_RETURN    = 4'd10,
    FAULT_ECC_TAG       = 4'd11,
    FAULT_ECC_STORE     = 4'd12,
    FAULT_WB_ERROR      = 4'd13
  } wz_fault_cause_e;

  typedef enum logic [1:0] {
    OBJ_DEPTH   = 2'd0,
    OBJ_STENCIL = 2'd1,
    OBJ_HIZ     = 2'd2,
    OBJ_TSTATE  = 2'd3
  } wz_mem_obj_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } wz_axi_resp_e;

  // ===========================================================================
  // Draw state and surface tables
  // ===========================================================================

  typedef struct packed {
    wz_cmp_e                func;
    wz_stencil_op_e         fail_op;
    wz_stencil_op_e         depth_fail_op;
    wz_stencil_op_e         pass_op;
    logic [STENCIL_W-1:0]   ref_value;
    logic [STENCIL_W-1:0]   read_mask;
    logic [STENCIL_W-1:0]   write_mask;
  } wz_stencil_face_t;

  typedef struct packed {
    logic [SURF_IDX_W-1:0]  surface;
    logic                   depth_test_en;
    logic                   depth_write_en;
    wz_cmp_e                depth_func;
    logic                   reverse_z;
    logic                   stencil_en;
    logic                   bounds_en;
    wz_cons_depth_e         cons_depth;
    logic                   shader_writes_depth;
    logic                   shader_discards;
    logic                   shader_writes_storage;
    logic                   early_override;
    wz_stencil_face_t       front;
    wz_stencil_face_t       back;
    logic [SAMPLE_WORD_W-1:0] bounds_min;
    logic [SAMPLE_WORD_W-1:0] bounds_max;
    logic [FLOAT_W-1:0]     viewport_min;
    logic [FLOAT_W-1:0]     viewport_max;
  } wz_draw_state_t;

  typedef struct packed {
    logic [ADDR_W-1:0]      depth_base;
    logic [ADDR_W-1:0]      stencil_base;
    logic [ADDR_W-1:0]      hiz_base;
    logic [ADDR_W-1:0]      tstate_base;
    wz_format_e             format;
    logic [1:0]             samples_log2;
    logic [3:0]             tiles_x_log2;
    logic [3:0]             tiles_y_log2;
    logic                   compress_en;
    logic [SAMPLE_WORD_W-1:0] clear_depth;
    logic [STENCIL_W-1:0]   clear_stencil;
    logic [TILE_COORD_W-1:0] clear_x0;
    logic [TILE_COORD_W-1:0] clear_y0;
    logic [TILE_COORD_W-1:0] clear_x1;
    logic [TILE_COORD_W-1:0] clear_y1;
  } wz_surface_t;

  // ===========================================================================
  // Rasterizer packets
  // ===========================================================================

  typedef struct packed {
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [DRAW_IDX_W-1:0]         draw_idx;
    logic                          back_facing;
    logic [TILE_COV_W-1:0]         coverage;
    logic signed [PLANE_A_W-1:0]   plane_a;
    logic signed [PLANE_BC_W-1:0]  plane_b;
    logic signed [PLANE_BC_W-1:0]  plane_c;
    logic [ZFIX_W-1:0]             z_vertex_min;
    logic [ZFIX_W-1:0]             z_vertex_max;
  } wz_tile_pkt_t;

  typedef struct packed {
    wz_event_e                     code;
    logic                          flag;
    logic [31:0]                   arg;
  } wz_event_pkt_t;

  typedef struct packed {
    logic                          is_event;
    wz_tile_pkt_t                  tile;
    wz_event_pkt_t                 event_pkt;
  } wz_raster_pkt_t;

  // Packet store entry: what the data stage needs back at the split
  typedef struct packed {
    logic [TILE_COV_W-1:0]         coverage;
    logic signed [PLANE_A_W-1:0]   plane_a;
    logic signed [PLANE_BC_W-1:0]  plane_b;
    logic signed [PLANE_BC_W-1:0]  plane_c;
  } wz_store_entry_t;

  // ===========================================================================
  // Descriptors between the tile front, HiZ and the depth cache
  // ===========================================================================

  typedef struct packed {
    logic                          is_marker;
    wz_event_e                     marker_code;
    logic                          marker_flag;
    logic [31:0]                   marker_arg;
    logic [STORE_IDX_W-1:0]        store_idx;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [SURF_IDX_W-1:0]         surface;
    logic [DRAW_IDX_W-1:0]         draw_idx;
    wz_format_e                    format;
    logic [1:0]                    samples_log2;
    logic [HIZ_CODE_W-1:0]         range_lo;
    logic [HIZ_CODE_W-1:0]         range_hi;
    logic [TILE_QUADS-1:0]         quad_mask;
    logic [QUAD_COUNT_W-1:0]       quad_count;
    logic [TILE_SAMPLE_CNT_W-1:0]  sample_count;
    wz_test_mode_e                 test_mode;
    logic                          back_facing;
    logic                          full_cover;
    logic                          writes_depth;
    logic                          writes_stencil;
    logic                          stencil_test;
    logic                          needs_tile;
    logic                          hiz_accept;
    // Culled against the tile's provisional range: the depth cache confirms or refuses the cull
    logic                          cull_pending;
    logic                          poisoned;
    logic [HIZ_SEQ_W-1:0]          hiz_seq;
    // Direct update confirmed by the depth cache
    logic                          direct_update;
    logic [HIZ_CODE_W-1:0]         direct_lo;
    logic [HIZ_CODE_W-1:0]         direct_hi;
    // Fence behind every descriptor tested before a depth-cache poison request
    logic                          poison_ack;
  } wz_desc_t;

  // Range of a tile descriptor, which reaches the HiZ test after the descriptor itself
  typedef struct packed {
    logic [HIZ_CODE_W-1:0]         range_lo;
    logic [HIZ_CODE_W-1:0]         range_hi;
    logic [TILE_SAMPLE_CNT_W-1:0]  sample_count;
  } wz_desc_range_t;

  // Queue head offered by the depth cache to the data stage. A miss-queue packet is counted
  // at its tag entry (entry_counted) until the data stage has granted its last quad.
  typedef struct packed {
    wz_desc_t                      desc;
    logic [TAG_W-1:0]              first_tag;
    logic [CACHE_ENTRY_W-1:0]      cache_entry;
    logic                          entry_counted;
    logic                          tile_poisoned;
  } wz_grant_t;

  // ===========================================================================
  // Quads in the data stage, early test and late test
  // ===========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]              tag;
    logic [CACHE_ENTRY_W-1:0]      cache_entry;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [QUAD_IDX_W-1:0]         quad_idx;
    logic [SURF_IDX_W-1:0]         surface;
    logic [DRAW_IDX_W-1:0]         draw_idx;
    wz_format_e                    format;
    logic [1:0]                    samples_log2;
    wz_test_mode_e                 test_mode;
    logic                          back_facing;
    logic                          needs_tile;
    logic                          hiz_accept;
    logic                          poisoned;
    logic [SLOT_W-1:0]             slot;
    logic [QUAD_COV_W-1:0]         coverage;
    logic signed [PLANE_A_W-1:0]   plane_a;
    logic signed [PLANE_BC_W-1:0]  plane_b;
    logic signed [PLANE_BC_W-1:0]  plane_c;
  } wz_quad_t;

  // Hazard check and slot request from the data stage to the ordering tracker
  typedef struct packed {
    logic [TAG_W-1:0]              tag;
    logic [SURF_IDX_W-1:0]         surface;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [QUAD_IDX_W-1:0]         quad_idx;
    wz_test_mode_e                 test_mode;
    logic                          needs_tile;
    logic                          late_update;
  } wz_hazard_req_t;

  // Early test result to the ordering tracker
  typedef struct packed {
    logic [TAG_W-1:0]              tag;
    logic [SLOT_W-1:0]             slot;
    logic                          killed;
    logic                          needs_late;
    logic [CACHE_ENTRY_W-1:0]      cache_entry;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [QUAD_IDX_W-1:0]         quad_idx;
    logic [SURF_IDX_W-1:0]         surface;
    logic [DRAW_IDX_W-1:0]         draw_idx;
    wz_test_mode_e                 test_mode;
    logic                          back_facing;
    logic                          poisoned;
    // Quad holds a pin on its tag entry until the late test
    logic                          pinned;
    logic [QUAD_COV_W-1:0]         coverage;
    logic signed [PLANE_A_W-1:0]   plane_a;
    logic signed [PLANE_BC_W-1:0]  plane_b;
    logic signed [PLANE_BC_W-1:0]  plane_c;
  } wz_early_result_t;

  // Copy of a late slot's tile identity, kept under its own parity
  typedef struct packed {
    logic                          needs_late;
    logic                          pinned;
    logic [CACHE_ENTRY_W-1:0]      cache_entry;
    logic [SURF_IDX_W-1:0]         surface;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [DRAW_IDX_W-1:0]         draw_idx;
    logic [QUAD_IDX_W-1:0]         quad_idx;
  } wz_slot_ident_t;

  // Late test request from the ordering tracker at retirement
  typedef struct packed {
    wz_early_result_t              quad;
    logic                          aborted;
    logic [QUAD_PIXELS-1:0]        discard;
    logic [QUAD_PIXELS*FLOAT_W-1:0] shader_depth;
  } wz_late_req_t;

  // Late test outcome back to the ordering tracker
  typedef struct packed {
    logic [TAG_W-1:0]              tag;
    logic [QUAD_COV_W-1:0]         coverage;
    logic                          poisoned;
  } wz_late_result_t;

  // ===========================================================================
  // Shader and color back end ports
  // ===========================================================================

  // Shader tags hold the reset epoch above the ring tag
  typedef struct packed {
    logic [SHADER_TAG_W-1:0]       tag;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [QUAD_IDX_W-1:0]         quad_idx;
    logic [DRAW_IDX_W-1:0]         draw_idx;
    logic [QUAD_COV_W-1:0]         coverage;
  } wz_shader_issue_t;

  typedef struct packed {
    logic [SHADER_TAG_W-1:0]       tag;
    logic [QUAD_PIXELS*FLOAT_W-1:0] depth;
    logic [QUAD_PIXELS-1:0]        discard;
  } wz_shader_return_t;

  typedef struct packed {
    logic [TAG_W-1:0]              tag;
    logic [QUAD_COV_W-1:0]         coverage;
    logic                          poisoned;
    logic                          aborted;
  } wz_cbe_quad_t;

  // ===========================================================================
  // Depth cache line access
  // ===========================================================================

  typedef struct packed {
    logic [CACHE_ENTRY_W-1:0]      cache_entry;
    logic                          stencil_plane;
    logic [LINE_IN_TILE_W-1:0]     line;
  } wz_line_addr_t;

  // A locked read with pair set also takes the lock of pair_addr, so a quad's two
  // lines are locked together. The partner line is then read with lock set on either
  // port of the same pipeline.
  typedef struct packed {
    wz_line_addr_t                 addr;
    logic                          lock;
    logic                          pair;
    wz_line_addr_t                 pair_addr;
  } wz_line_rd_req_t;

  typedef struct packed {
    wz_line_addr_t                 addr;
    logic [LINE_W-1:0]             data;
    logic                          unlock;
    logic                          modified;
  } wz_line_wr_req_t;

  typedef struct packed {
    logic [LINE_W-1:0]             data;
    logic                          poisoned;
  } wz_line_rd_rsp_t;

  // ===========================================================================
  // Memory requests between the caches and the memory interface
  // ===========================================================================

  typedef struct packed {
    logic [AXI_ID_W-1:0]           id;
    wz_mem_obj_e                   obj;
    logic [SURF_IDX_W-1:0]         surface;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [MEM_BEAT_IDX_W-1:0]     first_beat;
    logic [MEM_BEAT_IDX_W:0]       beats;
  } wz_mem_req_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]           id;
    logic [MEM_BEAT_IDX_W-1:0]     beat;
    logic [AXI_DATA_W-1:0]         data;
    logic                          error;
  } wz_mem_rdata_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]         data;
    logic [AXI_STRB_W-1:0]         strb;
    logic                          last;
  } wz_mem_wdata_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]           id;
    logic                          error;
  } wz_mem_wresp_t;

  // ===========================================================================
  // Tile table requests
  // ===========================================================================

  typedef struct packed {
    logic [CACHE_ENTRY_W-1:0]      cache_entry;
    logic [SURF_IDX_W-1:0]         surface;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
  } wz_ttab_lookup_t;

  typedef struct packed {
    logic [CACHE_ENTRY_W-1:0]      cache_entry;
    wz_tile_state_e                state;
    logic                          poisoned;
  } wz_ttab_state_t;

  typedef struct packed {
    logic [SURF_IDX_W-1:0]         surface;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    wz_tile_state_e                state;
  } wz_ttab_update_t;

  // ===========================================================================
  // Codec
  // ===========================================================================

  localparam int unsigned CODEC_BEATS_W = MEM_BEAT_IDX_W + 1;

  // Raw tile into the encoder: depth plane, then the stencil plane of D32F S8
  typedef struct packed {
    wz_format_e                    format;
    logic [1:0]                    samples_log2;
    logic                          compress_en;
  } wz_codec_enc_tile_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]         data;
    logic                          last;
  } wz_codec_beat_t;

  // Raw lines into the encoder, two per transfer; a lone line travels in line 0
  localparam int unsigned CODEC_LINES = 2;

  typedef struct packed {
    logic [CODEC_LINES-1:0][LINE_W-1:0] data;
    logic                          pair;
    logic                          last;
  } wz_codec_lines_t;

  // Encoder result, stable with every beat of the tile
  typedef struct packed {
    wz_tile_state_e                state;
    logic [CODEC_BEATS_W-1:0]      beats;
    logic [HIZ_CODE_W-1:0]         range_lo;
    logic [HIZ_CODE_W-1:0]         range_hi;
  } wz_codec_enc_info_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]         data;
    logic                          stencil_plane;
    logic                          last;
    logic                          error;
  } wz_codec_enc_beat_t;

  // Block into the decoder, tagged with the tile state that sized the fill
  typedef struct packed {
    wz_format_e                    format;
    logic [1:0]                    samples_log2;
    wz_tile_state_e                state;
  } wz_codec_dec_tile_t;

  // Raw tile out of the decoder, two lines per transfer except the one-line stencil plane
  // of a 1x tile; reject and error are valid with last
  typedef struct packed {
    logic [CODEC_LINES-1:0][LINE_W-1:0] data;
    logic                          pair;
    logic                          stencil_plane;
    logic                          last;
    logic                          reject;
    logic                          error;
  } wz_codec_dec_lines_t;

  // ===========================================================================
  // HiZ updates, poisoning and fast clear between units
  // ===========================================================================

  typedef struct packed {
    logic [SURF_IDX_W-1:0]         surface;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
  } wz_tile_ref_t;

  // Range report from the depth cache: exact on write-back, running otherwise
  typedef struct packed {
    wz_tile_ref_t                  tile;
    logic [HIZ_CODE_W-1:0]         range_lo;
    logic [HIZ_CODE_W-1:0]         range_hi;
    logic [HIZ_SEQ_W-1:0]          seq;
    logic                          exact;
  } wz_hiz_report_t;

  typedef struct packed {
    wz_tile_ref_t                  tile;
    logic [DRAW_IDX_W-1:0]         draw_idx;
  } wz_hiz_poison_t;

  // Tile state query from the HiZ fill path (id returned with the state)
  typedef struct packed {
    logic [HIZ_REQ_ID_W-1:0]       id;
    wz_tile_ref_t                  tile;
  } wz_hiz_ttab_lookup_t;

  // Poisoned: the tile table holds the tile poisoned or could not read its line
  typedef struct packed {
    logic [HIZ_REQ_ID_W-1:0]       id;
    wz_tile_state_e                state;
    logic                          poisoned;
  } wz_hiz_ttab_state_t;

  // Fast-clear command, sent by the tile front to each unit in turn
  typedef struct packed {
    logic [SURF_IDX_W-1:0]         surface;
    logic [TILE_COORD_W-1:0]       x0;
    logic [TILE_COORD_W-1:0]       y0;
    logic [TILE_COORD_W-1:0]       x1;
    logic [TILE_COORD_W-1:0]       y1;
    logic [SAMPLE_WORD_W-1:0]      clear_depth;
    logic [STENCIL_W-1:0]          clear_stencil;
  } wz_clear_cmd_t;

  // ===========================================================================
  // Fault records
  // ===========================================================================

  typedef struct packed {
    wz_fault_cause_e               cause;
    logic [ADDR_W-1:0]             addr;
    logic [SURF_IDX_W-1:0]         surface;
    logic [TILE_COORD_W-1:0]       tile_x;
    logic [TILE_COORD_W-1:0]       tile_y;
    logic [DRAW_IDX_W-1:0]         draw_idx;
  } wz_fault_rec_t;

  // ===========================================================================
  // AXI4 channels
  // ===========================================================================

  typedef struct packed {
    logic [AXI_ID_W-1:0]           id;
    logic [ADDR_W-1:0]             addr;
    logic [AXI_LEN_W-1:0]          len;
    logic [2:0]                    size;
    logic [1:0]                    burst;
    logic                          lock;
    logic [3:0]                    cache;
    logic [2:0]                    prot;
    logic [3:0]                    qos;
  } wz_axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]         data;
    logic [AXI_STRB_W-1:0]         strb;
    logic                          last;
  } wz_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]           id;
    wz_axi_resp_e                  resp;
  } wz_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]           id;
    logic [AXI_DATA_W-1:0]         data;
    wz_axi_resp_e                  resp;
    logic                          last;
  } wz_axi_r_t;

  // ===========================================================================
  // Register map (byte addresses)
  // ===========================================================================

  localparam logic [APB_ADDR_W-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD         = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL          = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS        = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS    = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE    = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_FENCE         = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_WATCHDOG      = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_COUNT   = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_INFO    = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_TILE    = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_LO = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_ADDR_HI = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_POP     = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT_OVERFLOW = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_QUERY_STATUS  = 12'h03C;

  // Counters, read-only, cleared by a write of any value
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE      = 12'h040;
  localparam int unsigned CNT_CULLED_TILES    = 0;
  localparam int unsigned CNT_CULLED_SAMPLES  = 1;
  localparam int unsigned CNT_ACCEPTED_TILES  = 2;
  localparam int unsigned CNT_QUADS_ISSUED    = 3;
  localparam int unsigned CNT_SAMPLES_PASSED  = 4;
  localparam int unsigned CNT_EARLY_KILLED    = 5;
  localparam int unsigned CNT_DEPTH_CLAMPED   = 6;
  localparam int unsigned CNT_DEPTH_NAN       = 7;
  localparam int unsigned CNT_ECC_CORRECTED   = 8;
  localparam int unsigned CNT_BUSY_CYCLES     = 9;
  localparam int unsigned CNT_TILES_FILLED    = 10;
  localparam int unsigned CNT_TILES_WRITTEN   = 11;
  localparam int unsigned CNT_BYTES_READ      = 12;
  localparam int unsigned CNT_BYTES_WRITTEN   = 13;
  localparam int unsigned CNT_DIRTY_PARITY    = 14;
  localparam int unsigned COUNTERS            = 16;

  // Increment per counter per cycle, wide enough for two culled tiles of 512 samples
  localparam int unsigned COUNT_INC_W         = 11;

  // Corrections one unit reports in one cycle, wide enough for every voted table entry at once
  localparam int unsigned CORRECTED_W         = 5;

  // Query results, one word per slot
  localparam logic [APB_ADDR_W-1:0] REG_QUERY_BASE    = 12'h080;

  // Staging copies: 16 words per draw state, 16 words per surface
  localparam logic [APB_ADDR_W-1:0] REG_DRAW_BASE     = 12'h400;
  localparam logic [APB_ADDR_W-1:0] REG_SURF_BASE     = 12'h800;
  localparam int unsigned ENTRY_STRIDE_BYTES  = 64;
  localparam int unsigned DRAW_WORDS          = 9;
  localparam int unsigned SURF_WORDS          = 13;

  localparam logic [31:0] BLOCK_ID            = 32'h575A_0100;

  // ===========================================================================
  // Small helpers
  // ===========================================================================

  // A packet that reads or writes its depth tile. A poisoned packet makes no tile access.
  /* verilator lint_off UNUSEDSIGNAL */  // four flags of the descriptor are read
  function automatic logic desc_uses_tile(input wz_desc_t desc);
    return (desc.needs_tile || desc.writes_depth || desc.writes_stencil) && !desc.poisoned;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Morton pixel index of a pixel inside its tile
  function automatic logic [5:0] pixel_morton(input logic [2:0] px, input logic [2:0] py);
    return {py[2], px[2], py[1], px[1], py[0], px[0]};
  endfunction

  function automatic logic [1:0] bytes_per_sample_log2(input wz_format_e format);
    return (format == FMT_D16) ? 2'd1 : 2'd2;
  endfunction

  // Standard sample positions in 1/16 pixel
  function automatic logic [3:0] sample_pos_x(input logic [1:0] samples_log2, input logic [2:0] s);
    case (samples_log2)
      2'd0: return 4'd8;
      2'd1: return s[0] ? 4'd4 : 4'd12;
      2'd2: begin
        case (s[1:0])
          2'd0: return 4'd6;
          2'd1: return 4'd14;
          2'd2: return 4'd2;
          default: return 4'd10;
        endcase
      end
      default: begin
        case (s)
          3'd0: return 4'd9;
          3'd1: return 4'd7;
          3'd2: return 4'd13;
          3'd3: return 4'd5;
          3'd4: return 4'd3;
          3'd5: return 4'd1;
          3'd6: return 4'd11;
          default: return 4'd15;
        endcase
      end
    endcase
  endfunction

  function automatic logic [3:0] sample_pos_y(input logic [1:0] samples_log2, input logic [2:0] s);
    case (samples_log2)
      2'd0: return 4'd8;
      2'd1: return s[0] ? 4'd4 : 4'd12;
      2'd2: begin
        case (s[1:0])
          2'd0: return 4'd2;
          2'd1: return 4'd6;
          2'd2: return 4'd10;
          default: return 4'd14;
        endcase
      end
      default: begin
        case (s)
          3'd0: return 4'd5;
          3'd1: return 4'd11;
          3'd2: return 4'd9;
          3'd3: return 4'd3;
          3'd4: return 4'd13;
          3'd5: return 4'd7;
          3'd6: return 4'd15;
          default: return 4'd1;
        endcase
      end
    endcase
  endfunction

  // HiZ code rounded outward: the floor code for a lower bound, the ceiling code for an upper one
  function automatic logic [HIZ_CODE_W-1:0] hiz_code_round(input logic [HIZ_CODE_W-1:0] code,
                                                           input logic low_bits_set, input logic upper);
    if (!upper) begin
      return (code > HIZ_FLOOR_MAX) ? HIZ_FLOOR_MAX : code;
    end
    return (low_bits_set && code != HIZ_CEIL_MAX) ? code + 1'b1 : code;
  endfunction

  // A key orders depth of every format, with the HiZ code in its upper bits
  localparam int unsigned DEPTH_KEY_W = 32;

  // Key of a sample word as a line holds it; a D16 word holds two samples
  function automatic logic [DEPTH_KEY_W-1:0] depth_key(input wz_format_e format, input logic [SAMPLE_WORD_W-1:0] word,
                                                       input logic high_half);
    case (format)
      FMT_D16:   return high_half ? {word[31:16], 16'h0} : {word[15:0], 16'h0};
      FMT_D24S8: return {word[31:8], 8'h0};
      default:   return {word[29:0], 2'b00};
    endcase
  endfunction

  // Key of a depth value held in its low bits (clear value, bounds, encoder range)
  /* verilator lint_off UNUSEDSIGNAL */  // each format reads its own bits of the value
  function automatic logic [DEPTH_KEY_W-1:0] depth_value_key(input wz_format_e format,
                                                             input logic [SAMPLE_WORD_W-1:0] value);
    case (format)
      FMT_D16:   return {value[15:0], 16'h0};
      FMT_D24S8: return {value[23:0], 8'h0};
      default:   return {value[29:0], 2'b00};
    endcase
  endfunction

  function automatic logic [HIZ_CODE_W-1:0] hiz_key_code(input logic [DEPTH_KEY_W-1:0] key);
    return key[DEPTH_KEY_W-1-:HIZ_CODE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [HIZ_CODE_W-1:0] hiz_floor_code(input logic [DEPTH_KEY_W-1:0] key);
    return hiz_code_round(hiz_key_code(key), 1'b0, 1'b0);
  endfunction

  function automatic logic [HIZ_CODE_W-1:0] hiz_ceil_code(input logic [DEPTH_KEY_W-1:0] key);
    return hiz_code_round(hiz_key_code(key), key[DEPTH_KEY_W-HIZ_CODE_W-1:0] != '0, 1'b1);
  endfunction

  // Interleaved tile index, with the longer dimension's extra high bits above the interleave
  function automatic logic [2*TILE_COORD_W-1:0] tile_index(
      input logic [TILE_COORD_W-1:0] x, input logic [TILE_COORD_W-1:0] y, input logic [3:0] log2_x,
      input logic [3:0] log2_y);
    logic [3:0] lx;
    logic [3:0] ly;
    logic [3:0] common;
    logic [TILE_COORD_W-1:0] longer;
    logic [2*TILE_COORD_W-1:0] interleaved;
    logic [2*TILE_COORD_W-1:0] low_mask;
    lx = (log2_x > 4'(TILE_COORD_W)) ? 4'(TILE_COORD_W) : log2_x;
    ly = (log2_y > 4'(TILE_COORD_W)) ? 4'(TILE_COORD_W) : log2_y;
    common = (lx < ly) ? lx : ly;
    longer = (lx > ly) ? x : y;
    for (int i = 0; i < TILE_COORD_W; i++) begin
      interleaved[2*i]   = x[i];
      interleaved[2*i+1] = y[i];
    end
    low_mask = ~({(2 * TILE_COORD_W) {1'b1}} << {common, 1'b0});
    return (interleaved & low_mask) | (((2 * TILE_COORD_W)'(longer) >> common) << {common, 1'b0});
  endfunction

  // Tile of an interleaved index, the inverse of tile_index
  function automatic wz_tile_ref_t tile_of_index(
      input logic [SURF_IDX_W-1:0] surface, input logic [TILE_INDEX_W-1:0] index,
      input logic [3:0] log2_x, input logic [3:0] log2_y);
    logic [3:0] lx;
    logic [3:0] ly;
    logic [3:0] common;
    logic [TILE_COORD_W-1:0] even;
    logic [TILE_COORD_W-1:0] odd;
    logic [TILE_COORD_W-1:0] low_mask;
    logic [TILE_COORD_W-1:0] high;
    wz_tile_ref_t tile;
    lx = (log2_x > 4'(TILE_COORD_W)) ? 4'(TILE_COORD_W) : log2_x;
    ly = (log2_y > 4'(TILE_COORD_W)) ? 4'(TILE_COORD_W) : log2_y;
    common = (lx < ly) ? lx : ly;
    for (int i = 0; i < TILE_COORD_W; i++) begin
      even[i] = index[2*i];
      odd[i]  = index[2*i+1];
    end
    low_mask = ~({TILE_COORD_W{1'b1}} << common);
    high = TILE_COORD_W'(index >> {common, 1'b0}) << common;
    tile.surface = surface;
    tile.tile_x = even & low_mask;
    tile.tile_y = odd & low_mask;
    if (lx > ly) begin
      tile.tile_x = tile.tile_x | high;
    end else begin
      tile.tile_y = tile.tile_y | high;
    end
    return tile;
  endfunction

endpackage
