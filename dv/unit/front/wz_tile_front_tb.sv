// =============================================================================
// wz_tile_front_tb.sv : Tile front unit testbench with reference model
// =============================================================================

module wz_tile_front_tb;
  import wz_pkg::*;

  localparam int unsigned Qif = 64;
  localparam int unsigned MsaaMax = 8;
  localparam int unsigned StoreRdLat = 2;
  localparam int unsigned WatchdogCycles = 400000;
  localparam longint ZOne = 64'h1_0000_0000;
  localparam int unsigned StoreWords = ($bits(wz_store_entry_t) + 63) / 64;
  localparam int unsigned StoreRamW = $bits(wz_store_entry_t) + StoreWords * 8;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Falling edge at time 1 so the asynchronous reset is seen before the first clock
  initial #1 rst_n = 1'b0;

  logic                                              rast_pkt_valid;
  logic                                              rast_pkt_ready;
  wz_raster_pkt_t                                    rast_pkt;
  wz_draw_state_t  [DRAW_STATES-1:0]                 draw_staging;
  wz_surface_t     [   SURFACES-1:0]                 surf_staging;
  logic                                              hold;
  wz_draw_state_t  [DRAW_STATES-1:0]                 active_draw;
  wz_surface_t     [   SURFACES-1:0]                 active_surf;
  logic                                              desc_valid;
  logic                                              desc_ready;
  logic                                              range_valid;
  wz_desc_range_t                                    range_value;
  logic                                              range_pop;
  wz_desc_t                                          desc;
  logic                                              rd_valid;
  logic            [STORE_IDX_W-1:0]                 rd_idx;
  wz_store_entry_t                                   rd_data;
  logic            [      LANES-1:0]                 early_release_valid;
  logic            [      LANES-1:0][DRAW_IDX_W-1:0] early_release_draw;
  logic            [      LANES-1:0]                 order_release_valid;
  logic            [      LANES-1:0][DRAW_IDX_W-1:0] order_release_draw;
  logic                                              cache_inval_valid;
  logic            [ SURF_IDX_W-1:0]                 cache_inval_idx;
  logic                                              cache_inval_done;
  logic                                              ttab_inval_valid;
  logic            [ SURF_IDX_W-1:0]                 ttab_inval_idx;
  logic                                              ttab_inval_done;
  logic                                              hiz_inval_valid;
  logic            [ SURF_IDX_W-1:0]                 hiz_inval_idx;
  logic                                              hiz_inval_done;
  logic                                              cull_valid;
  logic            [STORE_IDX_W-1:0]                 cull_idx;
  logic            [ DRAW_IDX_W-1:0]                 cull_draw;
  logic                                              front_idle;
  logic                                              rd_poisoned;
  logic                                              fwd_valid;
  wz_store_entry_t                                   fwd_data;
  logic                                              fault_valid;
  logic                                              fault_ready;
  wz_fault_rec_t                                     fault;
  logic            [CORRECTED_W-1:0]                 corrected;
  logic            [                2:0]             clear_valid;
  logic            [                2:0]             clear_ready;
  wz_clear_cmd_t   [                2:0]             clear_cmd;
  logic            [                2:0]             clear_done;

  wz_tile_front #(
      .MSAA_MAX       (MsaaMax),
      .QUADS_IN_FLIGHT(Qif)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .reset_done                  (rst_n),
      .rast_pkt_valid              (rast_pkt_valid),
      .rast_pkt_ready              (rast_pkt_ready),
      .rast_pkt                    (rast_pkt),
      .ctrl_front_draw_staging     (draw_staging),
      .ctrl_front_surf_staging     (surf_staging),
      .ctrl_front_hold             (hold),
      .front_all_draw_state        (active_draw),
      .front_all_surface           (active_surf),
      .front_hiz_desc_valid        (desc_valid),
      .hiz_front_desc_ready        (desc_ready),
      .front_hiz_desc              (desc),
      .front_hiz_range_valid       (range_valid),
      .front_hiz_range             (range_value),
      .hiz_front_range_pop         (range_pop),
      .hiz_front_cull_valid        (cull_valid),
      .hiz_front_cull_store_idx    (cull_idx),
      .hiz_front_cull_draw         (cull_draw),
      .split_front_store_rd_valid  (rd_valid),
      .split_front_store_rd_idx    (rd_idx),
      .front_split_store_rd_data   (rd_data),
      .front_split_store_rd_poisoned(rd_poisoned),
      .front_split_store_fwd_valid (fwd_valid),
      .front_split_store_fwd_data  (fwd_data),
      .early_front_release_valid   (early_release_valid),
      .early_front_release_draw    (early_release_draw),
      .order_front_release_valid   (order_release_valid),
      .order_front_release_draw    (order_release_draw),
      .front_cache_surf_inval_valid(cache_inval_valid),
      .front_cache_surf_inval_idx  (cache_inval_idx),
      .cache_front_surf_inval_done (cache_inval_done),
      .front_ttab_surf_inval_valid (ttab_inval_valid),
      .front_ttab_surf_inval_idx   (ttab_inval_idx),
      .ttab_front_surf_inval_done  (ttab_inval_done),
      .front_hiz_surf_inval_valid  (hiz_inval_valid),
      .front_hiz_surf_inval_idx    (hiz_inval_idx),
      .hiz_front_surf_inval_done   (hiz_inval_done),
      .front_cache_clear_valid     (clear_valid[0]),
      .cache_front_clear_ready     (clear_ready[0]),
      .front_cache_clear           (clear_cmd[0]),
      .cache_front_clear_done      (clear_done[0]),
      .front_hiz_clear_valid       (clear_valid[1]),
      .hiz_front_clear_ready       (clear_ready[1]),
      .front_hiz_clear             (clear_cmd[1]),
      .hiz_front_clear_done        (clear_done[1]),
      .front_ttab_clear_valid      (clear_valid[2]),
      .ttab_front_clear_ready      (clear_ready[2]),
      .front_ttab_clear            (clear_cmd[2]),
      .ttab_front_clear_done       (clear_done[2]),
      .front_ctrl_fault_valid      (fault_valid),
      .ctrl_front_fault_ready      (fault_ready),
      .front_ctrl_fault            (fault),
      .front_ctrl_ecc_corrected    (corrected),
      .front_ctrl_idle             (front_idle)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned checks = 0;
  int unsigned errors = 0;
  longint unsigned cyc = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) begin
        $display("error: cycle %0d: %s", cyc, what);
      end
    end
  endfunction

  // ===========================================================================
  // Reference model: formats and codes
  // ===========================================================================

  function automatic longint unsigned to_word(input longint unsigned v, input wz_format_e format);
    longint unsigned d;
    logic [63:0] bits;
    longint unsigned mant;
    longint unsigned keep;
    longint unsigned rest;
    longint unsigned exp32;
    case (format)
      FMT_D16: return (v * 65535 + 64'h8000_0000) >> 32;
      FMT_D24S8: begin
        d = (v * 64'hFF_FFFF + 64'h8000_0000) >> 32;
        return d << 8;
      end
      default: begin
        if (v == 0) return 0;
        // v / 2^32 is exact in double precision; round its mantissa to 23 bits, ties to even
        bits  = $realtobits(real'(v) / 4294967296.0);
        exp32 = longint'(bits[62:52]) - 1023 + 127;
        mant  = bits[51:0];
        keep  = mant >> 29;
        rest  = mant & ((64'd1 << 29) - 1);
        if (rest > (64'd1 << 28) || (rest == (64'd1 << 28) && keep[0])) begin
          return ((exp32 << 23) | keep) + 1;
        end
        return (exp32 << 23) | keep;
      end
    endcase
  endfunction

  function automatic void code_of(input longint unsigned word, input wz_format_e format,
                                  output longint unsigned code, output bit inexact);
    case (format)
      FMT_D16: begin
        code = word & 16'hFFFF;
        inexact = 0;
      end
      FMT_D24S8: begin
        code = (word >> 16) & 16'hFFFF;
        inexact = ((word >> 8) & 8'hFF) != 0;
      end
      default: begin
        code = (word >> 14) & 16'hFFFF;
        inexact = (word & 14'h3FFF) != 0;
      end
    endcase
  endfunction

  function automatic longint clamp01(input longint z);
    if (z < 0) return 0;
    if (z > ZOne) return ZOne;
    return z;
  endfunction

  function automatic void expected_range(input wz_tile_pkt_t tile, input wz_format_e format,
                                         output logic [15:0] lo_code, output logic [15:0] hi_code);
    longint a;
    longint b;
    longint c;
    longint corner[4];
    longint plane_min;
    longint plane_max;
    longint lo;
    longint hi;
    longint unsigned code;
    bit inexact;
    a = longint'(tile.plane_a);
    b = longint'(tile.plane_b);
    c = longint'(tile.plane_c);
    corner[0] = a;
    corner[1] = a + b * 128;
    corner[2] = a + c * 128;
    corner[3] = a + b * 128 + c * 128;
    plane_min = corner[0];
    plane_max = corner[0];
    for (int i = 1; i < 4; i++) begin
      if (corner[i] < plane_min) plane_min = corner[i];
      if (corner[i] > plane_max) plane_max = corner[i];
    end
    lo = clamp01(plane_min);
    hi = clamp01(plane_max);
    if (longint'(tile.z_vertex_min) > lo) lo = longint'(tile.z_vertex_min);
    if (longint'(tile.z_vertex_max) < hi) hi = longint'(tile.z_vertex_max);
    code_of(to_word(longint'(lo), format), format, code, inexact);
    lo_code = (code > 16'hFFFE) ? 16'hFFFE : 16'(code);
    code_of(to_word(longint'(hi), format), format, code, inexact);
    if (inexact && code < 16'hFFFF) code++;
    hi_code = 16'(code);
  endfunction

  // ===========================================================================
  // Reference model: draw state decisions
  // ===========================================================================

  function automatic wz_test_mode_e expected_mode(input wz_draw_state_t ds);
    int func;
    bit keeps;
    // A disabled depth test resolves as ALWAYS
    func = ds.depth_test_en ? int'(ds.depth_func) : 7;
    if (ds.reverse_z) begin
      case (func)
        1: func = 4;
        3: func = 6;
        4: func = 1;
        6: func = 3;
        default: ;
      endcase
    end
    keeps = ((func == 1 || func == 3) && ds.cons_depth == CONS_GREATER_EQUAL) ||
            ((func == 4 || func == 6) && ds.cons_depth == CONS_LESS_EQUAL);
    if (ds.shader_writes_storage && !ds.early_override) return MODE_LATE;
    if (ds.shader_writes_depth && !keeps) return MODE_LATE;
    if (ds.shader_writes_depth) return MODE_EARLY_REJECT;
    if (ds.shader_discards) return MODE_EARLY_REJECT;
    return MODE_EARLY;
  endfunction

  function automatic wz_desc_t expected_tile_desc(input wz_tile_pkt_t tile, input wz_draw_state_t ds,
                                                  input wz_surface_t surf);
    wz_desc_t d;
    wz_stencil_face_t face;
    int samples;
    bit full;
    d              = '0;
    d.tile_x       = tile.tile_x;
    d.tile_y       = tile.tile_y;
    d.surface      = ds.surface;
    d.draw_idx     = tile.draw_idx;
    d.format       = surf.format;
    d.samples_log2 = surf.samples_log2;
    d.back_facing  = tile.back_facing;
    for (int q = 0; q < 16; q++) begin
      d.quad_mask[q] = (tile.coverage[q*32+:32] != 0);
    end
    d.quad_count = 0;
    for (int q = 0; q < 16; q++) d.quad_count += QUAD_COUNT_W'(d.quad_mask[q]);
    samples = 1 << surf.samples_log2;
    d.sample_count = 0;
    for (int p = 0; p < 64; p++) begin
      for (int s = 0; s < samples; s++) d.sample_count += TILE_SAMPLE_CNT_W'(tile.coverage[p*8+s]);
    end
    full = 1;
    for (int p = 0; p < 64; p++) begin
      for (int s = 0; s < samples; s++) begin
        if (!tile.coverage[p*8+s]) full = 0;
      end
    end
    d.full_cover = full;
    d.test_mode = expected_mode(ds);
    d.writes_depth = ds.depth_test_en && ds.depth_write_en;
    face = tile.back_facing ? ds.back : ds.front;
    d.writes_stencil = ds.stencil_en && face.write_mask != 0 &&
        !(face.fail_op == SOP_KEEP && face.depth_fail_op == SOP_KEEP && face.pass_op == SOP_KEEP);
    d.stencil_test = ds.stencil_en;
    d.needs_tile = ds.depth_test_en || ds.stencil_en || ds.bounds_en;
    expected_range(tile, surf.format, d.range_lo, d.range_hi);
    return d;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef struct {
    wz_raster_pkt_t pkt;
    wz_draw_state_t draw_value;
    wz_surface_t    surf_value;
  } item_t;

  // Traffic shape of the running test
  int unsigned p_tile = 88;
  int unsigned p_draw_commit = 4;
  int unsigned p_surf_commit = 2;
  int unsigned p_marker = 5;
  int unsigned p_gap = 20;
  int unsigned p_desc_ready = 70;
  int unsigned p_hold = 0;
  int unsigned read_delay_max = 20;
  int unsigned release_delay_max = 40;
  int unsigned inval_delay_max = 12;
  int unsigned items_left = 0;
  int unsigned p_inject = 0;
  int unsigned p_cull = 0;
  int unsigned injected_single = 0;
  int unsigned injected_double = 0;
  int unsigned seen_single = 0;
  int unsigned seen_double = 0;

  item_t stream_q[$];

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic wz_draw_state_t random_draw_state();
    wz_draw_state_t ds;
    ds = wz_draw_state_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    ds.cons_depth = wz_cons_depth_e'($urandom_range(0, 2));
    // Shader flags are sparse so that every mode is common
    ds.shader_writes_depth = ($urandom_range(0, 2) == 0);
    ds.shader_discards = ($urandom_range(0, 2) == 0);
    ds.shader_writes_storage = ($urandom_range(0, 3) == 0);
    return ds;
  endfunction

  function automatic wz_surface_t random_surface();
    wz_surface_t surf;
    surf = wz_surface_t'({
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    });
    surf.format = wz_format_e'($urandom_range(0, 2));
    surf.samples_log2 = 2'($urandom_range(0, $clog2(MsaaMax)));
    return surf;
  endfunction

  function automatic logic [TILE_COV_W-1:0] random_coverage(input int samples);
    logic [TILE_COV_W-1:0] cov;
    logic [7:0] sample_mask;
    int kind;
    sample_mask = 8'((1 << samples) - 1);
    cov = '0;
    kind = $urandom_range(0, 99);
    if (kind < 5) begin
      return '0;
    end else if (kind < 20) begin
      for (int p = 0; p < 64; p++) cov[p*8+:8] = sample_mask;
      if (kind >= 14) cov[$urandom_range(0, 63)*8+$urandom_range(0, samples-1)] = 1'b0;
    end else if (kind < 30) begin
      cov[$urandom_range(0, 63)*8+$urandom_range(0, samples-1)] = 1'b1;
    end else if (kind < 65) begin
      for (int q = 0; q < 16; q++) begin
        if ($urandom_range(0, 2) == 0) begin
          for (int p = 0; p < 4; p++) cov[(q*4+p)*8+:8] = 8'($urandom()) & sample_mask;
        end
      end
    end else begin
      for (int p = 0; p < 64; p++) cov[p*8+:8] = 8'($urandom()) & sample_mask;
    end
    return cov;
  endfunction

  function automatic longint plane_value(input wz_tile_pkt_t tile, input longint x, input longint y);
    return longint'(tile.plane_a) + longint'(tile.plane_b) * x + longint'(tile.plane_c) * y;
  endfunction

  function automatic void random_plane(inout wz_tile_pkt_t tile);
    int kind;
    int scale;
    longint z0;
    longint v[3];
    longint lo;
    longint hi;
    kind  = $urandom_range(0, 9);
    scale = $urandom_range(0, 31);
    if (kind < 5) begin
      z0 = longint'(rand64() % (ZOne + 1));
      tile.plane_a = PLANE_A_W'(z0);
      tile.plane_b = PLANE_BC_W'(longint'($urandom()) >>> (31 - scale)) * ($urandom_range(0, 1) ? 1 : -1);
      tile.plane_c = PLANE_BC_W'(longint'($urandom()) >>> (31 - $urandom_range(0, 31)));
      if ($urandom_range(0, 1)) tile.plane_c = -tile.plane_c;
    end else if (kind < 7) begin
      tile.plane_a = PLANE_A_W'(rand64());
      tile.plane_b = PLANE_BC_W'($urandom());
      tile.plane_c = PLANE_BC_W'($urandom());
    end else if (kind < 9) begin
      z0 = longint'(rand64() % (ZOne + 1));
      // Flat planes land exactly on rounding boundaries and on the ends of [0, 1]
      case ($urandom_range(
          0, 5
      ))
        0: z0 = 0;
        1: z0 = ZOne;
        2: z0 = ZOne - 1;
        3: z0 = longint'($urandom_range(1, 3)) << $urandom_range(0, 31);
        4: z0 = -longint'($urandom_range(1, 1000));
        default: ;
      endcase
      tile.plane_a = PLANE_A_W'(z0);
      tile.plane_b = '0;
      tile.plane_c = '0;
    end else begin
      tile.plane_a = PLANE_A_W'(longint'(rand64() % (ZOne + 1)) + ($urandom_range(0, 1) ? ZOne : -ZOne));
      tile.plane_b = PLANE_BC_W'($urandom()) >>> $urandom_range(0, 31);
      tile.plane_c = PLANE_BC_W'($urandom()) >>> $urandom_range(0, 31);
    end

    // Vertex range: the exact plane at three points around the tile, or looser bounds
    case ($urandom_range(
        0, 3
    ))
      0, 1: begin
        for (int i = 0; i < 3; i++) begin
          v[i] = clamp01(
              plane_value(
                  tile, longint'($urandom_range(0, 400)) - 136, longint'($urandom_range(0, 400)) - 136)
          );
        end
        lo = v[0];
        hi = v[0];
        for (int i = 1; i < 3; i++) begin
          if (v[i] < lo) lo = v[i];
          if (v[i] > hi) hi = v[i];
        end
      end
      2: begin
        lo = 0;
        hi = ZOne;
      end
      default: begin
        lo = longint'(rand64() % (ZOne + 1));
        hi = longint'(rand64() % (ZOne + 1));
        if (lo > hi) begin
          z0 = lo;
          lo = hi;
          hi = z0;
        end
      end
    endcase
    tile.z_vertex_min = ZFIX_W'(lo);
    tile.z_vertex_max = ZFIX_W'(hi);
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================

  typedef struct {
    wz_desc_t        desc;
    wz_store_entry_t entry;
  } expect_t;

  typedef struct {
    longint unsigned due;
    logic [STORE_IDX_W-1:0] idx;
    int unsigned draw;
    int unsigned quads;
    wz_fault_rec_t owner;
  } read_t;

  typedef struct {
    longint unsigned due;
    int unsigned draw;
  } release_t;

  wz_draw_state_t        model_draw         [ DRAW_STATES];
  wz_surface_t           model_surf         [    SURFACES];
  expect_t               expect_q           [           $];
  // Descriptors taken whose range has not been popped yet, with what was expected of them
  wz_desc_t              range_wait_got     [           $];
  expect_t               range_wait_exp     [           $];
  int unsigned           p_range_pop = 70;
  bit                    snap_range;
  wz_desc_range_t        snap_range_value;
  read_t                 read_q             [           $];
  release_t              release_q          [           $];
  wz_store_entry_t       store_model        [int];
  int unsigned           expect_pending     [ DRAW_STATES];
  int unsigned           inflight           [ DRAW_STATES];
  bit                    draw_commit_pending[ DRAW_STATES];
  bit                    surf_commit_pending[    SURFACES];
  int unsigned           surf_commit_step   [    SURFACES];
  bit                    read_pipe_valid    [StoreRdLat+1];
  int                    read_pipe_idx      [StoreRdLat+1];
  longint unsigned       cache_done_due;
  longint unsigned       ttab_done_due;
  longint unsigned       hiz_done_due;
  bit                    hiz_done_armed;
  read_t                 cull_q             [           $];

  // Fast clear in progress: the unit being asked (0 cache, 1 HiZ, 2 tile table, 3 copied)
  bit                    clear_pending;
  int unsigned           clear_step;
  bit                    clear_asked;
  longint unsigned       clear_done_due;
  wz_clear_cmd_t         clear_expected;
  int unsigned           clears_run;
  bit              [2:0] snap_clear_take;
  wz_clear_cmd_t   [2:0] snap_clear_cmd;
  int unsigned           culls_sent;
  bit                    cache_done_armed;
  bit                    ttab_done_armed;
  int unsigned           descs_received;
  int unsigned           items_accepted;

  // Driver state
  bit                    presenting;
  item_t                 current;
  wz_draw_state_t        last_active_draw   [ DRAW_STATES];
  wz_surface_t           last_active_surf   [    SURFACES];

  // Values sampled at the falling edge, in effect at the next rising edge
  bit                    snap_accept;
  bit                    snap_desc;
  wz_desc_t              snap_desc_value;
  bit                    snap_cache_inval;
  bit                    snap_ttab_inval;
  bit                    snap_hiz_inval;
  logic            [1:0] snap_hiz_idx;
  logic            [1:0] snap_cache_idx;
  logic            [1:0] snap_ttab_idx;
  wz_store_entry_t       snap_rd_data;
  bit                    snap_idle;
  bit                    snap_single;
  bit                    snap_double;
  int                    read_pipe_flips    [StoreRdLat+1];
  bit                    read_pipe_fwd      [StoreRdLat+1];
  int                    read_pipe_wflips   [StoreRdLat+1];
  bit                    snap_fwd_valid;
  wz_store_entry_t       snap_fwd_data;
  int                    newest_idx[$];
  int unsigned           forwarded_reads = 0;
  int unsigned           forwarded_fixed = 0;
  int unsigned           window_flips = 0;
  int unsigned           window_dropped = 0;
  wz_fault_rec_t         read_pipe_owner    [StoreRdLat+1];
  wz_fault_rec_t         faults_expected    [           $];
  bit                    snap_poisoned;
  bit                    snap_fault;
  wz_fault_rec_t         snap_fault_value;
  int unsigned           faults_seen;

  function automatic void model_reset();
    for (int i = 0; i < DRAW_STATES; i++) begin
      model_draw[i] = '0;
      expect_pending[i] = 0;
      inflight[i] = 0;
      draw_commit_pending[i] = 0;
      last_active_draw[i] = '0;
    end
    for (int s = 0; s < SURFACES; s++) begin
      model_surf[s] = '0;
      surf_commit_pending[s] = 0;
      surf_commit_step[s] = 0;
      last_active_surf[s] = '0;
    end
    expect_q.delete();
    range_wait_got.delete();
    range_wait_exp.delete();
    read_q.delete();
    release_q.delete();
    store_model.delete();
    for (int i = 0; i <= StoreRdLat; i++) read_pipe_valid[i] = 0;
    newest_idx.delete();
    faults_expected.delete();
    cache_done_armed = 0;
    ttab_done_armed = 0;
    hiz_done_armed = 0;
    clear_pending = 0;
    clear_asked = 0;
    cull_q.delete();
    presenting = 0;
  endfunction

  // An accepted packet, in stream order
  function automatic void model_accept(input item_t item);
    expect_t e;
    wz_raster_pkt_t pkt;
    int unsigned idx;
    pkt = item.pkt;
    items_accepted++;
    if (pkt.is_event) begin
      case (pkt.event_pkt.code)
        EVT_DRAW_COMMIT: begin
          idx = pkt.event_pkt.arg[3:0];
          model_draw[idx] = item.draw_value;
          draw_commit_pending[idx] = 1;
        end
        EVT_SURF_COMMIT: begin
          idx = pkt.event_pkt.arg[1:0];
          model_surf[idx] = item.surf_value;
          surf_commit_pending[idx] = 1;
          surf_commit_step[idx] = 0;
        end
        EVT_QUERY_BEGIN, EVT_QUERY_END, EVT_FENCE, EVT_FAST_CLEAR: begin
          if (pkt.event_pkt.code == EVT_FAST_CLEAR) begin
            idx = pkt.event_pkt.arg[1:0];
            clear_pending = 1;
            clear_step = 0;
            clear_asked = 0;
            clear_expected.surface = 2'(idx);
            clear_expected.x0 = surf_staging[idx].clear_x0;
            clear_expected.y0 = surf_staging[idx].clear_y0;
            clear_expected.x1 = surf_staging[idx].clear_x1;
            clear_expected.y1 = surf_staging[idx].clear_y1;
            clear_expected.clear_depth = surf_staging[idx].clear_depth;
            clear_expected.clear_stencil = surf_staging[idx].clear_stencil;
          end
          e.desc = '0;
          e.desc.is_marker = 1'b1;
          e.desc.marker_code = pkt.event_pkt.code;
          e.desc.marker_flag = pkt.event_pkt.flag;
          e.desc.marker_arg = pkt.event_pkt.arg;
          e.desc.quad_count = 1;
          e.entry = '0;
          expect_q.push_back(e);
        end
        default: ;
      endcase
    end else if (pkt.tile.coverage != '0) begin
      e.desc = expected_tile_desc(pkt.tile, model_draw[pkt.tile.draw_idx],
                                  model_surf[model_draw[pkt.tile.draw_idx].surface]);
      e.entry.coverage = pkt.tile.coverage;
      e.entry.plane_a = pkt.tile.plane_a;
      e.entry.plane_b = pkt.tile.plane_b;
      e.entry.plane_c = pkt.tile.plane_c;
      expect_q.push_back(e);
      expect_pending[pkt.tile.draw_idx]++;
    end
  endfunction

  // Fault record expected for an uncorrectable error in the entry of this descriptor
  function automatic wz_fault_rec_t owner_of(input wz_desc_t d);
    wz_fault_rec_t r;
    r = '0;
    r.cause    = FAULT_ECC_STORE;
    r.surface  = d.surface;
    r.tile_x   = d.tile_x;
    r.tile_y   = d.tile_y;
    r.draw_idx = d.draw_idx;
    return r;
  endfunction

  function automatic item_t make_event(input wz_event_e code, input logic [31:0] arg, input bit flag);
    item_t item;
    item.pkt = '0;
    item.pkt.is_event = 1'b1;
    item.pkt.event_pkt.code = code;
    item.pkt.event_pkt.arg = arg;
    item.pkt.event_pkt.flag = flag;
    item.draw_value = '0;
    item.surf_value = '0;
    return item;
  endfunction

  function automatic item_t make_tile(input int unsigned draw);
    item_t item;
    item.pkt = '0;
    item.pkt.tile.tile_x = TILE_COORD_W'($urandom());
    item.pkt.tile.tile_y = TILE_COORD_W'($urandom());
    item.pkt.tile.draw_idx = DRAW_IDX_W'(draw);
    item.pkt.tile.back_facing = 1'($urandom());
    item.pkt.tile.coverage = random_coverage(1 << model_surf[model_draw[draw].surface].samples_log2);
    random_plane(item.pkt.tile);
    // Event fields of a tile packet carry noise
    item.pkt.event_pkt = wz_event_pkt_t'({$urandom(), $urandom()});
    item.draw_value = '0;
    item.surf_value = '0;
    return item;
  endfunction

  // Next random item, generated against the model state of the stream so far
  function automatic item_t gen_item();
    item_t item;
    int unsigned roll;
    int unsigned idx;
    roll = $urandom_range(0, p_tile + p_draw_commit + p_surf_commit + p_marker);
    if (roll < p_tile) begin
      return make_tile($urandom_range(0, DRAW_STATES - 1));
    end
    roll -= p_tile;
    if (roll < p_draw_commit) begin
      idx  = $urandom_range(0, DRAW_STATES - 1);
      item = make_event(EVT_DRAW_COMMIT, {28'($urandom()), 4'(idx)}, 1'($urandom()));
      do item.draw_value = random_draw_state(); while (item.draw_value == model_draw[idx]);
      return item;
    end
    roll -= p_draw_commit;
    if (roll < p_surf_commit) begin
      idx  = $urandom_range(0, SURFACES - 1);
      item = make_event(EVT_SURF_COMMIT, {30'($urandom()), 2'(idx)}, 1'($urandom()));
      do item.surf_value = random_surface(); while (item.surf_value == model_surf[idx]);
      return item;
    end
    roll -= p_surf_commit;
    case ($urandom_range(
        0, 5
    ))
      0: return make_event(EVT_QUERY_BEGIN, $urandom(), 1'($urandom()));
      1: return make_event(EVT_QUERY_END, $urandom(), 1'($urandom()));
      2: return make_event(EVT_FENCE, $urandom(), 1'($urandom()));
      3: return make_event(EVT_FAST_CLEAR, $urandom(), 1'($urandom()));
      4: return make_event(EVT_NOP, $urandom(), 1'($urandom()));
      default: return make_event(EVT_RSVD, $urandom(), 1'($urandom()));
    endcase
  endfunction

  function automatic bit commit_blocked(input item_t item);
    if (!item.pkt.is_event) return 0;
    // Staging stays put while a fast clear may still read it
    if (clear_pending && (item.pkt.event_pkt.code == EVT_SURF_COMMIT || item.pkt.event_pkt.code == EVT_FAST_CLEAR))
      return 1;
    if (item.pkt.event_pkt.code == EVT_FAST_CLEAR) return surf_commit_pending[item.pkt.event_pkt.arg[1:0]];
    if (item.pkt.event_pkt.code == EVT_DRAW_COMMIT) return draw_commit_pending[item.pkt.event_pkt.arg[3:0]];
    if (item.pkt.event_pkt.code == EVT_SURF_COMMIT) return surf_commit_pending[item.pkt.event_pkt.arg[1:0]];
    return 0;
  endfunction

  // ===========================================================================
  // One clock: observe the edge just taken, then drive the next cycle
  // ===========================================================================

  task automatic sample ();
    @(negedge clk);
    snap_accept      = rast_pkt_valid && rast_pkt_ready;
    snap_desc        = desc_valid && desc_ready;
    snap_desc_value  = desc;
    snap_range       = range_valid && range_pop;
    snap_range_value = range_value;
    snap_cache_inval = cache_inval_valid;
    snap_ttab_inval  = ttab_inval_valid;
    snap_cache_idx   = cache_inval_idx;
    snap_ttab_idx    = ttab_inval_idx;
    snap_hiz_inval   = hiz_inval_valid;
    snap_hiz_idx     = hiz_inval_idx;
    snap_clear_take  = clear_valid & clear_ready;
    snap_clear_cmd   = clear_cmd;
    snap_rd_data     = rd_data;
    snap_fwd_valid   = fwd_valid;
    snap_fwd_data    = fwd_data;
    snap_idle        = front_idle;
    snap_single      = u_dut.store_rd_single;
    snap_double      = u_dut.store_rd_double;
    snap_poisoned    = rd_poisoned;
    snap_fault       = fault_valid && fault_ready;
    snap_fault_value = fault;
    check(!(hold && rast_pkt_ready), "rasterizer port ready under hold");
    check(!(front_idle && (expect_q.size() != 0 || range_wait_got.size() != 0)),
          "idle with descriptors still expected");
  endtask

  task automatic observe();
    wz_desc_t got;
    expect_t e;
    int unsigned releases;
    // A read of one of the four newest entries may come back a cycle early from the
    // forward window. An error in either copy is then corrected and counted once, and a
    // window copy that cannot be corrected is not forwarded, so the RAM copy answers.
    check(!snap_fwd_valid || read_pipe_valid[1], "forwarded store data with no read");
    if (read_pipe_valid[1] && snap_fwd_valid) begin
      read_pipe_fwd[1] = 1;
      forwarded_reads++;
      check(snap_fwd_data == store_model[read_pipe_idx[1]], $sformatf(
            "store entry %0d forwarded wrong", read_pipe_idx[1]));
      check(read_pipe_idx[1] inside {newest_idx}, $sformatf(
            "store entry %0d forwarded, but it is not among the four newest", read_pipe_idx[1]));
    end
    if (read_pipe_valid[StoreRdLat] && read_pipe_fwd[StoreRdLat]) begin
      check(read_pipe_wflips[StoreRdLat] != 2, "window copy with two flips was forwarded");
      check(snap_single == (read_pipe_flips[StoreRdLat] != 0 || read_pipe_wflips[StoreRdLat] != 0) && !snap_double &&
            !snap_poisoned, "forwarded read flagged wrong");
      if (read_pipe_flips[StoreRdLat] == 1) injected_single--;
      if (read_pipe_flips[StoreRdLat] == 2) injected_double--;
      if (snap_single) forwarded_fixed++;
      store_model.delete(read_pipe_idx[StoreRdLat]);
    end else if (read_pipe_valid[StoreRdLat] && read_pipe_wflips[StoreRdLat] == 2) begin
      // The window's copy failed, so the RAM copy answers and a clean RAM copy counts as a correction
      check(read_pipe_flips[StoreRdLat] == 2 || snap_rd_data == store_model[read_pipe_idx[StoreRdLat]], $sformatf(
            "store entry %0d read back wrong after its window copy failed", read_pipe_idx[StoreRdLat]));
      check(snap_single == (read_pipe_flips[StoreRdLat] != 2), "store single-bit flag wrong after a window failure");
      check(snap_double == (read_pipe_flips[StoreRdLat] == 2), "store double-bit flag wrong after a window failure");
      check(snap_poisoned == (read_pipe_flips[StoreRdLat] == 2), "store poisoned flag wrong after a window failure");
      if (read_pipe_flips[StoreRdLat] == 2) faults_expected.push_back(read_pipe_owner[StoreRdLat]);
      if (read_pipe_flips[StoreRdLat] == 1) injected_single--;
      if (snap_double) seen_double++;
      window_dropped++;
      store_model.delete(read_pipe_idx[StoreRdLat]);
    end else if (read_pipe_valid[StoreRdLat]) begin
      // Store read data of the read issued two cycles ago
      // A single flipped bit is corrected, two in one word are only flagged
      if (read_pipe_flips[StoreRdLat] != 2) begin
        check(snap_rd_data == store_model[read_pipe_idx[StoreRdLat]], $sformatf(
              "store entry %0d read back wrong", read_pipe_idx[StoreRdLat]));
      end
      check(snap_single == (read_pipe_flips[StoreRdLat] == 1), "store single-bit flag wrong");
      check(snap_double == (read_pipe_flips[StoreRdLat] == 2), "store double-bit flag wrong");
      check(snap_poisoned == (read_pipe_flips[StoreRdLat] == 2), "store entry poisoned flag wrong");
      if (read_pipe_flips[StoreRdLat] == 2) faults_expected.push_back(read_pipe_owner[StoreRdLat]);
      if (snap_single) seen_single++;
      if (snap_double) seen_double++;
      store_model.delete(read_pipe_idx[StoreRdLat]);
    end

    // Fault records, in detection order
    if (snap_fault) begin
      faults_seen++;
      if (faults_expected.size() == 0) begin
        check(0, "fault record with no uncorrectable store error");
      end else begin
        check(snap_fault_value == faults_expected.pop_front(), $sformatf("fault record wrong: %p",
                                                                            snap_fault_value));
      end
    end

    // Rasterizer acceptance
    if (snap_accept) begin
      check(presenting, "accept with nothing presented");
      model_accept(current);
      presenting = 0;
    end

    // A range pops only behind its own descriptor, and completes it
    if (snap_range) begin
      if (range_wait_got.size() == 0) begin
        check(0, "range popped with no descriptor waiting");
      end else begin
        got = range_wait_got.pop_front();
        e = range_wait_exp.pop_front();
        if (!got.is_marker) begin
          got.range_lo = snap_range_value.range_lo;
          got.range_hi = snap_range_value.range_hi;
          got.sample_count = snap_range_value.sample_count;
        end else begin
          check(snap_range_value == '0, "marker range not zero");
        end
        descs_received++;
        if (!got.is_marker) begin
          check(!store_model.exists(int'(got.store_idx)), "store index handed out twice");
          store_model[int'(got.store_idx)] = e.entry;
          newest_idx.push_back(int'(got.store_idx));
          if (newest_idx.size() > 4) void'(newest_idx.pop_front());
          e.desc.store_idx = got.store_idx;
          expect_pending[e.desc.draw_idx]--;
          inflight[e.desc.draw_idx] += got.quad_count;
          if ($urandom_range(0, 99) < p_cull) begin
            cull_q.push_back('{cyc + $urandom_range(0, read_delay_max), got.store_idx, got.draw_idx,
                             got.quad_count, owner_of(got)});
          end else begin
            read_q.push_back('{cyc + $urandom_range(0, read_delay_max), got.store_idx, got.draw_idx,
                             got.quad_count, owner_of(got)});
          end
        end
        check(got == e.desc, $sformatf("descriptor mismatch: got %p expected %p", got, e.desc));
      end
    end

    // Descriptor acceptance, ahead of its range
    if (snap_desc) begin
      got = snap_desc_value;
      if (expect_q.size() == 0) begin
        check(0, "unexpected descriptor");
      end else begin
        check(got.range_lo == '0 && got.range_hi == '0 && got.sample_count == '0,
              "descriptor carries a range before its range pops");
        range_wait_got.push_back(got);
        range_wait_exp.push_back(expect_q.pop_front());
      end
    end

    // Table copies
    for (int i = 0; i < DRAW_STATES; i++) begin
      if (active_draw[i] != last_active_draw[i]) begin
        check(draw_commit_pending[i], $sformatf("draw state %0d changed with no commit", i));
        check(active_draw[i] == model_draw[i], $sformatf("draw state %0d copied wrong", i));
        check(inflight[i] == 0 && expect_pending[i] == 0, $sformatf(
              "draw state %0d copied with %0d quads in flight", i, inflight[i]));
        draw_commit_pending[i] = 0;
        last_active_draw[i] = active_draw[i];
      end
    end
    // Fast-clear steps in order, once everything before the clear has retired
    for (int unit = 0; unit < 3; unit++) begin
      if (snap_clear_take[unit]) begin
        check(clear_pending && clear_step == unit && !clear_asked, $sformatf("clear step %0d out of order", unit));
        check(snap_clear_cmd[unit] == clear_expected, $sformatf("clear command to unit %0d wrong", unit));
        if (unit == 0) begin
          for (int i = 0; i < DRAW_STATES; i++) begin
            check(inflight[i] == 0 && expect_pending[i] == 0, $sformatf(
                  "fast clear started with draw state %0d quads in flight", i));
          end
        end
        clear_asked = 1;
        clear_done_due = cyc + $urandom_range(1, inval_delay_max);
      end
    end
    if (clear_pending && clear_step == 3) begin
      wz_surface_t expected;
      expected = last_active_surf[clear_expected.surface];
      expected.clear_x0 = clear_expected.x0;
      expected.clear_y0 = clear_expected.y0;
      expected.clear_x1 = clear_expected.x1;
      expected.clear_y1 = clear_expected.y1;
      expected.clear_depth = clear_expected.clear_depth;
      expected.clear_stencil = clear_expected.clear_stencil;
      check(active_surf[clear_expected.surface] == expected, "clear value not copied into the active surface");
      last_active_surf[clear_expected.surface] = active_surf[clear_expected.surface];
      model_surf[clear_expected.surface] = active_surf[clear_expected.surface];
      clear_pending = 0;
      clears_run++;
    end

    for (int s = 0; s < SURFACES; s++) begin
      if (active_surf[s] != last_active_surf[s]) begin
        check(surf_commit_pending[s] && surf_commit_step[s] == 5, $sformatf(
              "surface %0d copied before the three invalidates finished", s));
        check(active_surf[s] == model_surf[s], $sformatf("surface %0d copied wrong", s));
        surf_commit_pending[s] = 0;
        last_active_surf[s] = active_surf[s];
      end
    end

    // Invalidate handshakes
    if (snap_cache_inval) begin
      check(surf_commit_pending[snap_cache_idx] && surf_commit_step[snap_cache_idx] == 0,
            "cache invalidate out of sequence");
      for (int i = 0; i < DRAW_STATES; i++) begin
        if (last_active_draw[i].surface == snap_cache_idx) begin
          check(inflight[i] == 0 && expect_pending[i] == 0, $sformatf(
                "surface %0d invalidated while draw state %0d has quads", snap_cache_idx, i));
        end
      end
      surf_commit_step[snap_cache_idx] = 1;
      cache_done_armed = 1;
      cache_done_due = cyc + $urandom_range(1, inval_delay_max);
    end
    if (snap_ttab_inval) begin
      check(surf_commit_pending[snap_ttab_idx] && surf_commit_step[snap_ttab_idx] == 2,
            "tile table invalidate before the cache finished");
      surf_commit_step[snap_ttab_idx] = 3;
      ttab_done_armed = 1;
      ttab_done_due = cyc + $urandom_range(1, inval_delay_max);
    end
    if (snap_hiz_inval) begin
      check(surf_commit_pending[snap_hiz_idx] && surf_commit_step[snap_hiz_idx] == 4,
            "HiZ invalidate before the tile table finished");
      surf_commit_step[snap_hiz_idx] = 5;
      hiz_done_armed = 1;
      hiz_done_due = cyc + $urandom_range(1, inval_delay_max);
    end
  endtask

  task automatic drive();
    int pick;
    int unsigned releases;
    logic [2*LANES-1:0] release_valid;
    logic [2*LANES-1:0][DRAW_IDX_W-1:0] release_draw;

    // Rasterizer
    if (!presenting && $urandom_range(0, 99) >= p_gap) begin
      if (stream_q.size() != 0 && !commit_blocked(stream_q[0])) begin
        current = stream_q.pop_front();
        presenting = 1;
      end else if (stream_q.size() == 0 && items_left != 0) begin
        current = gen_item();
        if (commit_blocked(current)) begin
          current = make_tile($urandom_range(0, DRAW_STATES - 1));
        end
        items_left--;
        presenting = 1;
      end
      if (presenting && current.pkt.is_event) begin
        if (current.pkt.event_pkt.code == EVT_DRAW_COMMIT) begin
          draw_staging[current.pkt.event_pkt.arg[3:0]] = current.draw_value;
        end else if (current.pkt.event_pkt.code == EVT_SURF_COMMIT) begin
          surf_staging[current.pkt.event_pkt.arg[1:0]] = current.surf_value;
        end else if (current.pkt.event_pkt.code == EVT_FAST_CLEAR) begin
          surf_staging[current.pkt.event_pkt.arg[1:0]].clear_x0 = TILE_COORD_W'($urandom());
          surf_staging[current.pkt.event_pkt.arg[1:0]].clear_y0 = TILE_COORD_W'($urandom());
          surf_staging[current.pkt.event_pkt.arg[1:0]].clear_x1 = TILE_COORD_W'($urandom());
          surf_staging[current.pkt.event_pkt.arg[1:0]].clear_y1 = TILE_COORD_W'($urandom());
          surf_staging[current.pkt.event_pkt.arg[1:0]].clear_depth = SAMPLE_WORD_W'($urandom());
          surf_staging[current.pkt.event_pkt.arg[1:0]].clear_stencil = STENCIL_W'($urandom());
        end
      end
    end
    rast_pkt_valid = presenting;
    rast_pkt = presenting ? current.pkt : wz_raster_pkt_t'({$urandom(), $urandom(), $urandom()});
    if (p_hold != 0) begin
      if ($urandom_range(0, 99) < 3) hold = !hold;
    end else begin
      hold = 1'b0;
    end

    // Descriptor and fault backpressure
    fault_ready = ($urandom_range(0, 99) < 70);
    desc_ready = ($urandom_range(0, 99) < p_desc_ready);
    range_pop = range_valid && (range_wait_got.size() != 0) && ($urandom_range(0, 99) < p_range_pop);

    // Store reads, one per cycle, any order once due
    for (int i = StoreRdLat; i > 0; i--) begin
      read_pipe_valid[i] = read_pipe_valid[i-1];
      read_pipe_idx[i]   = read_pipe_idx[i-1];
      read_pipe_flips[i] = read_pipe_flips[i-1];
      read_pipe_wflips[i] = read_pipe_wflips[i-1];
      read_pipe_owner[i] = read_pipe_owner[i-1];
      read_pipe_fwd[i]   = read_pipe_fwd[i-1];
    end
    read_pipe_valid[0] = 0;
    read_pipe_fwd[0]   = 0;
    rd_valid = 1'b0;
    rd_idx = STORE_IDX_W'($urandom());
    pick = -1;
    for (int i = 0; i < read_q.size(); i++) begin
      if (read_q[i].due <= cyc && (pick < 0 || $urandom_range(0, 3) == 0)) pick = i;
    end
    if (pick >= 0) begin
      rd_valid = 1'b1;
      rd_idx = read_q[pick].idx;
      read_pipe_valid[0] = 1;
      read_pipe_idx[0] = int'(read_q[pick].idx);
      read_pipe_owner[0] = read_q[pick].owner;
      read_pipe_flips[0] = 0;
      read_pipe_wflips[0] = 0;
      if ($urandom_range(0, 99) < p_inject) begin
        logic [StoreRamW-1:0] flip;
        int word;
        int first;
        int second;
        flip = '0;
        word = $urandom_range(0, StoreWords - 2);
        first = word * 64 + $urandom_range(0, 63);
        flip[first] = 1'b1;
        read_pipe_flips[0] = 1;
        if ($urandom_range(0, 3) == 0) begin
          do second = word * 64 + $urandom_range(0, 63); while (second == first);
          flip[second] = 1'b1;
          read_pipe_flips[0] = 2;
          injected_double++;
        end else begin
          injected_single++;
        end
        u_dut.u_packet_store.u_ram.inject_error(int'(read_q[pick].idx), flip);
      end

      // The window copy takes flips of its own, one or two bits in one word. The draw is
      // skipped without injection, so that the other tests keep their random sequences.
      if (p_inject != 0 && $urandom_range(0, 99) < p_inject) begin
        logic [StoreRamW-1:0] flip;
        int word;
        int first;
        int second;
        flip = '0;
        word = $urandom_range(0, StoreWords - 2);
        first = word * 64 + $urandom_range(0, 63);
        flip[first] = 1'b1;
        if ($urandom_range(0, 1) == 0) begin
          do second = word * 64 + $urandom_range(0, 63); while (second == first);
          flip[second] = 1'b1;
        end
        if (u_dut.u_packet_store.inject_window_error(read_q[pick].idx[$clog2(Qif)-1:0], flip)) begin
          read_pipe_wflips[0] = $countones(flip);
          window_flips++;
        end
      end
      for (int q = 0; q < read_q[pick].quads; q++) begin
        release_q.push_back('{cyc + 1 + $urandom_range(0, release_delay_max), read_q[pick].draw});
      end
      read_q.delete(pick);
    end

    // HiZ culls, at most one per cycle, never the entry being read
    cull_valid = 1'b0;
    cull_idx = STORE_IDX_W'($urandom());
    cull_draw = DRAW_IDX_W'($urandom());
    for (int i = 0; i < cull_q.size(); i++) begin
      if (cull_q[i].due <= cyc) begin
        cull_valid = 1'b1;
        cull_idx = cull_q[i].idx;
        cull_draw = DRAW_IDX_W'(cull_q[i].draw);
        store_model.delete(int'(cull_q[i].idx));
        inflight[cull_q[i].draw] -= cull_q[i].quads;
        culls_sent++;
        cull_q.delete(i);
        break;
      end
    end

    // Releases, up to four per cycle on random ports
    release_valid = '0;
    release_draw = '0;
    releases = 0;
    for (int i = 0; i < release_q.size() && releases < 4; i++) begin
      if (release_q[i].due <= cyc) begin
        int port;
        do port = $urandom_range(0, 3); while (release_valid[port]);
        release_valid[port] = 1'b1;
        release_draw[port]  = DRAW_IDX_W'(release_q[i].draw);
        inflight[release_q[i].draw]--;
        release_q.delete(i);
        i--;
        releases++;
      end
    end
    for (int port = 0; port < 4; port++) begin
      if (!release_valid[port]) release_draw[port] = DRAW_IDX_W'($urandom());
    end
    early_release_valid = release_valid[1:0];
    early_release_draw = release_draw[1:0];
    order_release_valid = release_valid[3:2];
    order_release_draw = release_draw[3:2];

    // Invalidate completion pulses
    cache_inval_done = 1'b0;
    ttab_inval_done = 1'b0;
    hiz_inval_done = 1'b0;
    if (cache_done_armed && cache_done_due <= cyc) begin
      cache_inval_done = 1'b1;
      cache_done_armed = 0;
      for (int s = 0; s < SURFACES; s++) if (surf_commit_step[s] == 1) surf_commit_step[s] = 2;
    end
    if (ttab_done_armed && ttab_done_due <= cyc) begin
      ttab_inval_done = 1'b1;
      ttab_done_armed = 0;
      for (int s = 0; s < SURFACES; s++) if (surf_commit_step[s] == 3) surf_commit_step[s] = 4;
    end
    if (hiz_done_armed && hiz_done_due <= cyc) begin
      hiz_inval_done = 1'b1;
      hiz_done_armed = 0;
    end

    // Fast-clear handshakes
    clear_done = '0;
    for (int unit = 0; unit < 3; unit++) clear_ready[unit] = ($urandom_range(0, 99) < 60);
    if (clear_asked && clear_done_due <= cyc) begin
      clear_done[clear_step] = 1'b1;
      clear_asked = 0;
      clear_step++;
    end
  endtask

  task automatic tick();
    sample ();
    @(posedge clk);
    #1;
    cyc++;
    if (rst_n) begin
      observe();
    end
    drive();
    if (cyc > WatchdogCycles) begin
      $display("error: watchdog expired at cycle %0d", cyc);
      $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
      $fatal(1, "wz_tile_front_tb: watchdog");
    end
  endtask

  // ===========================================================================
  // Test control
  // ===========================================================================

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    model_reset();
    for (int i = 0; i < cycles; i++) begin
      tick();
    end
    rst_n = 1'b1;
  endtask

  function automatic bit drained();
    return !presenting && stream_q.size() == 0 && items_left == 0 && expect_q.size() == 0 &&
        range_wait_got.size() == 0 && read_q.size() == 0 && release_q.size() == 0 && cull_q.size() == 0 && faults_expected.size() == 0 &&
        !cache_done_armed &&
        !ttab_done_armed && !hiz_done_armed && !clear_pending;
  endfunction

  function automatic bit commits_open();
    for (int i = 0; i < DRAW_STATES; i++) if (draw_commit_pending[i]) return 1;
    for (int s = 0; s < SURFACES; s++) if (surf_commit_pending[s]) return 1;
    return 0;
  endfunction

  task automatic run_until_drained(input int unsigned limit);
    int unsigned spent;
    spent = 0;
    while ((!drained() || commits_open()) && spent < limit) begin
      tick();
      spent++;
    end
    check(spent < limit, "traffic did not drain");
    for (int i = 0; i < 4; i++) tick();
    check(snap_idle, "tile front not idle after the traffic drained");
    for (int i = 0; i < DRAW_STATES; i++) begin
      check(u_dut.draw_count_q[i] == 0, $sformatf("draw state %0d count left at %0d", i, u_dut.draw_count_q[i]
            ));
    end
  endtask

  task automatic finish_test(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      tests_passed++;
      $display("PASS: %s", name);
    end else begin
      tests_failed++;
      $display("FAIL: %s", name);
    end
  endtask

  // Program every draw state and surface through commits
  task automatic program_tables();
    item_t item;
    for (int s = 0; s < SURFACES; s++) begin
      item = make_event(EVT_SURF_COMMIT, 32'(s), 1'b0);
      item.surf_value = random_surface();
      stream_q.push_back(item);
    end
    for (int i = 0; i < DRAW_STATES; i++) begin
      item = make_event(EVT_DRAW_COMMIT, 32'(i), 1'b0);
      item.draw_value = random_draw_state();
      stream_q.push_back(item);
    end
  endtask

  // Flat planes and hand-picked ranges for each format
  task automatic directed_ranges();
    item_t item;
    wz_surface_t surf;
    wz_draw_state_t ds;
    longint values[$] = '{
        0,
        1,
        2,
        32767,
        32768,
        65535,
        65536,
        98303,
        98304,
        16777215,
        16777216,
        64'h7FFF_FFFF,
        64'h8000_0000,
        64'h8000_8000,
        64'hFFFF_0000,
        64'hFFFF_7FFF,
        64'hFFFF_8000,
        64'hFFFF_FFFF,
        64'h1_0000_0000,
        64'h1_0000_0001,
        -1,
        -64'h1_0000_0000,
        64'h0000_0001_0000_007F,
        64'h1FF,
        64'h200,
        64'h300,
        64'h17F,
        64'h180,
        64'h8000_0080,
        64'h8000_0180,
        64'h0100_0001,
        64'h0100_0003
    };
    for (int format = 0; format < 3; format++) begin
      item = make_event(EVT_SURF_COMMIT, 32'd1, 1'b0);
      surf = random_surface();
      surf.format = wz_format_e'(format);
      surf.samples_log2 = 2'(format);
      item.surf_value = surf;
      stream_q.push_back(item);
      item = make_event(EVT_DRAW_COMMIT, 32'd5, 1'b0);
      ds = random_draw_state();
      ds.surface = 2'd1;
      ds.depth_test_en = 1'b1;
      item.draw_value = ds;
      stream_q.push_back(item);
      foreach (values[i]) begin
        item = make_tile(0);
        item.pkt.tile.draw_idx = 4'd5;
        item.pkt.tile.coverage = '1;
        item.pkt.tile.plane_a = PLANE_A_W'(values[i]);
        item.pkt.tile.plane_b = '0;
        item.pkt.tile.plane_c = '0;
        item.pkt.tile.z_vertex_min = '0;
        item.pkt.tile.z_vertex_max = ZFIX_ONE;
        stream_q.push_back(item);
        // Sloped planes through the same value, with the vertex range inside the corners
        item.pkt.tile.plane_b = PLANE_BC_W'(i * 4099 - 40000);
        item.pkt.tile.plane_c = -PLANE_BC_W'(i * 7);
        item.pkt.tile.z_vertex_min = ZFIX_W'(clamp01(values[i] + 3));
        item.pkt.tile.z_vertex_max = ZFIX_W'(clamp01(values[i] + 100000));
        stream_q.push_back(item);
        // Extreme slopes reach past both ends of [0, 1]
        item.pkt.tile.plane_b = (i % 2) ? 32'sh7FFF_FFFF : 32'sh8000_0000;
        item.pkt.tile.plane_c = (i % 3) ? 32'sh8000_0000 : 32'sh7FFF_FFFF;
        item.pkt.tile.z_vertex_min = '0;
        item.pkt.tile.z_vertex_max = ZFIX_ONE;
        stream_q.push_back(item);
      end
    end
    stream_q.push_back(make_event(EVT_FENCE, 32'hCAFE_0001, 1'b1));
    stream_q.push_back(make_event(EVT_NOP, 32'h0, 1'b0));
    stream_q.push_back(make_event(EVT_QUERY_BEGIN, 32'd3, 1'b0));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_directed();
    int unsigned start_errors;
    start_errors = errors;
    p_gap = 10;
    p_desc_ready = 80;
    p_hold = 0;
    apply_reset(5);
    program_tables();
    directed_ranges();
    run_until_drained(50000);
    finish_test("front_directed_ranges", start_errors);
  endtask

  task automatic test_random(input string name, input int unsigned seed, input int unsigned items,
                             input int unsigned gap, input int unsigned ready, input int unsigned hold_rate,
                             input int unsigned read_delay);
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(seed));
    p_gap = gap;
    p_desc_ready = ready;
    p_hold = hold_rate;
    read_delay_max = read_delay;
    apply_reset(3);
    program_tables();
    items_left = items;
    run_until_drained(200000);
    finish_test(name, start_errors);
  endtask

  // Reads held back until the store fills, so the port must stall and then recover
  task automatic test_store_full();
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(77));
    p_gap = 0;
    p_desc_ready = 100;
    p_hold = 0;
    read_delay_max = 3000;
    apply_reset(3);
    program_tables();
    items_left = 600;
    run_until_drained(200000);
    read_delay_max = 20;
    finish_test("front_store_full", start_errors);
  endtask

  // Reset in the middle of traffic, with a packet offered in the first cycle after it
  task automatic test_reset_mid_traffic();
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(4242));
    p_gap = 5;
    p_desc_ready = 60;
    p_hold = 0;
    read_delay_max = 30;
    apply_reset(3);
    program_tables();
    items_left = 400;
    for (int i = 0; i < 300; i++) tick();
    check(!drained(), "traffic finished start_errors the reset");
    items_left = 0;
    stream_q.delete();
    apply_reset(2);
    check(!front_idle || !u_dut.valid_s1, "state survived the reset");
    program_tables();
    items_left = 300;
    run_until_drained(100000);
    finish_test("front_reset_mid_traffic", start_errors);
  endtask

  // One descriptor per clock with no backpressure anywhere
  // Bit flips in the store entries, corrected or flagged on read
  task automatic test_store_ecc();
    int unsigned start_errors;
    start_errors = errors;
    void'($urandom(55));
    p_gap = 10;
    p_desc_ready = 80;
    p_hold = 0;
    read_delay_max = 20;
    p_inject = 30;
    injected_single = 0;
    injected_double = 0;
    seen_single = 0;
    seen_double = 0;
    apply_reset(3);
    program_tables();
    items_left = 800;
    run_until_drained(100000);
    p_inject = 0;
    $display("info: %0d single and %0d double flips injected, %0d and %0d flagged", injected_single,
             injected_double, seen_single, seen_double);
    check(injected_single > 20 && injected_double > 5, "too few store errors injected");
    check(seen_single == injected_single && seen_double == injected_double, "store error flags miscounted");
    $display("info: %0d store reads forwarded", forwarded_reads);
    check(forwarded_reads > 0, "no store read was forwarded");
    $display("info: %0d window copies flipped, %0d forwarded reads counted a correction, %0d answered from the RAM",
             window_flips, forwarded_fixed, window_dropped);
    check(window_flips > 5 && forwarded_fixed > 0 && window_dropped > 0, "too few window errors injected");
    $display("info: %0d fault records taken", faults_seen);
    check(faults_seen == injected_double, "fault records miscounted");
    finish_test("front_store_ecc", start_errors);
  endtask

  // Upsets in copy 0 of voted table entries, several in one cycle
  localparam int unsigned DrawW = $bits(wz_draw_state_t);

  // Sampled between edges, so a count shown for one cycle only is seen once
  int unsigned corrected_total = 0;

  always @(negedge clk) corrected_total += int'(corrected);
  localparam int unsigned SurfaceW = $bits(wz_surface_t);

  function automatic logic [DrawW-1:0] draw_flip();
    return DrawW'(1) << ($urandom % DrawW);
  endfunction

  function automatic logic [SurfaceW-1:0] surface_flip();
    return SurfaceW'(1) << ($urandom % SurfaceW);
  endfunction

  // Generate scopes cannot be indexed by a variable, so every entry has its own line
  task automatic flip_tables(input logic [DRAW_STATES-1:0] draws, input logic [SURFACES-1:0] surfaces);
    if (draws[0]) u_dut.u_commit.g_draw_table[0].u_entry.inject_error(0, draw_flip());
    if (draws[1]) u_dut.u_commit.g_draw_table[1].u_entry.inject_error(0, draw_flip());
    if (draws[2]) u_dut.u_commit.g_draw_table[2].u_entry.inject_error(0, draw_flip());
    if (draws[3]) u_dut.u_commit.g_draw_table[3].u_entry.inject_error(0, draw_flip());
    if (draws[4]) u_dut.u_commit.g_draw_table[4].u_entry.inject_error(0, draw_flip());
    if (draws[5]) u_dut.u_commit.g_draw_table[5].u_entry.inject_error(0, draw_flip());
    if (draws[6]) u_dut.u_commit.g_draw_table[6].u_entry.inject_error(0, draw_flip());
    if (draws[7]) u_dut.u_commit.g_draw_table[7].u_entry.inject_error(0, draw_flip());
    if (draws[8]) u_dut.u_commit.g_draw_table[8].u_entry.inject_error(0, draw_flip());
    if (draws[9]) u_dut.u_commit.g_draw_table[9].u_entry.inject_error(0, draw_flip());
    if (draws[10]) u_dut.u_commit.g_draw_table[10].u_entry.inject_error(0, draw_flip());
    if (draws[11]) u_dut.u_commit.g_draw_table[11].u_entry.inject_error(0, draw_flip());
    if (draws[12]) u_dut.u_commit.g_draw_table[12].u_entry.inject_error(0, draw_flip());
    if (draws[13]) u_dut.u_commit.g_draw_table[13].u_entry.inject_error(0, draw_flip());
    if (draws[14]) u_dut.u_commit.g_draw_table[14].u_entry.inject_error(0, draw_flip());
    if (draws[15]) u_dut.u_commit.g_draw_table[15].u_entry.inject_error(0, draw_flip());
    if (surfaces[0]) u_dut.u_commit.g_surface_table[0].u_entry.inject_error(0, surface_flip());
    if (surfaces[1]) u_dut.u_commit.g_surface_table[1].u_entry.inject_error(0, surface_flip());
    if (surfaces[2]) u_dut.u_commit.g_surface_table[2].u_entry.inject_error(0, surface_flip());
    if (surfaces[3]) u_dut.u_commit.g_surface_table[3].u_entry.inject_error(0, surface_flip());
  endtask

  // Every entry rewritten by its vote adds one to the count, however many are rewritten at once
  task automatic test_table_votes();
    int unsigned                     start_errors;
    int unsigned                     counted;
    logic           [DRAW_STATES-1:0] draws;
    logic           [   SURFACES-1:0] surfaces;
    wz_draw_state_t [DRAW_STATES-1:0] draw_before;
    wz_surface_t    [   SURFACES-1:0] surface_before;
    start_errors = errors;
    void'($urandom(61));
    p_gap = 0;
    p_desc_ready = 100;
    p_hold = 0;
    p_inject = 0;
    apply_reset(3);
    program_tables();
    run_until_drained(20000);
    for (int round = 0; round < 12; round++) begin
      case (round)
        0: begin
          draws = 16'h0010;
          surfaces = '0;
        end
        1: begin
          draws = 16'h0208;
          surfaces = 4'b0010;
        end
        2: begin
          draws = '1;
          surfaces = '1;
        end
        default: begin
          draws = DRAW_STATES'($urandom);
          surfaces = SURFACES'($urandom);
        end
      endcase
      draw_before = active_draw;
      surface_before = active_surf;
      counted = corrected_total;
      flip_tables(draws, surfaces);
      for (int i = 0; i < 4; i++) tick();
      counted = corrected_total - counted;
      check(counted == $countones(draws) + $countones(surfaces), $sformatf(
            "%0d corrections counted for %0d draw-state and %0d surface entries flipped together", counted,
            $countones(draws), $countones(surfaces)));
      check(active_draw == draw_before && active_surf == surface_before,
            "a voted table read differs after its copies were rewritten");
    end
    finish_test("front_table_votes", start_errors);
  endtask

  // HiZ culls freeing store entries and draw references beside the split's reads
  task automatic test_culls();
    int unsigned start_errors;
    int unsigned start_culls;
    start_errors = errors;
    void'($urandom(31));
    p_gap = 5;
    p_desc_ready = 90;
    p_hold = 0;
    read_delay_max = 40;
    p_cull = 40;
    p_surf_commit = 6;
    start_culls = culls_sent;
    apply_reset(3);
    program_tables();
    items_left = 3000;
    run_until_drained(200000);
    p_cull = 0;
    p_surf_commit = 2;
    $display("info: %0d packets culled", culls_sent - start_culls);
    check(culls_sent - start_culls > 500, "too few culls sent");
    finish_test("front_hiz_culls", start_errors);
  endtask

  task automatic test_rate();
    int unsigned start_errors;
    int unsigned start_count;
    longint unsigned start_cycle;
    item_t item;
    start_errors = errors;
    void'($urandom(9));
    p_gap = 0;
    p_desc_ready = 100;
    p_range_pop = 100;
    p_hold = 0;
    read_delay_max = 0;
    release_delay_max = 5;
    apply_reset(3);
    program_tables();
    run_until_drained(10000);
    for (int i = 0; i < 400; i++) begin
      item = make_tile($urandom_range(0, DRAW_STATES - 1));
      item.pkt.tile.coverage[7:0] = 8'h01;
      stream_q.push_back(item);
    end
    start_count = descs_received;
    start_cycle = cyc;
    while (descs_received - start_count < 400 && cyc - start_cycle < 2000) tick();
    $display("info: 400 descriptors in %0d cycles", cyc - start_cycle);
    check(cyc - start_cycle <= 400 + 20, "tile front below one descriptor per clock");
    run_until_drained(10000);

    // Latency of a lone packet: its descriptor leaves one cycle after the packet is taken,
    // and its range five cycles after that
    for (int i = 0; i < 4; i++) begin
      longint unsigned taken_cycle;
      longint unsigned desc_cycle;
      item = make_tile($urandom_range(0, DRAW_STATES - 1));
      stream_q.push_back(item);
      start_count = descs_received;
      while (!snap_accept) tick();
      taken_cycle = cyc;
      while (!snap_desc) tick();
      desc_cycle = cyc;
      while (descs_received == start_count) tick();
      $display("info: descriptor %0d cycles and range %0d cycles after the packet was taken",
               desc_cycle - taken_cycle, cyc - taken_cycle);
      check(desc_cycle - taken_cycle <= 1, "descriptor later than one cycle");
      check(cyc - taken_cycle <= 6, "range later than six cycles");
      run_until_drained(10000);
    end
    p_range_pop = 70;
    release_delay_max = 40;
    finish_test("front_sustained_rate", start_errors);
  endtask

  initial begin
    rast_pkt_valid = 1'b0;
    rast_pkt = '0;
    hold = 1'b0;
    desc_ready = 1'b0;
    range_pop = 1'b0;
    rd_valid = 1'b0;
    rd_idx = '0;
    early_release_valid = '0;
    early_release_draw = '0;
    order_release_valid = '0;
    order_release_draw = '0;
    cache_inval_done = 1'b0;
    ttab_inval_done = 1'b0;
    hiz_inval_done = 1'b0;
    clear_ready = '0;
    clear_done = '0;
    fault_ready = 1'b0;
    faults_seen = 0;
    clears_run = 0;
    cull_valid = 1'b0;
    cull_idx = '0;
    cull_draw = '0;
    culls_sent = 0;
    draw_staging = '0;
    surf_staging = '0;
    descs_received = 0;
    items_accepted = 0;
    model_reset();

    test_directed();
    test_random("front_random_seed1", 1, 3000, 20, 70, 0, 20);
    test_random("front_random_seed2_hold", 2, 3000, 5, 40, 1, 60);
    test_random("front_random_seed3_commits", 3, 2000, 0, 90, 0, 10);
    test_culls();
    test_store_full();
    test_reset_mid_traffic();
    test_store_ecc();
    test_table_votes();
    test_rate();

    begin
      int unsigned start_errors;
      start_errors = errors;
      $display("info: %0d fast clears run", clears_run);
      check(clears_run > 20, "too few fast clears run");
      finish_test("front_fast_clears", start_errors);
    end
    $display("info: %0d checks, %0d errors, %0d items accepted", checks, errors, items_accepted);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "wz_tile_front_tb failed");
    end
    $finish;
  end

endmodule
