// =============================================================================
// wz_dc_tb.sv : Depth cache unit testbench
// =============================================================================

module wz_dc_tb;

  import wz_pkg::*;
  import wz_dc_tb_pkg::*;

  parameter int unsigned DCACHE_KB = 64;
  parameter int unsigned MSAA_MAX = 8;
  parameter int unsigned QUADS_IN_FLIGHT = 512;

  localparam int unsigned BankRows = DCACHE_KB * 1024 / 512;

  // ===========================================================================
  // Clock, reset and DUT ports
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic                                                front_cache_desc_valid;
  logic                                                cache_front_desc_ready;
  wz_desc_t                                            front_cache_desc;
  logic                                                front_cache_desc_direct;
  logic                                                front_cache_peek_valid;
  wz_tile_ref_t                                        front_cache_peek;
  wz_surface_t     [  SURFACES-1:0]                    front_all_surface;
  logic                                                cache_order_alloc_valid;
  logic                                                order_cache_alloc_ready;
  wz_desc_t                                            cache_order_alloc_desc;
  logic            [     TAG_W-1:0]                    order_cache_alloc_tag;
  logic            [     LANES-1:0]                    cache_split_head_valid;
  wz_grant_t       [     LANES-1:0]                    cache_split_head;
  logic            [     LANES-1:0]                    split_cache_head_pop;
  logic                                                split_cache_miss_done_valid;
  logic            [CACHE_ENTRY_W-1:0]                 split_cache_miss_done_entry;
  logic                                                split_cache_hit_done_valid;
  logic            [CACHE_ENTRY_W-1:0]                 split_cache_hit_done_entry;

  logic            [     LANES-1:0]                    early_cache_rd_valid;
  wz_line_rd_req_t [     LANES-1:0]                    early_cache_rd_req;
  logic            [     LANES-1:0]                    cache_early_rd_ready;
  logic            [     LANES-1:0]                    cache_early_rd_rsp_valid;
  wz_line_rd_rsp_t [     LANES-1:0]                    cache_early_rd_rsp;
  logic            [     LANES-1:0]                    early_cache_wr_valid;
  wz_line_wr_req_t [     LANES-1:0]                    early_cache_wr_req;
  logic            [     LANES-1:0]                    cache_early_wr_ready;
  logic            [     LANES-1:0]                    cache_early_yield_valid;
  wz_line_addr_t   [     LANES-1:0]                    cache_early_yield_addr;
  logic            [     LANES-1:0]                    late_cache_rd_valid;
  wz_line_rd_req_t [     LANES-1:0]                    late_cache_rd_req;
  logic            [     LANES-1:0]                    cache_late_rd_ready;
  logic            [     LANES-1:0]                    cache_late_rd_rsp_valid;
  wz_line_rd_rsp_t [     LANES-1:0]                    cache_late_rd_rsp;
  logic            [     LANES-1:0]                    late_cache_wr_valid;
  wz_line_wr_req_t [     LANES-1:0]                    late_cache_wr_req;
  logic            [     LANES-1:0]                    cache_late_wr_ready;
  logic            [     LANES-1:0]                    early_cache_unpin_valid;
  logic            [     LANES-1:0][CACHE_ENTRY_W-1:0] early_cache_unpin_entry;
  logic            [     LANES-1:0]                    late_cache_unpin_valid;
  logic            [     LANES-1:0][CACHE_ENTRY_W-1:0] late_cache_unpin_entry;
  logic                                                cache_ttab_lookup_valid;
  logic                                                ttab_cache_lookup_ready;
  wz_ttab_lookup_t                                     cache_ttab_lookup;
  logic                                                ttab_cache_state_valid;
  wz_ttab_state_t                                      ttab_cache_state;
  logic                                                cache_ttab_update_valid;
  logic                                                ttab_cache_update_ready;
  wz_ttab_update_t                                     cache_ttab_update;
  logic                                                cache_mem_rd_valid;
  logic                                                mem_cache_rd_ready;
  wz_mem_req_t                                         cache_mem_rd_req;
  logic                                                mem_cache_rdata_valid;
  wz_mem_rdata_t                                       mem_cache_rdata;
  logic                                                cache_mem_wr_valid;
  logic                                                mem_cache_wr_ready;
  wz_mem_req_t                                         cache_mem_wr_req;
  logic                                                cache_mem_wdata_valid;
  logic                                                mem_cache_wdata_ready;
  wz_mem_wdata_t                                       cache_mem_wdata;
  logic                                                mem_cache_wresp_valid;
  wz_mem_wresp_t                                       mem_cache_wresp;
  logic                                                cache_hiz_report_valid;
  logic                                                hiz_cache_report_ready;
  wz_hiz_report_t                                      cache_hiz_report;
  logic                                                cache_hiz_poison_valid;
  logic                                                hiz_cache_poison_ready;
  wz_hiz_poison_t                                      cache_hiz_poison;
  logic                                                ctrl_cache_flush_req;
  logic                                                ctrl_cache_flush_inval;
  logic                                                cache_ctrl_flush_done;
  logic                                                front_cache_clear_valid;
  logic                                                cache_front_clear_ready;
  wz_clear_cmd_t                                       front_cache_clear;
  logic                                                cache_front_clear_done;
  logic                                                front_cache_surf_inval_valid;
  logic            [SURF_IDX_W-1:0]                    front_cache_surf_inval_idx;
  logic                                                cache_front_surf_inval_done;
  logic                                                cache_ctrl_fault_valid;
  logic                                                ctrl_cache_fault_ready;
  wz_fault_rec_t                                       cache_ctrl_fault;
  logic            [CORRECTED_W-1:0]                   cache_ctrl_ecc_corrected;
  logic                                                cache_ctrl_tile_filled;
  logic                                                cache_ctrl_tile_written;
  logic                                                cache_ctrl_dirty_parity;
  logic                                                cache_ctrl_idle;
  logic            [ HIZ_SEQ_W-1:0]                    hiz_cache_writer_count;

  // The count HiZ would show: the number that its next writer takes
  assign hiz_cache_writer_count = HIZ_SEQ_W'(u_stage.writer_count + 1);

  // The stage model takes a packet whole, so a miss packet is done when it is popped
  assign split_cache_miss_done_valid = split_cache_head_pop[1] && cache_split_head[1].entry_counted;
  assign split_cache_miss_done_entry = cache_split_head[1].cache_entry;
  assign split_cache_hit_done_valid  = split_cache_head_pop[0] && cache_split_head[0].entry_counted;
  assign split_cache_hit_done_entry  = cache_split_head[0].cache_entry;

  wz_depth_cache #(
      .MSAA_MAX       (MSAA_MAX),
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT),
      .DCACHE_KB      (DCACHE_KB)
  ) u_dut (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .front_cache_desc_valid      (front_cache_desc_valid),
      .cache_front_desc_ready      (cache_front_desc_ready),
      .front_cache_desc            (front_cache_desc),
      .front_cache_desc_direct     (front_cache_desc_direct),
      .front_cache_peek_valid      (front_cache_peek_valid),
      .front_cache_peek            (front_cache_peek),
      .hiz_cache_writer_count      (hiz_cache_writer_count),
      .front_all_surface           (front_all_surface),
      .cache_order_alloc_valid     (cache_order_alloc_valid),
      .order_cache_alloc_ready     (order_cache_alloc_ready),
      .cache_order_alloc_desc      (cache_order_alloc_desc),
      .order_cache_alloc_tag       (order_cache_alloc_tag),
      .cache_split_head_valid      (cache_split_head_valid),
      .cache_split_head            (cache_split_head),
      .split_cache_head_pop        (split_cache_head_pop),
      .split_cache_miss_done_valid (split_cache_miss_done_valid),
      .split_cache_miss_done_entry (split_cache_miss_done_entry),
      .split_cache_hit_done_valid  (split_cache_hit_done_valid),
      .split_cache_hit_done_entry  (split_cache_hit_done_entry),
      .early_cache_rd_valid        (early_cache_rd_valid),
      .early_cache_rd_req          (early_cache_rd_req),
      .cache_early_rd_ready        (cache_early_rd_ready),
      .cache_early_rd_rsp_valid    (cache_early_rd_rsp_valid),
      .cache_early_rd_rsp          (cache_early_rd_rsp),
      .early_cache_wr_valid        (early_cache_wr_valid),
      .early_cache_wr_req          (early_cache_wr_req),
      .cache_early_wr_ready        (cache_early_wr_ready),
      .cache_early_yield_valid     (cache_early_yield_valid),
      .cache_early_yield_addr      (cache_early_yield_addr),
      .late_cache_rd_valid         (late_cache_rd_valid),
      .late_cache_rd_req           (late_cache_rd_req),
      .cache_late_rd_ready         (cache_late_rd_ready),
      .cache_late_rd_rsp_valid     (cache_late_rd_rsp_valid),
      .cache_late_rd_rsp           (cache_late_rd_rsp),
      .late_cache_wr_valid         (late_cache_wr_valid),
      .late_cache_wr_req           (late_cache_wr_req),
      .cache_late_wr_ready         (cache_late_wr_ready),
      .early_cache_unpin_valid     (early_cache_unpin_valid),
      .early_cache_unpin_entry     (early_cache_unpin_entry),
      .late_cache_unpin_valid      (late_cache_unpin_valid),
      .late_cache_unpin_entry      (late_cache_unpin_entry),
      .cache_ttab_lookup_valid     (cache_ttab_lookup_valid),
      .ttab_cache_lookup_ready     (ttab_cache_lookup_ready),
      .cache_ttab_lookup           (cache_ttab_lookup),
      .ttab_cache_state_valid      (ttab_cache_state_valid),
      .ttab_cache_state            (ttab_cache_state),
      .cache_ttab_update_valid     (cache_ttab_update_valid),
      .ttab_cache_update_ready     (ttab_cache_update_ready),
      .cache_ttab_update           (cache_ttab_update),
      .cache_mem_rd_valid          (cache_mem_rd_valid),
      .mem_cache_rd_ready          (mem_cache_rd_ready),
      .cache_mem_rd_req            (cache_mem_rd_req),
      .mem_cache_rdata_valid       (mem_cache_rdata_valid),
      .mem_cache_rdata             (mem_cache_rdata),
      .cache_mem_wr_valid          (cache_mem_wr_valid),
      .mem_cache_wr_ready          (mem_cache_wr_ready),
      .cache_mem_wr_req            (cache_mem_wr_req),
      .cache_mem_wdata_valid       (cache_mem_wdata_valid),
      .mem_cache_wdata_ready       (mem_cache_wdata_ready),
      .cache_mem_wdata             (cache_mem_wdata),
      .mem_cache_wresp_valid       (mem_cache_wresp_valid),
      .mem_cache_wresp             (mem_cache_wresp),
      .cache_hiz_report_valid      (cache_hiz_report_valid),
      .hiz_cache_report_ready      (hiz_cache_report_ready),
      .cache_hiz_report            (cache_hiz_report),
      .cache_hiz_poison_valid      (cache_hiz_poison_valid),
      .hiz_cache_poison_ready      (hiz_cache_poison_ready),
      .cache_hiz_poison            (cache_hiz_poison),
      // The data stage model has no packet store, so the split never sends a poison event.
      // An open port would leave reset as a random constant that poisons one entry.
      .split_cache_poison_valid    (1'b0),
      .split_cache_poison_entry    ('0),
      .ctrl_cache_flush_req        (ctrl_cache_flush_req),
      .ctrl_cache_flush_inval      (ctrl_cache_flush_inval),
      .cache_ctrl_flush_done       (cache_ctrl_flush_done),
      .front_cache_clear_valid     (front_cache_clear_valid),
      .cache_front_clear_ready     (cache_front_clear_ready),
      .front_cache_clear           (front_cache_clear),
      .cache_front_clear_done      (cache_front_clear_done),
      .front_cache_surf_inval_valid(front_cache_surf_inval_valid),
      .front_cache_surf_inval_idx  (front_cache_surf_inval_idx),
      .cache_front_surf_inval_done (cache_front_surf_inval_done),
      .cache_ctrl_fault_valid      (cache_ctrl_fault_valid),
      .ctrl_cache_fault_ready      (ctrl_cache_fault_ready),
      .cache_ctrl_fault            (cache_ctrl_fault),
      .cache_ctrl_ecc_corrected    (cache_ctrl_ecc_corrected),
      .cache_ctrl_tile_filled      (cache_ctrl_tile_filled),
      .cache_ctrl_tile_written     (cache_ctrl_tile_written),
      .cache_ctrl_dirty_parity     (cache_ctrl_dirty_parity),
      .cache_ctrl_idle             (cache_ctrl_idle)
  );

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  string       test_name;
  int unsigned codec_pct;
  int unsigned codec_tiles            [longint];
  int unsigned good_blocks            [longint];
  bit          gen_enable;
  int unsigned seed;
  int unsigned cycles;
  int unsigned tiles_per_surface;
  int unsigned ready_pct;
  int unsigned latency_max;
  int unsigned error_pct;
  int unsigned cleared_pct;
  int unsigned single_inject;
  int unsigned double_inject;
  int unsigned resets;
  bit          do_inval;
  bit          do_clear;
  bit          do_abort;
  bit          do_seqwrap;
  bit          do_protect;
  bit          queue_no_tile;
  bit          do_queue_flip;
  bit          do_wait_poison;
  bit          hiz_coupled;
  int          single_surface;
  bit          do_dirty_flip;
  bit          do_enc_first;
  int unsigned clear_tiles            [longint];
  bit          expect_faults;
  bit          expect_evictions;

  int unsigned wresp_latency;
  int unsigned wresp_error_pct;
  int unsigned writes_outstanding_min;
  int unsigned packets_popped_min;
  int unsigned writes_outstanding_max;
  int unsigned beats_dropped;
  int unsigned mem_errors;
  int unsigned mem_reads;
  int unsigned mem_writes;
  int unsigned ttab_errors;
  int unsigned ttab_lookups;
  int unsigned ttab_updates;

  wz_dc_tb_mem u_mem (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ready_pct             (ready_pct),
      .latency_max           (latency_max),
      .error_pct             (error_pct),
      .wresp_latency         (wresp_latency),
      .wresp_error_pct       (wresp_error_pct),
      .cache_mem_rd_valid    (cache_mem_rd_valid),
      .mem_cache_rd_ready    (mem_cache_rd_ready),
      .cache_mem_rd_req      (cache_mem_rd_req),
      .mem_cache_rdata_valid (mem_cache_rdata_valid),
      .mem_cache_rdata       (mem_cache_rdata),
      .cache_mem_wr_valid    (cache_mem_wr_valid),
      .mem_cache_wr_ready    (mem_cache_wr_ready),
      .cache_mem_wr_req      (cache_mem_wr_req),
      .cache_mem_wdata_valid (cache_mem_wdata_valid),
      .mem_cache_wdata_ready (mem_cache_wdata_ready),
      .cache_mem_wdata       (cache_mem_wdata),
      .mem_cache_wresp_valid (mem_cache_wresp_valid),
      .mem_cache_wresp       (mem_cache_wresp),
      .mem_errors            (mem_errors),
      .mem_reads             (mem_reads),
      .mem_writes            (mem_writes),
      .writes_outstanding_max(writes_outstanding_max),
      .beats_dropped         (beats_dropped)
  );

  wz_dc_tb_ttab u_ttab (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ready_pct              (ready_pct),
      .latency_max            (8),
      .cache_ttab_lookup_valid(cache_ttab_lookup_valid),
      .ttab_cache_lookup_ready(ttab_cache_lookup_ready),
      .cache_ttab_lookup      (cache_ttab_lookup),
      .ttab_cache_state_valid (ttab_cache_state_valid),
      .ttab_cache_state       (ttab_cache_state),
      .cache_ttab_update_valid(cache_ttab_update_valid),
      .ttab_cache_update_ready(ttab_cache_update_ready),
      .cache_ttab_update      (cache_ttab_update),
      .ttab_errors            (ttab_errors),
      .ttab_lookups           (ttab_lookups),
      .ttab_updates           (ttab_updates)
  );

  // ===========================================================================
  // Compressed blocks, read by the format rules of the interface specification
  // ===========================================================================

  localparam int unsigned BlockHeaderMax = 32 * 64;

  function automatic int unsigned sample_offset(input int unsigned count, input int unsigned s, input bit along_y);
    int unsigned pos_x8[8] = '{9, 7, 13, 5, 3, 1, 11, 15};
    int unsigned pos_y8[8] = '{5, 11, 9, 3, 13, 7, 15, 1};
    int unsigned pos_x4[4] = '{6, 14, 2, 10};
    int unsigned pos_y4[4] = '{2, 6, 10, 14};
    case (count)
      1: return 8;
      2: return (s == 0) ? 12 : 4;
      4: return along_y ? pos_y4[s] : pos_x4[s];
      default: return along_y ? pos_y8[s] : pos_x8[s];
    endcase
  endfunction

  function automatic int unsigned block_beats(input wz_surface_t surf, input wz_tile_state_e state);
    int unsigned raw;
    raw = ((surf.format == FMT_D16) ? 4 : 8) * samples(surf.samples_log2);
    return (state == TSTATE_C41) ? raw / 4 : raw / 2;
  endfunction

  function automatic int unsigned block_field_w(input wz_surface_t surf, input wz_tile_state_e state);
    if (surf.format == FMT_D16) return (state == TSTATE_C41) ? 3 : 6;
    return (state == TSTATE_C41) ? 6 : 12;
  endfunction

  function automatic longint signed_field(input logic [BlockHeaderMax-1:0] header, input int unsigned pos,
                                          input int unsigned width);
    longint value;
    value = 0;
    for (int unsigned i = 0; i < width; i++) value[i] = header[pos+i];
    if (header[pos+width-1]) value = value - (longint'(1) << width);
    return value;
  endfunction

  // Plane k of a header: base, gx, gy
  function automatic void block_plane(input wz_format_e format, input logic [BlockHeaderMax-1:0] header,
                                      input int unsigned k, output longint base, output longint gx,
                                      output longint gy);
    int unsigned base_w;
    int unsigned slope_w;
    int unsigned pos;
    base_w  = (format == FMT_D16) ? 26 : 41;
    slope_w = (format == FMT_D16) ? 18 : 33;
    pos     = ((format == FMT_D16) ? 2 : 10) + k * (base_w + 2 * slope_w);
    base    = signed_field(header, pos, base_w);
    gx      = signed_field(header, pos + base_w, slope_w);
    gy      = signed_field(header, pos + base_w + slope_w, slope_w);
  endfunction

  function automatic logic [BlockHeaderMax-1:0] block_header(input tile_id_t t, input int unsigned beats);
    logic [BlockHeaderMax-1:0] header;
    header = '0;
    for (int unsigned b = 0; b < beats; b++) begin
      header[b*64+:64] = u_mem.read_beat(t.surface, OBJ_DEPTH, t.tile_x, t.tile_y, b) >> 192;
    end
    return header;
  endfunction

  // Decoded value of sample n, and whether the sample breaks a rule
  function automatic longint block_sample(input tile_id_t t, input wz_tile_state_e state,
                                          input logic [BlockHeaderMax-1:0] header, input int unsigned n,
                                          output bit bad);
    wz_surface_t surf;
    int unsigned f;
    int unsigned per_beat;
    int unsigned count;
    int unsigned pixel;
    int unsigned s;
    int unsigned x;
    int unsigned y;
    logic [AXI_DATA_W-1:0] beat;
    logic [11:0] field;
    int unsigned res_w;
    longint r;
    bit select;
    longint base;
    longint gx;
    longint gy;
    longint value;
    longint largest;
    surf     = front_all_surface[t.surface];
    f        = block_field_w(surf, state);
    per_beat = 192 / f;
    count    = samples(surf.samples_log2);
    beat     = u_mem.read_beat(t.surface, OBJ_DEPTH, t.tile_x, t.tile_y, n / per_beat);
    field    = 12'(beat >> (f * (n % per_beat))) & 12'((1 << f) - 1);
    if (state == TSTATE_C41) begin
      res_w  = f;
      select = 1'b0;
      r      = longint'(field);
    end else begin
      res_w  = f - 1;
      select = field[0];
      r      = longint'(field >> 1);
    end
    if (r >= (longint'(1) << (res_w - 1))) r = r - (longint'(1) << res_w);
    pixel = n / count;
    s     = n % count;
    x     = 16 * ((pixel & 1) | ((pixel >> 1) & 2) | ((pixel >> 2) & 4)) + sample_offset(count, s, 1'b0);
    y     = 16 * (((pixel >> 1) & 1) | ((pixel >> 2) & 2) | ((pixel >> 3) & 4)) + sample_offset(count, s, 1'b1);
    block_plane(surf.format, header, select, base, gx, gy);
    value   = ((base + gx * x + gy * y) >>> 6) + r;
    largest = (surf.format == FMT_D16) ? 64'hFFFF : (surf.format == FMT_D24S8) ? 64'hFF_FFFF : 64'h3F80_0000;
    bad     = (r == -(longint'(1) << (res_w - 1))) || (select && header[1:0] == 2'd1) || value < 0 ||
        value > largest;
    return value;
  endfunction

  // Every rule of a block that the decoder's checker applies, beat count aside
  function automatic bit block_well_formed(input tile_id_t t, input wz_tile_state_e state);
    wz_surface_t surf;
    logic [BlockHeaderMax-1:0] header;
    int unsigned beats;
    int unsigned used;
    bit bad;
    surf   = front_all_surface[t.surface];
    beats  = block_beats(surf, state);
    header = block_header(t, beats);
    if (header[1:0] == 2'd0 || header[1:0] == 2'd3 || (state == TSTATE_C41 && header[1:0] == 2'd2)) return 1'b0;
    if (surf.format == FMT_D16) used = (state == TSTATE_C41 || header[1:0] == 2'd1) ? 64 : 126;
    else used = (state == TSTATE_C41 || header[1:0] == 2'd1) ? 117 : 224;
    for (int unsigned i = used; i < beats * 64; i++) begin
      if (header[i]) return 1'b0;
    end
    for (int unsigned n = 0; n < 64 * samples(surf.samples_log2); n++) begin
      void'(block_sample(t, state, header, n, bad));
      if (bad) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Raw line of a compressed tile, depth plane or stencil plane
  function automatic logic [LINE_W-1:0] block_line(input tile_id_t t, input wz_tile_state_e state,
                                                   input logic plane, input int unsigned line);
    wz_surface_t surf;
    logic [BlockHeaderMax-1:0] header;
    logic [LINE_W-1:0] value;
    logic [7:0] stencil;
    bit bad;
    surf    = front_all_surface[t.surface];
    header  = block_header(t, block_beats(surf, state));
    stencil = header[9:2];
    if (plane) return {(LINE_W / 8) {stencil}};
    if (surf.format == FMT_D16) begin
      for (int unsigned i = 0; i < 32; i++) begin
        value[i*16+:16] = 16'(block_sample(t, state, header, 32 * line + i, bad));
      end
    end else begin
      for (int unsigned i = 0; i < 16; i++) begin
        logic [31:0] word;
        word = 32'(block_sample(t, state, header, 16 * line + i, bad));
        value[i*32+:32] = (surf.format == FMT_D24S8) ? {word[23:0], stencil} : word;
      end
    end
    return value;
  endfunction

  // A block on one or two planes with residuals in range; a spoiled one holds one reserved residual
  task automatic write_block(input tile_id_t t, input wz_tile_state_e state, input bit spoil);
    wz_surface_t surf;
    logic [BlockHeaderMax-1:0] header;
    int unsigned beats;
    int unsigned f;
    int unsigned res_w;
    int unsigned per_beat;
    int unsigned base_w;
    int unsigned slope_w;
    int unsigned planes;
    int unsigned spoiled;
    longint largest;
    logic [AXI_DATA_W-1:0] data[32];
    surf     = front_all_surface[t.surface];
    beats    = block_beats(surf, state);
    f        = block_field_w(surf, state);
    res_w    = (state == TSTATE_C41) ? f : f - 1;
    per_beat = 192 / f;
    base_w   = (surf.format == FMT_D16) ? 26 : 41;
    slope_w  = (surf.format == FMT_D16) ? 18 : 33;
    largest  = (surf.format == FMT_D16) ? 64'hFFFF : (surf.format == FMT_D24S8) ? 64'hFF_FFFF : 64'h3F80_0000;
    planes   = (state == TSTATE_C21 && chance(70)) ? 2 : 1;
    header   = '0;
    header[1:0] = 2'(planes);
    if (surf.format != FMT_D16) header[9:2] = 8'(rand32());
    for (int unsigned k = 0; k < planes; k++) begin
      longint base;
      longint gx;
      longint gy;
      int unsigned pos;
      pos  = ((surf.format == FMT_D16) ? 2 : 10) + k * (base_w + 2 * slope_w);
      base = 64 * (largest / 4 + longint'(rand32()) % (largest / 2)) + 32;
      gx   = longint'(rand32() % 2048) - 1024;
      gy   = longint'(rand32() % 2048) - 1024;
      for (int unsigned i = 0; i < base_w; i++) header[pos+i] = base[i];
      for (int unsigned i = 0; i < slope_w; i++) header[pos+base_w+i] = gx[i];
      for (int unsigned i = 0; i < slope_w; i++) header[pos+base_w+slope_w+i] = gy[i];
    end
    spoiled = rand32() % (64 * samples(surf.samples_log2));
    for (int unsigned b = 0; b < beats; b++) data[b] = {header[b*64+:64], 192'(0)};
    for (int unsigned n = 0; n < 64 * samples(surf.samples_log2); n++) begin
      longint limit;
      longint r;
      logic [11:0] field;
      limit = (longint'(1) << (res_w - 1)) - 1;
      r     = longint'(rand32() % (2 * limit + 1)) - limit;
      if (spoil && n == spoiled) r = -(limit + 1);
      field = 12'(r);
      if (state == TSTATE_C21) field = {field[10:0], 1'b0} | 12'((planes == 2) ? rand32() % 2 : 0);
      field = field & 12'((1 << f) - 1);
      data[n/per_beat] |= AXI_DATA_W'(field) << (f * (n % per_beat));
    end
    for (int unsigned b = 0; b < beats; b++) begin
      u_mem.mem[u_mem.beat_key(t.surface, OBJ_DEPTH, t.tile_x, t.tile_y, b)] = data[b];
    end
  endtask

  // A well-formed block is never rejected
  always @(posedge clk) begin
    if (rst_n && cache_ctrl_fault_valid && ctrl_cache_fault_ready && cache_ctrl_fault.cause == FAULT_CODEC_REJECT) begin
      tile_id_t t;
      t.surface = cache_ctrl_fault.surface;
      t.tile_x  = cache_ctrl_fault.tile_x;
      t.tile_y  = cache_ctrl_fault.tile_y;
      if (good_blocks.exists(tkey(t))) begin
        fail($sformatf("well-formed block of tile (%0d,%0d,%0d) was rejected", t.surface, t.tile_x, t.tile_y));
      end
    end
  end

  // Line contents as a fill from memory would deliver them now
  function automatic logic [LINE_W-1:0] memory_line(input tile_id_t t, input logic plane, input int unsigned line);
    logic [LINE_W-1:0] value;
    wz_surface_t surf;
    surf = front_all_surface[t.surface];
    if (u_ttab.get_state(t.surface, t.tile_x, t.tile_y) == TSTATE_CLEARED) begin
      for (int unsigned i = 0; i < LINE_W / 8; i++) begin
        if (plane) begin
          value[i*8+:8] = surf.clear_stencil;
        end else if (surf.format == FMT_D16) begin
          value[i*8+:8] = surf.clear_depth[(i%2)*8+:8];
        end else if (surf.format == FMT_D24S8) begin
          value[i*8+:8] = (i % 4 == 0) ? surf.clear_stencil : surf.clear_depth[(i%4-1)*8+:8];
        end else begin
          value[i*8+:8] = surf.clear_depth[(i%4)*8+:8];
        end
      end
    end else if (u_ttab.get_state(t.surface, t.tile_x, t.tile_y) != TSTATE_RAW) begin
      value = block_line(t, u_ttab.get_state(t.surface, t.tile_x, t.tile_y), plane, line);
    end else begin
      logic [1:0] obj;
      obj = plane ? OBJ_STENCIL : OBJ_DEPTH;
      value[AXI_DATA_W-1:0] = u_mem.read_beat(t.surface, obj, t.tile_x, t.tile_y, 2 * line);
      value[LINE_W-1:AXI_DATA_W] = u_mem.read_beat(t.surface, obj, t.tile_x, t.tile_y, 2 * line + 1);
    end
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] expected_line(input tile_id_t t, input logic plane, input int unsigned line);
    longint key;
    key = line_key(t, plane, line);
    return golden.exists(key) ? golden[key] : memory_line(t, plane, line);
  endfunction


  // ===========================================================================
  // Descriptor source and data stage
  // ===========================================================================

  wz_dc_tb_stage #(
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT)
  ) u_stage (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .front_all_surface       (front_all_surface),
      .gen_enable              (gen_enable),
      .ready_pct               (ready_pct),
      .expect_faults           (expect_faults),
      .hiz_marks               (hiz_coupled),
      .hiz_take_valid          (cache_hiz_poison_valid && hiz_cache_poison_ready),
      .hiz_take_tile           (cache_hiz_poison.tile),
      .front_cache_desc_valid  (front_cache_desc_valid),
      .cache_front_desc_ready  (cache_front_desc_ready),
      .front_cache_desc        (front_cache_desc),
      .front_cache_desc_direct (front_cache_desc_direct),
      .front_cache_peek_valid  (front_cache_peek_valid),
      .front_cache_peek        (front_cache_peek),
      .cache_order_alloc_valid (cache_order_alloc_valid),
      .order_cache_alloc_ready (order_cache_alloc_ready),
      .cache_order_alloc_desc  (cache_order_alloc_desc),
      .order_cache_alloc_tag   (order_cache_alloc_tag),
      .cache_split_head_valid  (cache_split_head_valid),
      .cache_split_head        (cache_split_head),
      .split_cache_head_pop    (split_cache_head_pop),
      .early_cache_rd_valid    (early_cache_rd_valid),
      .early_cache_rd_req      (early_cache_rd_req),
      .cache_early_rd_ready    (cache_early_rd_ready),
      .cache_early_rd_rsp_valid(cache_early_rd_rsp_valid),
      .cache_early_rd_rsp      (cache_early_rd_rsp),
      .early_cache_wr_valid    (early_cache_wr_valid),
      .early_cache_wr_req      (early_cache_wr_req),
      .cache_early_wr_ready    (cache_early_wr_ready),
      .late_cache_rd_valid     (late_cache_rd_valid),
      .late_cache_rd_req       (late_cache_rd_req),
      .cache_late_rd_ready     (cache_late_rd_ready),
      .cache_late_rd_rsp_valid (cache_late_rd_rsp_valid),
      .cache_late_rd_rsp       (cache_late_rd_rsp),
      .late_cache_wr_valid     (late_cache_wr_valid),
      .late_cache_wr_req       (late_cache_wr_req),
      .cache_late_wr_ready     (cache_late_wr_ready),
      .early_cache_unpin_valid (early_cache_unpin_valid),
      .early_cache_unpin_entry (early_cache_unpin_entry),
      .late_cache_unpin_valid  (late_cache_unpin_valid),
      .late_cache_unpin_entry  (late_cache_unpin_entry),
      .cache_ctrl_fault_valid  (cache_ctrl_fault_valid),
      .ctrl_cache_fault_ready  (ctrl_cache_fault_ready),
      .cache_ctrl_fault        (cache_ctrl_fault),
      .cache_ctrl_ecc_corrected(cache_ctrl_ecc_corrected)
  );

  // ===========================================================================
  // HiZ port model: range reports and poison requests
  // ===========================================================================

  localparam int unsigned SeqSpace = 1 << HIZ_SEQ_W;

  int unsigned hiz_poisoned   [longint];
  int unsigned reports_exact;
  int unsigned reports_running;
  int unsigned reports_unchecked;
  int unsigned reports_by_tile[longint];
  int unsigned poison_requests;

  // Floor and ceiling codes of every depth sample of the tile, as the specification maps them
  task automatic expected_range(input tile_id_t t, output logic [15:0] lo, output logic [15:0] hi);
    wz_surface_t surf;
    int unsigned lines;
    int unsigned depth_bytes;
    surf = front_all_surface[t.surface];
    depth_bytes = 64 * samples(surf.samples_log2) * bytes_per_sample(surf.format);
    lines = (depth_bytes < LINE_BYTES) ? 1 : depth_bytes / LINE_BYTES;
    lo = 16'hFFFF;
    hi = 16'h0000;
    for (int unsigned l = 0; l < lines; l++) begin
      logic [LINE_W-1:0] line;
      line = expected_line(t, 1'b0, l);
      for (int unsigned w = 0; w < LINE_W / 32; w++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          logic [15:0] code;
          logic low_nonzero;
          logic [31:0] word;
          word = line[w*32+:32];
          if (surf.format == FMT_D16) begin
            code = h ? word[31:16] : word[15:0];
            low_nonzero = 1'b0;
          end else if (surf.format == FMT_D24S8) begin
            code = word[31:16];
            low_nonzero = word[15:8] != 0;
          end else begin
            code = word[29:14];
            low_nonzero = word[13:0] != 0;
          end
          if (((code > 16'hFFFE) ? 16'hFFFE : code) < lo) lo = (code > 16'hFFFE) ? 16'hFFFE : code;
          if (((low_nonzero && code != 16'hFFFF) ? code + 1 : code) > hi)
            hi = (low_nonzero && code != 16'hFFFF) ? code + 1 : code;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      hiz_cache_report_ready <= 1'b0;
      hiz_cache_poison_ready <= 1'b0;
    end else begin
      // Reports are taken at once, so the tile has not changed when the check runs
      hiz_cache_report_ready <= 1'b1;
      // A coupled HiZ takes a poison request only while its descriptor output moves, the
      // strictest order a HiZ can impose on the depth cache
      hiz_cache_poison_ready <= chance(ready_pct) &&
          !(hiz_coupled && front_cache_desc_valid && !cache_front_desc_ready);
      if (cache_hiz_report_valid && hiz_cache_report_ready) begin
        tile_id_t t;
        int unsigned age;
        logic [15:0] lo;
        logic [15:0] hi;
        t.surface = cache_hiz_report.tile.surface;
        t.tile_x  = cache_hiz_report.tile.tile_x;
        t.tile_y  = cache_hiz_report.tile.tile_y;
        if (reports_by_tile.exists(tkey(t))) reports_by_tile[tkey(t)]++;
        else reports_by_tile[tkey(t)] = 1;
        if (cache_hiz_report.exact) reports_exact++;
        else reports_running++;
        age = (u_stage.writer_count - int'(cache_hiz_report.seq)) % SeqSpace;
        if (age >= SeqSpace / 2 + 16) begin
          fail($sformatf(
               "report for tile (%0d,%0d,%0d) carries writer %0d, %0d behind the count",
               t.surface,
               t.tile_x,
               t.tile_y,
               cache_hiz_report.seq,
               age
               ));
        end
        if (!u_stage.seq_sent.exists(tkey(t)) || !u_stage.seq_sent[tkey(t)].exists(int'(cache_hiz_report.seq))) begin
          fail($sformatf(
               "report for tile (%0d,%0d,%0d) carries writer %0d, never sent to the tile",
               t.surface,
               t.tile_x,
               t.tile_y,
               cache_hiz_report.seq
               ));
        end
        if (lost.exists(tkey(t)) || tainted.exists(tkey(t))) begin
          reports_unchecked++;
        end else begin
          expected_range(t, lo, hi);
          if (cache_hiz_report.exact && (cache_hiz_report.range_lo != lo || cache_hiz_report.range_hi != hi)) begin
            fail($sformatf(
                 "exact report [%h,%h] for tile (%0d,%0d,%0d), expected [%h,%h]",
                 cache_hiz_report.range_lo,
                 cache_hiz_report.range_hi,
                 t.surface,
                 t.tile_x,
                 t.tile_y,
                 lo,
                 hi
                 ));
          end
          if (!cache_hiz_report.exact && (cache_hiz_report.range_lo > lo || cache_hiz_report.range_hi < hi)) begin
            fail($sformatf(
                 "running report [%h,%h] for tile (%0d,%0d,%0d) does not hold [%h,%h]",
                 cache_hiz_report.range_lo,
                 cache_hiz_report.range_hi,
                 t.surface,
                 t.tile_x,
                 t.tile_y,
                 lo,
                 hi
                 ));
          end
        end
      end
      // A tile that HiZ has marked poisoned is never filled again
      if (hiz_coupled && u_dut.u_tags.tags_miss_alloc_valid) begin
        tile_id_t t;
        t.surface = u_dut.u_tags.tags_miss_alloc.surface;
        t.tile_x  = u_dut.u_tags.tags_miss_alloc.tile_x;
        t.tile_y  = u_dut.u_tags.tags_miss_alloc.tile_y;
        if (u_stage.marked_since.exists(tkey(t)) && u_stage.marked_since[tkey(t)] < cycle - 1) begin
          fail($sformatf("fill of tile (%0d,%0d,%0d), which HiZ marked poisoned at cycle %0d", t.surface, t.tile_x,
                         t.tile_y, u_stage.marked_since[tkey(t)]));
        end
      end
      if (cache_hiz_poison_valid && hiz_cache_poison_ready) begin
        tile_id_t t;
        t.surface = cache_hiz_poison.tile.surface;
        t.tile_x = cache_hiz_poison.tile.tile_x;
        t.tile_y = cache_hiz_poison.tile.tile_y;
        hiz_poisoned[tkey(t)] = 1;
        poison_requests++;
      end
    end
  end

  // ===========================================================================
  // Error injection into the banks
  // ===========================================================================

  localparam int unsigned BankWordW = LINE_W + LINE_W / 8;

  int unsigned injected_words[longint];

  task automatic inject(input int unsigned bank, input int unsigned row, input logic [BankWordW-1:0] mask);
    case (bank)
      0: u_dut.u_banks.g_bank[0].u_ram.inject_error(row, mask);
      1: u_dut.u_banks.g_bank[1].u_ram.inject_error(row, mask);
      2: u_dut.u_banks.g_bank[2].u_ram.inject_error(row, mask);
      3: u_dut.u_banks.g_bank[3].u_ram.inject_error(row, mask);
      4: u_dut.u_banks.g_bank[4].u_ram.inject_error(row, mask);
      5: u_dut.u_banks.g_bank[5].u_ram.inject_error(row, mask);
      6: u_dut.u_banks.g_bank[6].u_ram.inject_error(row, mask);
      default: u_dut.u_banks.g_bank[7].u_ram.inject_error(row, mask);
    endcase
  endtask

  // One flipped bit per 64-bit word at most, so a single injection stays correctable
  task automatic inject_single();
    int unsigned bank;
    int unsigned row;
    int unsigned word;
    longint key;
    logic [BankWordW-1:0] mask;
    bank = rand32() % DC_BANKS;
    row  = rand32() % BankRows;
    word = rand32() % (LINE_W / 64);
    key  = longint'({bank[7:0], row[15:0], word[7:0]});
    if (injected_words.exists(key)) begin
      return;
    end
    injected_words[key] = 1;
    mask = '0;
    if (chance(80)) begin
      mask[word*64+rand32()%64] = 1'b1;
    end else begin
      mask[LINE_W+word*8+rand32()%8] = 1'b1;
    end
    inject(bank, row, mask);
  endtask

  // Fill buffer halves take two flips in one 72-bit code word, which SECDED detects and
  // cannot correct, and one requester's unit map copy carries parity
  localparam int unsigned FbHalfW = LINE_W / 2 / 64 * 72;

  task automatic inject_side_arrays();
    int unsigned row;
    int unsigned low;
    row = rand32() % (dc_fill_lines(DCACHE_KB) / 2);
    low = (rand32() % (LINE_W / 2 / 64)) * 72 + rand32() % 71;
    case (rand32() % 4)
      0: u_dut.u_miss.g_fb[0].u_fb.inject_error(row, FbHalfW'(3) << low);
      1: u_dut.u_miss.g_fb[1].u_fb.inject_error(row, FbHalfW'(3) << low);
      2: u_dut.u_miss.g_fb[2].u_fb.inject_error(row, FbHalfW'(3) << low);
      default: u_dut.u_miss.g_fb[3].u_fb.inject_error(row, FbHalfW'(3) << low);
    endcase
    if (chance(30)) begin
      u_dut.u_units.g_copy[7].u_map.inject_error(rand32() % BankRows, 1);
    end
  endtask

  // ===========================================================================
  // Injection into the tags, queues, unit map and write buffer
  // ===========================================================================

  localparam int unsigned Entries = DCACHE_KB * 1024 / 512;

  // Queue word: grant, tile-field code, grant code
  localparam int unsigned QueueTileW = SURF_IDX_W + 2 * TILE_COORD_W + 3 + CACHE_ENTRY_W + 1;
  localparam int unsigned QueueGrantChkLow = $bits(wz_grant_t) + secded_check_w(QueueTileW);
  localparam int unsigned QueueWordW = QueueGrantChkLow + secded_check_w($bits(wz_grant_t));

  int unsigned protect_kind;
  int          queue_flip_ptr[2] = '{-1, -1};
  int          queue_no_tile_row = -1;
  int unsigned protect_done [4];
  int unsigned protect_tiles[longint];
  int unsigned queue_tiles  [longint];

  function automatic tile_id_t key_tile(input logic [25:0] key);
    tile_id_t t;
    t.surface = key[25:24];
    t.tile_x  = key[23:12];
    t.tile_y  = key[11:0];
    return t;
  endfunction

  // The control word of a write-buffer entry and its check bits sit at the bottom of the entry
  localparam int unsigned WbControlCheckW = wz_pkg::secded_check_w($bits(u_dut.u_evict.line_control));
  localparam int unsigned WbControlCodedW = $bits(u_dut.u_evict.line_control) + WbControlCheckW;
  localparam int unsigned WbControlPair   = $bits(u_dut.u_evict.line_control) - 1;
  localparam int unsigned WbControlBad    = $bits(u_dut.u_evict.line_control) - 2;
  localparam int unsigned WbControlLast   = $bits(u_dut.u_evict.line_control) - 3;

  bit          control_length_flips;

  int unsigned control_singles;
  int unsigned control_doubles;
  int unsigned control_double_seen;
  int unsigned control_poison_late;
  int unsigned control_poison_wait;
  int unsigned feed_doubles;
  int unsigned feed_double_seen;
  int unsigned poison_queue_pushes;
  int unsigned poison_queue_direct;
  int unsigned poison_queue_entries;
  int unsigned poison_counted_no_tile;

  // An uncorrectable control word must poison with the write-back cause within 64 cycles
  always @(posedge clk) begin
    if (!rst_n) begin
      control_double_seen <= 0;
      control_poison_late <= 0;
      control_poison_wait <= 0;
      feed_double_seen    <= 0;
      poison_queue_pushes  <= 0;
      poison_queue_direct  <= 0;
      poison_queue_entries <= 0;
      poison_counted_no_tile <= 0;
    end else begin
      if (u_dut.u_queues.pop_entry_poison && !u_dut.u_queues.has_tile[u_dut.u_queues.pop_bad_lane]) begin
        poison_counted_no_tile <= poison_counted_no_tile + 1;
      end
      // Tiles of uncorrectable queue words that hold no entry, sent direct or found in an entry
      if (u_dut.u_queues.pop_tile_poison) begin
        poison_queue_pushes <= poison_queue_pushes + 1;
      end
      if (u_dut.u_queues.queue_hiz_poison_valid && u_dut.u_queues.hiz_queue_poison_ready) begin
        poison_queue_direct <= poison_queue_direct + 1;
      end
      if (u_dut.u_queues.watch_fire) begin
        poison_queue_entries <= poison_queue_entries + 1;
      end
      if (u_dut.u_evict.line_pop && u_dut.u_evict.control_double) begin
        control_double_seen <= control_double_seen + 1;
      end
      if (u_dut.u_evict.feed_pop && u_dut.u_evict.feed_double) begin
        feed_double_seen <= feed_double_seen + 1;
      end
      if (u_dut.u_evict.line_pop && (u_dut.u_evict.control_double || u_dut.u_evict.feed_double) &&
          !u_dut.u_evict.feed_flags_q.word_bad) begin
        control_poison_wait <= 1;
      end else if (control_poison_wait != 0) begin
        if (u_dut.u_evict.evict_tags_poison_valid && u_dut.u_evict.evict_tags_poison_cause == FAULT_WB_ERROR) begin
          control_poison_wait <= 0;
        end else if (control_poison_wait == 64) begin
          control_poison_late <= control_poison_late + 1;
          control_poison_wait <= 0;
        end else begin
          control_poison_wait <= control_poison_wait + 1;
        end
      end
    end
  end

  // One injection per call, cycling through the four arrays; the tile named is read first
  task automatic inject_protect();
    int unsigned e;
    int unsigned row;
    logic [$bits(u_dut.u_evict.line_out)-1:0] line_mask;
    logic [$bits(u_dut.u_evict.feed_out)+$bits(u_dut.u_evict.feed_out_check)-1:0] feed_mask;
    int unsigned  row_bit;
    bit           feed_due;
    e = rand32() % Entries;
    case (protect_kind % 4)
      0: begin
        // A flip in one copy is corrected from the other, so the tile is neither logged nor poisoned
        if (u_dut.u_tags.ent_state_q[e] == 2'd2 && !u_dut.u_tags.ent_poisoned_q[e]) begin
          row = rand32() % 26;
          if (chance(50)) begin
            u_dut.u_tags.ent_key_q[e][row] = !u_dut.u_tags.ent_key_q[e][row];
          end else begin
            u_dut.u_tags.ent_key_copy_q[e][row] = !u_dut.u_tags.ent_key_copy_q[e][row];
          end
          protect_done[0]++;
        end
      end
      1: begin
        if (u_dut.u_queues.u_miss_queue.ram_count_q >= 2 &&
            int'(u_dut.u_queues.u_miss_queue.ram_write_ptr_q) != queue_flip_ptr[1]) begin
          wz_grant_t g;
          wz_grant_t flip;
          queue_flip_ptr[1] = int'(u_dut.u_queues.u_miss_queue.ram_write_ptr_q);
          row = (int'(u_dut.u_queues.u_miss_queue.ram_write_ptr_q) + 127) % 128;
          g = wz_grant_t'(u_dut.u_queues.u_miss_queue.u_ram.peek(row));
          // The newest word of a packet that needs no tile, kept two words away from the head. The
          // word flipped last time is skipped, because flipping it again would restore it.
          if (queue_no_tile) begin
            for (int unsigned k = 1; k + 2 < u_dut.u_queues.u_miss_queue.ram_count_q &&
                 (desc_uses_tile(g.desc) || int'(row) == queue_no_tile_row); k++) begin
              row = (int'(u_dut.u_queues.u_miss_queue.ram_write_ptr_q) + 127 - k) % 128;
              g   = wz_grant_t'(u_dut.u_queues.u_miss_queue.u_ram.peek(row));
            end
            if (int'(row) == queue_no_tile_row) begin
              row = (int'(u_dut.u_queues.u_miss_queue.ram_write_ptr_q) + 127) % 128;
              g   = wz_grant_t'(u_dut.u_queues.u_miss_queue.u_ram.peek(row));
            end
            queue_no_tile_row = int'(row);
          end
          queue_tiles[tkey({g.desc.surface, g.desc.tile_x, g.desc.tile_y})] = 1;
          // The poisoned bit and the first check bit of the grant code: uncorrectable, but the
          // tile code still names the tile and the descriptor is intact
          flip = '0;
          flip.tile_poisoned = 1'b1;
          u_dut.u_queues.u_miss_queue.u_ram.inject_error(
              row, QueueWordW'(flip) | (QueueWordW'(1) << QueueGrantChkLow));
          protect_done[1]++;
        end
      end
      2: begin
        if (u_dut.u_tags.ent_state_q[e] == 2'd2 && !u_dut.u_tags.ent_poisoned_q[e]) begin
          // The free path corrects a word that fails in one copy, so both copies are hit
          u_dut.u_units.u_map_free.inject_error(0, e, 1);
          u_dut.u_units.u_map_free.inject_error(1, e, 1);
          protect_done[2]++;
        end
      end
      default: begin
        // The newest entry in the buffer's RAM has not been read while the RAM holds any entry.
        // The encoder drains the buffer faster than it fills, so the handshake between the two is
        // held shut for a few cycles to let entries queue, on both sides so no transfer is lost.
        // A feed-record flip needs a second dirty tile's record behind the head. The handshake is
        // then opened every fourth cycle, so the engine reaches the next tile while the buffer
        // still holds the last lines of the one before.
        feed_due = control_length_flips && (protect_done[3] % 3 == 2) && (control_doubles % 2 == 1);
        force u_dut.codec_evict_enc_ready = 1'b0;
        force u_dut.u_codec.cache_codec_enc_valid = 1'b0;
        for (int unsigned w = 0; w < (feed_due ? 600 : 40) && (u_dut.u_evict.u_line_fifo.ram_count_q == 0 ||
                                            (control_length_flips && u_dut.u_evict.u_feed_fifo.count_q < 2)); w++) begin
          if (feed_due && w % 4 == 3) begin
            release u_dut.codec_evict_enc_ready;
            release u_dut.u_codec.cache_codec_enc_valid;
          end
          @(negedge clk);
          force u_dut.codec_evict_enc_ready = 1'b0;
          force u_dut.u_codec.cache_codec_enc_valid = 1'b0;
        end
        release u_dut.codec_evict_enc_ready;
        release u_dut.u_codec.cache_codec_enc_valid;
        if (u_dut.u_evict.u_line_fifo.ram_count_q >= 1) begin
          row = (int'(u_dut.u_evict.u_line_fifo.ram_write_ptr_q) + 7) % 8;
          line_mask = '0;
          case (protect_done[3] % 3)
            // Two bits of one data word, which its SECDED code detects and cannot correct
            0: begin
              row_bit = $bits(u_dut.u_evict.line_out) - 512 + 64 * (rand32() % 8) + rand32() % 63;
              line_mask[row_bit] = 1'b1;
              line_mask[row_bit+1] = 1'b1;
            end
            // One bit of the control word or its check bits, which is corrected
            1: begin
              row_bit = rand32() % WbControlCodedW;
              line_mask[row_bit] = 1'b1;
              control_singles++;
            end
            // Two bits of the control word or its check bits, which poison the tile. The protect
            // runs keep to the check bits and the bad-line flag, which leave the tile's length
            // alone, and the wbufctl runs hit the pair and last-line flags.
            default: begin
              if (control_length_flips && (control_doubles % 2 == 1) && u_dut.u_evict.u_feed_fifo.count_q >= 2) begin
                // Two bits of the line count in the newest feed record, which is not yet at the head
                feed_mask = '0;
                feed_mask[$bits(feed_mask)-7] = 1'b1;
                feed_mask[$bits(feed_mask)-6] = 1'b1;
                u_dut.u_evict.u_feed_fifo.inject_error_newest(feed_mask);
                feed_doubles++;
              end else if (control_length_flips) begin
                line_mask[WbControlCheckW+WbControlLast]  = 1'b1;
                line_mask[WbControlCheckW+WbControlPair] = 1'b1;
              end else begin
                row_bit = rand32() % WbControlCheckW;
                line_mask[row_bit] = 1'b1;
                line_mask[(row_bit == WbControlCheckW - 1) ? WbControlCheckW + WbControlBad : row_bit + 1] = 1'b1;
              end
              control_doubles++;
            end
          endcase
          u_dut.u_evict.u_line_fifo.u_ram.inject_error(row, line_mask);
          protect_done[3]++;
        end
      end
    endcase
    protect_kind++;
  endtask

  // Two flips in the key copy of an entry that waits for its tile's write-back. The copy passes
  // its parity and disagrees, so the entry is poisoned while the older entry is still leaving.
  localparam int unsigned WbRecords = 32;

  int unsigned wait_poisons;
  int unsigned wait_poison_next;
  int unsigned wait_tiles[longint];

  function automatic bit inject_wait_poison();
    for (int unsigned p = 0; p < Entries; p++) begin
      int unsigned e;
      e = int'(u_dut.u_tags.ent_successor_q[p]);
      if (u_dut.u_tags.ent_has_successor_q[p] && u_dut.u_tags.ent_state_q[e] != 2'd0 &&
          !u_dut.u_tags.ent_poisoned_q[e] && !u_dut.u_tags.ent_parity_bad[e]) begin
        u_dut.u_tags.ent_key_copy_q[e][0] = !u_dut.u_tags.ent_key_copy_q[e][0];
        u_dut.u_tags.ent_key_copy_q[e][1] = !u_dut.u_tags.ent_key_copy_q[e][1];
        wait_tiles[tkey(key_tile(u_dut.u_tags.ent_key_q[e]))] = 1;
        wait_poisons++;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The raw state of a poisoned tile must be its last tile-table update, so none may be sent
  // while a write-back of the same tile has yet to send its own. Only the tile's own record
  // sends the update, never the record of a later burst. The early poison of an encoder error
  // is sent while its own write-back is still under way, by design, so for such a tile the
  // write-back's later update is required to carry RAW as well.
  int unsigned early_tiles[longint];
  int unsigned raw_ahead  [longint];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_evict.early_poison) begin
      tile_id_t t;
      t.surface = u_dut.u_evict.tile_job.tile.surface;
      t.tile_x  = u_dut.u_evict.tile_job.tile.tile_x;
      t.tile_y  = u_dut.u_evict.tile_job.tile.tile_y;
      early_tiles[tkey(t)] = 1;
    end
    if (rst_n && cache_ttab_update_valid && ttab_cache_update_ready) begin
      tile_id_t t;
      t.surface = cache_ttab_update.surface;
      t.tile_x  = cache_ttab_update.tile_x;
      t.tile_y  = cache_ttab_update.tile_y;
      if (u_dut.poison_owns) begin
        for (int unsigned r = 0; r < WbRecords; r++) begin
          if (u_dut.u_evict.rec_state_q[r] inside {3'd1, 3'd3} &&
              u_dut.u_evict.rec_job_q[r].tile.surface == cache_ttab_update.surface &&
              u_dut.u_evict.rec_job_q[r].tile.tile_x == cache_ttab_update.tile_x &&
              u_dut.u_evict.rec_job_q[r].tile.tile_y == cache_ttab_update.tile_y) begin
            if (early_tiles.exists(tkey(t))) begin
              raw_ahead[tkey(t)] = 1;
            end else begin
              fail($sformatf("raw state of poisoned tile (%0d,%0d,%0d) sent ahead of its write-back's update",
                             cache_ttab_update.surface, cache_ttab_update.tile_x, cache_ttab_update.tile_y));
            end
          end
        end
      end else if (raw_ahead.exists(tkey(t))) begin
        if (cache_ttab_update.state != TSTATE_RAW) begin
          fail($sformatf("write-back update of early-poisoned tile (%0d,%0d,%0d) carries state %0d after its RAW",
                         t.surface, t.tile_x, t.tile_y, cache_ttab_update.state));
        end
        raw_ahead.delete(tkey(t));
        early_tiles.delete(tkey(t));
      end
    end
  end

  // ===========================================================================
  // Written lines and write-back requests
  // ===========================================================================

  // The lines each tile has had written by a lane since its fill or its last write-back, kept
  // from the bank arbiter's grants. A write-back request must name a tile with such a line, and
  // a request that starts inside a plane writes only such lines.
  logic [wz_dc_pkg::DIRTY_W-1:0] lines_written[longint];
  logic [wz_dc_pkg::DIRTY_W-1:0] job_lines[longint];
  int unsigned                   partial_requests;
  int unsigned                   clean_evictions;
  int unsigned                   dirty_flips;
  int unsigned                   dirty_parity_seen;

  // Write-back engine rates: lines read per clock while a clean tile is read (no encoder in
  // the way), and lines per encoder transfer
  longint unsigned               wb_clean_lines;
  longint unsigned               wb_clean_cycles;
  longint unsigned               wb_large_lines;
  longint unsigned               wb_large_cycles;
  longint unsigned               wb_enc_lines;
  longint unsigned               wb_enc_transfers;
  longint unsigned               full_queue_cycles;
  longint unsigned               full_queue_reads;
  longint unsigned               full_queue_writes;
  longint unsigned               full_queue_locked_waits;
  longint unsigned               full_queue_free_reads;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_clean_lines    <= 0;
      wb_clean_cycles   <= 0;
      wb_large_lines    <= 0;
      wb_large_cycles   <= 0;
      wb_enc_lines      <= 0;
      wb_enc_transfers  <= 0;
      full_queue_cycles <= 0;
      full_queue_reads  <= 0;
      full_queue_writes <= 0;
      full_queue_locked_waits <= 0;
      full_queue_free_reads <= 0;
    end else begin
      full_queue_cycles <= full_queue_cycles + longint'($countones(u_dut.u_bank_arb.queue_full));
      full_queue_reads  <= full_queue_reads + longint'($countones(u_dut.u_bank_arb.queue_full &
                                                                   u_dut.u_bank_arb.rd_busy));
      full_queue_writes <= full_queue_writes + longint'($countones(u_dut.u_bank_arb.queue_full &
                                                                    u_dut.u_bank_arb.wr_busy));
      for (int unsigned r = 0; r < wz_dc_pkg::REQUESTERS; r++) begin
        if (u_dut.u_bank_arb.req_arb_valid[r] && !u_dut.u_bank_arb.req_arb_req[r].write &&
            u_dut.u_bank_arb.queue_full[u_dut.u_bank_arb.bank_of[r]]) begin
          if (u_dut.u_bank_arb.req_arb_req[r].lock) begin
            full_queue_locked_waits <= full_queue_locked_waits + 1;
          end else if (u_dut.u_bank_arb.arb_req_grant[r]) begin
            full_queue_free_reads <= full_queue_free_reads + 1;
          end
        end
      end
      if (u_dut.u_evict.eng_active_q && u_dut.u_evict.eng_clean) begin
        wb_clean_cycles <= wb_clean_cycles + 1;
        wb_clean_lines  <= wb_clean_lines + longint'(u_dut.u_evict.read_grant) +
            longint'(u_dut.u_evict.read_pair);
        if (u_dut.u_evict.eng_lines >= 6'd16) begin
          wb_large_cycles <= wb_large_cycles + 1;
          wb_large_lines  <= wb_large_lines + longint'(u_dut.u_evict.read_grant) +
              longint'(u_dut.u_evict.read_pair);
        end
      end
      if (u_dut.evict_codec_enc_valid && u_dut.codec_evict_enc_ready) begin
        wb_enc_transfers <= wb_enc_transfers + 1;
        wb_enc_lines     <= wb_enc_lines + 1 + longint'(u_dut.evict_codec_enc_lines.pair);
      end
    end
  end

  function automatic longint entry_key(input int unsigned entry);
    return tkey(key_tile(u_dut.u_tags.ent_name[entry]));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      lines_written.delete();
      job_lines.delete();
    end else begin
      for (int unsigned w = 0; w < 2 * LANES; w++) begin
        if (u_dut.arb_tags_dirty_valid[w] &&
            (w < LANES ? early_cache_wr_req[w].modified : late_cache_wr_req[w-LANES].modified)) begin
          longint key;
          key = entry_key(int'(u_dut.arb_tags_dirty_entry[w]));
          if (!lines_written.exists(key)) lines_written[key] = '0;
          lines_written[key][wz_dc_pkg::dirty_index(
              u_dut.arb_tags_dirty_addr[w].stencil_plane, u_dut.arb_tags_dirty_addr[w].line
          )] = 1'b1;
        end
      end
      if (u_dut.miss_tags_fill_done_valid) begin
        lines_written.delete(entry_key(int'(u_dut.miss_tags_fill_done_entry)));
      end
      if (u_dut.tags_evict_push) begin
        longint key;
        key = tkey({u_dut.tags_evict_job.tile.surface, u_dut.tags_evict_job.tile.tile_x,
                    u_dut.tags_evict_job.tile.tile_y});
        job_lines[key] = lines_written.exists(key) ? lines_written[key] : '0;
        if (job_lines[key] == '0) clean_evictions++;
        lines_written.delete(key);
      end
      if (cache_ctrl_dirty_parity) dirty_parity_seen++;
      if (cache_mem_wr_valid && mem_cache_wr_ready && cache_mem_wr_req.obj inside {OBJ_DEPTH, OBJ_STENCIL}) begin
        longint key;
        logic   stencil;
        key = tkey({cache_mem_wr_req.surface, cache_mem_wr_req.tile_x, cache_mem_wr_req.tile_y});
        stencil = cache_mem_wr_req.obj == OBJ_STENCIL;
        if (!job_lines.exists(key) || job_lines[key] == '0) begin
          fail($sformatf("tile key %h written back with no line written since its fill", key));
        end else if (cache_mem_wr_req.first_beat != '0) begin
          partial_requests++;
          for (int unsigned b = 32'(cache_mem_wr_req.first_beat); b < 32'(cache_mem_wr_req.first_beat) +
               32'(cache_mem_wr_req.beats); b += 2) begin
            if (!job_lines[key][wz_dc_pkg::dirty_index(stencil, 5'(b / 2))]) begin
              fail($sformatf("tile key %h plane %0d line %0d written back but never written", key, stencil, b / 2));
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Encoder error on the first write-back after reset
  // ===========================================================================

  // Two bits of every beat of the first encoder slot that fills are flipped, so the tile
  // leaves with failing beats. Its record must come from the early poison, within the
  // fault bound of the first failing beat, and not from the write responses, which the
  // test holds back for longer than the bound.
  localparam int unsigned FaultBound = 64;

  longint   enc_first_beat;
  longint   enc_first_record;
  longint   enc_first_poison;
  tile_id_t enc_first_tile;
  bit       enc_first_flipped;

  // The encoder holds a tile in rows of four beats, one buffer per slot
  localparam int unsigned EncSlotRows = (10 * MSAA_MAX + 3) / 4;

  task automatic flip_encoder_slot(input int unsigned slot);
    for (int unsigned row = 0; row < EncSlotRows; row++) begin
      case (slot)
        0: u_dut.u_codec.u_enc.g_slot[0].u_buf.u_ram.inject_error(row, 3);
        1: u_dut.u_codec.u_enc.g_slot[1].u_buf.u_ram.inject_error(row, 3);
        2: u_dut.u_codec.u_enc.g_slot[2].u_buf.u_ram.inject_error(row, 3);
        3: u_dut.u_codec.u_enc.g_slot[3].u_buf.u_ram.inject_error(row, 3);
        4: u_dut.u_codec.u_enc.g_slot[4].u_buf.u_ram.inject_error(row, 3);
        5: u_dut.u_codec.u_enc.g_slot[5].u_buf.u_ram.inject_error(row, 3);
        6: u_dut.u_codec.u_enc.g_slot[6].u_buf.u_ram.inject_error(row, 3);
        default: u_dut.u_codec.u_enc.g_slot[7].u_buf.u_ram.inject_error(row, 3);
      endcase
    end
  endtask

  initial begin
    enc_first_beat    = -1;
    enc_first_record  = -1;
    enc_first_poison  = -1;
    enc_first_tile    = '0;
    enc_first_flipped = 1'b0;
    wait (rst_n === 1'b0);
    wait (rst_n === 1'b1);
    if (do_enc_first) begin
      wait (u_dut.u_codec.u_enc.u_in.slot_full_q != '0);
      @(negedge clk);
      for (int unsigned k = 0; k < wz_codec_pkg::ENC_SLOTS; k++) begin
        if (u_dut.u_codec.u_enc.u_in.slot_full_q[k] && !enc_first_flipped) begin
          flip_encoder_slot(k);
          enc_first_flipped = 1'b1;
          $display("[%0d] encoder slot %0d flipped in every beat", cycle, k);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (do_enc_first && rst_n) begin
      if (enc_first_beat < 0 && u_dut.u_evict.codec_evict_enc_valid && u_dut.u_evict.codec_evict_enc_beat.error) begin
        enc_first_beat = cycle;
        enc_first_tile.surface = u_dut.u_evict.tile_job.tile.surface;
        enc_first_tile.tile_x  = u_dut.u_evict.tile_job.tile.tile_x;
        enc_first_tile.tile_y  = u_dut.u_evict.tile_job.tile.tile_y;
      end
      if (enc_first_beat >= 0 && enc_first_record < 0 && cache_ctrl_fault_valid && ctrl_cache_fault_ready &&
          cache_ctrl_fault.cause == FAULT_WB_ERROR && cache_ctrl_fault.surface == enc_first_tile.surface &&
          cache_ctrl_fault.tile_x == enc_first_tile.tile_x && cache_ctrl_fault.tile_y == enc_first_tile.tile_y) begin
        enc_first_record = cycle;
      end
      if (enc_first_beat >= 0 && enc_first_poison < 0 && cache_hiz_poison_valid && hiz_cache_poison_ready &&
          cache_hiz_poison.tile.surface == enc_first_tile.surface &&
          cache_hiz_poison.tile.tile_x == enc_first_tile.tile_x &&
          cache_hiz_poison.tile.tile_y == enc_first_tile.tile_y) begin
        enc_first_poison = cycle;
      end
    end
  end

  task automatic check_enc_first();
    $display("wz_dc_tb: first failing encoder beat at %0d, record at %0d, HiZ poison at %0d, tile (%0d,%0d,%0d)",
             enc_first_beat, enc_first_record, enc_first_poison, enc_first_tile.surface, enc_first_tile.tile_x,
             enc_first_tile.tile_y);
    if (!enc_first_flipped || enc_first_beat < 0) begin
      fail("no failing encoder beat was seen after the flip");
    end else if (enc_first_record < 0 || enc_first_record - enc_first_beat > FaultBound) begin
      fail($sformatf("write-back record of the first failing tile not logged within %0d cycles", FaultBound));
    end else if (enc_first_poison < 0 || enc_first_poison - enc_first_beat > FaultBound) begin
      fail($sformatf("HiZ poison of the first failing tile not sent within %0d cycles", FaultBound));
    end
  endtask

  // Clears the lowest dirty bit of a resident tile, which must then be written whole
  task automatic inject_dirty_flip();
    for (int unsigned e = 0; e < Entries; e++) begin
      logic [wz_dc_pkg::DIRTY_W-1:0] lines;
      lines = u_dut.u_tags.dirty_lines_of(e);
      if (u_dut.u_tags.ent_state_q[e] == 2'd2 && lines != '0 && !u_dut.u_tags.ent_dirty_parity_bad[e]) begin
        for (int unsigned l = 0; l < wz_dc_pkg::DIRTY_W; l++) begin
          if (lines[l]) begin
            u_dut.u_tags.inject_dirty_error(e, l);
            dirty_flips++;
            return;
          end
        end
      end
    end
  endtask

  // One flipped bit in the cache-entry field of a queued hit or miss word, which must be
  // corrected: no record, no poisoned quad and no pin count of another entry touched
  int unsigned queue_flips;
  int unsigned queue_flip_lane;

  task automatic inject_queue_flip();
    wz_grant_t flip;
    int unsigned row;
    flip = '0;
    flip.cache_entry = CACHE_ENTRY_W'(1) << (rand32() % $clog2(Entries));
    // A word is flipped once, so that every flip stays a single-bit error
    if (queue_flip_lane % 2 == 0) begin
      if (u_dut.u_queues.u_miss_queue.ram_count_q >= 2 &&
          int'(u_dut.u_queues.u_miss_queue.ram_write_ptr_q) != queue_flip_ptr[1]) begin
        queue_flip_ptr[1] = int'(u_dut.u_queues.u_miss_queue.ram_write_ptr_q);
        row = (int'(u_dut.u_queues.u_miss_queue.ram_write_ptr_q) + 127) % 128;
        u_dut.u_queues.u_miss_queue.u_ram.inject_error(row, $bits(flip)'(flip));
        queue_flips++;
      end
    end else begin
      if (u_dut.u_queues.u_hit_queue.ram_count_q >= 2 &&
          int'(u_dut.u_queues.u_hit_queue.ram_write_ptr_q) != queue_flip_ptr[0]) begin
        queue_flip_ptr[0] = int'(u_dut.u_queues.u_hit_queue.ram_write_ptr_q);
        row = (int'(u_dut.u_queues.u_hit_queue.ram_write_ptr_q) + 31) % 32;
        u_dut.u_queues.u_hit_queue.u_ram.inject_error(row, $bits(flip)'(flip));
        queue_flips++;
      end
    end
    queue_flip_lane++;
  endtask

  task automatic check_pins_released(input string when);
    for (int e = 0; e < Entries; e++) begin
      if (u_dut.u_tags.ent_pins_q[e] != '0 || u_dut.u_tags.ent_queued_q[e] != '0) begin
        fail($sformatf("%s: entry %0d holds %0d pins and %0d queued packets", when, e, u_dut.u_tags.ent_pins_q[e],
                       u_dut.u_tags.ent_queued_q[e]));
      end
    end
  endtask

  // Every unit is free, in the ready list or named by the map word of a live entry, so a
  // free whose map word failed in both copies lost none. The map is read from a
  // requester's copy, which the protect runs leave alone.
  localparam int unsigned MapUnitW = $clog2(Entries);
  localparam int unsigned MapSlots = wz_dc_pkg::max_depth_units(MSAA_MAX) + 1;

  task automatic check_unit_count();
    int unsigned units_seen;
    logic [MapSlots*MapUnitW+MapSlots:0] word;
    units_seen = $countones(u_dut.u_units.free_vec_q) + int'(u_dut.u_units.ready_count_q);
    for (int e = 0; e < Entries; e++) begin
      if (u_dut.u_tags.ent_state_q[e] != 2'd0) begin
        word = u_dut.u_units.g_copy[0].u_map.peek(e);
        units_seen += $countones(word[MapSlots*MapUnitW+:MapSlots]);
      end
    end
    if (units_seen != Entries) fail($sformatf("%0d of %0d units accounted for", units_seen, Entries));
  endtask

  task automatic inject_double();
    int unsigned bank;
    int unsigned row;
    int unsigned word;
    int unsigned bit0;
    logic [BankWordW-1:0] mask;
    bank = rand32() % DC_BANKS;
    row = rand32() % BankRows;
    word = rand32() % (LINE_W / 64);
    bit0 = rand32() % 63;
    mask = '0;
    mask[word*64+bit0] = 1'b1;
    mask[word*64+bit0+1] = 1'b1;
    inject(bank, row, mask);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    longint start;
    gen_enable = 1'b0;
    start = cycle;
    while (front_cache_desc_valid || u_stage.peek_on || u_stage.backlog.size() != 0 || u_stage.sent.size() != 0 || u_stage.by_tag.size() != 0 || !u_stage.agents_idle() || u_stage.quads_out != 0) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $fatal(1, "drain did not finish: %0d packets, %0d quads", u_stage.by_tag.size(), u_stage.quads_out);
      end
    end
    wait_cycles(8);
  endtask

  task automatic flush(input bit invalidate = 1'b0);
    longint start;
    @(posedge clk);
    ctrl_cache_flush_req   <= 1'b1;
    ctrl_cache_flush_inval <= invalidate;
    @(posedge clk);
    ctrl_cache_flush_req   <= 1'b0;
    ctrl_cache_flush_inval <= 1'b0;
    start = cycle;
    while (!cache_ctrl_flush_done) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $fatal(1, "flush did not finish");
      end
    end
  endtask

  task automatic surface_invalidate(input int unsigned surface);
    longint start;
    @(posedge clk);
    front_cache_surf_inval_valid <= 1'b1;
    front_cache_surf_inval_idx   <= SURF_IDX_W'(surface);
    @(posedge clk);
    front_cache_surf_inval_valid <= 1'b0;
    start = cycle;
    while (!cache_front_surf_inval_done) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $fatal(1, "surface invalidate did not finish");
      end
    end
  endtask

  // The tile front's part of a fast clear: command to the cache, then the tile states
  task automatic fast_clear(input int unsigned surface, input int unsigned x0, input int unsigned y0,
                            input int unsigned x1, input int unsigned y1);
    longint start;
    @(posedge clk);
    front_cache_clear_valid         <= 1'b1;
    front_cache_clear               <= '0;
    front_cache_clear.surface       <= SURF_IDX_W'(surface);
    front_cache_clear.x0            <= TILE_COORD_W'(x0);
    front_cache_clear.y0            <= TILE_COORD_W'(y0);
    front_cache_clear.x1            <= TILE_COORD_W'(x1);
    front_cache_clear.y1            <= TILE_COORD_W'(y1);
    front_cache_clear.clear_depth   <= front_all_surface[surface].clear_depth;
    front_cache_clear.clear_stencil <= front_all_surface[surface].clear_stencil;
    @(posedge clk);
    while (!cache_front_clear_ready) @(posedge clk);
    front_cache_clear_valid <= 1'b0;
    start = cycle;
    while (!cache_front_clear_done) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $fatal(1, "fast clear did not finish");
      end
    end
    foreach (pool[i]) begin
      if (int'(pool[i].surface) == surface && pool[i].tile_x >= x0 && pool[i].tile_x <= x1 &&
          pool[i].tile_y >= y0 && pool[i].tile_y <= y1) begin
        u_ttab.set_state(pool[i].surface, pool[i].tile_x, pool[i].tile_y, TSTATE_CLEARED);
        taint(pool[i]);
        tainted.delete(tkey(pool[i]));
        lost.delete(tkey(pool[i]));
        clear_tiles[tkey(pool[i])] = 1;
      end
    end
  endtask

  task automatic clear_rectangle();
    int unsigned writes_before;
    int unsigned updates_before;
    int unsigned x0;
    int unsigned y0;
    int unsigned x1;
    int unsigned y1;
    tile_id_t picks[$];
    drain();
    wait_idle();
    foreach (pool[i]) begin
      if (pool[i].surface == 2'd0 && picks.size() < 3) picks.push_back(pool[i]);
    end
    x0 = 4095;
    y0 = 4095;
    x1 = 0;
    y1 = 0;
    foreach (picks[i]) begin
      if (picks[i].tile_x < x0) x0 = picks[i].tile_x;
      if (picks[i].tile_y < y0) y0 = picks[i].tile_y;
      if (picks[i].tile_x > x1) x1 = picks[i].tile_x;
      if (picks[i].tile_y > y1) y1 = picks[i].tile_y;
    end
    writes_before  = mem_writes;
    updates_before = ttab_updates;
    u_ttab.clear_log();
    $display("[%0d] fast clear of surface 0 tiles (%0d,%0d) to (%0d,%0d)", cycle, x0, y0, x1, y1);
    fast_clear(0, x0, y0, x1, y1);
    if (mem_writes != writes_before || ttab_updates != updates_before) begin
      fail($sformatf(
           "fast clear wrote %0d tiles and %0d tile states", mem_writes - writes_before, ttab_updates - updates_before
           ));
    end
    u_stage.touched_after.delete();
    u_stage.inval_done_flag = 1'b1;
    gen_enable = 1'b1;
  endtask

  task automatic abort_invalidate();
    int unsigned reads_before;
    drain();
    $display("[%0d] flush with invalidate", cycle);
    flush(1'b1);
    wait_idle();
    // The cache held the only copy of its dirty lines, so memory is the reference again
    golden.delete();
    tainted.delete();
    u_ttab.clear_log();
    reads_before = mem_reads;
    wait_cycles(50);
    if (mem_reads != reads_before) begin
      fail("memory read after the invalidating flush without traffic");
    end
    u_stage.touched_after.delete();
    u_stage.inval_done_flag = 1'b1;
    gen_enable = 1'b1;
  endtask

  task automatic run_seqwrap();
    tile_id_t all_tiles[$];
    tile_id_t idle_tiles[$];
    int unsigned reports_before[longint];
    int unsigned writes_before[longint];
    int unsigned start_count;
    int unsigned idle_written;
    longint start;
    all_tiles = pool;
    for (int unsigned i = 0; i < 4; i++) idle_tiles.push_back(all_tiles[i]);

    // Phase 1: only the tiles that will go idle
    pool = idle_tiles;
    wait_cycles(1500);
    drain();

    // Phase 2: the other tiles, until the writer count has moved past half the space
    foreach (idle_tiles[i]) begin
      reports_before[tkey(idle_tiles[i])] = reports_by_tile.exists(tkey(idle_tiles[i])) ?
          reports_by_tile[tkey(idle_tiles[i])] : 0;
    end
    pool.delete();
    for (int unsigned i = 4; i < all_tiles.size(); i++) pool.push_back(all_tiles[i]);
    start_count = u_stage.writer_count;
    gen_enable = 1'b1;
    start = cycle;
    while (u_stage.writer_count - start_count < SeqSpace / 2 + 200) begin
      @(posedge clk);
      if (cycle - start > 100000) $fatal(1, "writer count did not advance");
    end
    drain();
    foreach (idle_tiles[i]) begin
      writes_before[tkey(idle_tiles[i])] = u_mem.writes_by_tile.exists(tkey(idle_tiles[i])) ?
          u_mem.writes_by_tile[tkey(idle_tiles[i])] : 0;
    end
    flush();
    wait_cycles(20);

    // The idle tiles were written back, and none of them may report with its old number
    idle_written = 0;
    foreach (idle_tiles[i]) begin
      longint key;
      key = tkey(idle_tiles[i]);
      if (u_mem.writes_by_tile.exists(key) && u_mem.writes_by_tile[key] > writes_before[key]) idle_written++;
      if ((reports_by_tile.exists(key) ? reports_by_tile[key] : 0) != reports_before[key]) begin
        fail($sformatf(
             "idle tile (%0d,%0d,%0d) reported after its number was %0d writers old",
             idle_tiles[i].surface,
             idle_tiles[i].tile_x,
             idle_tiles[i].tile_y,
             u_stage.writer_count - start_count
             ));
      end
    end
    if (idle_written == 0) begin
      fail("no idle tile was written back, so the sequence-wrap rule was not exercised");
    end
    if (reports_exact == 0) begin
      fail("no exact report from the tiles in use");
    end
    $display("[%0d] sequence wrap: %0d idle tiles written back without a report", cycle, idle_written);
    pool = all_tiles;
  endtask

  task automatic wait_idle();
    longint start;
    start = cycle;
    while (!cache_ctrl_idle || u_mem.pending() != 0) begin
      @(posedge clk);
      if (cycle - start > 200000) begin
        $fatal(1, "cache did not become idle");
      end
    end
  endtask

  // Every line the cache must hold equals the memory image, read through the tile state
  task automatic compare_memory(input string when, input int surface_only);
    foreach (golden[key]) begin
      tile_id_t t;
      logic plane;
      int unsigned line;
      {t, plane, line[4:0]} = key[2+12+12+1+5-1:0];
      line[31:5] = '0;
      if (surface_only >= 0 && int'(t.surface) != surface_only) continue;
      if (lost.exists(tkey(t)) || tainted.exists(tkey(t))) continue;
      lines_checked++;
      if (memory_line(t, plane, line) != golden[key]) begin
        fail($sformatf(
             "%s: memory line %0d plane %0d of tile (%0d,%0d,%0d) differs",
             when,
             line,
             plane,
             t.surface,
             t.tile_x,
             t.tile_y
             ));
      end
    end
  endtask

  task automatic apply_reset(input int unsigned hold);
    $display("[%0d] reset in traffic: %0d packets popped, %0d reads checked, %0d lines in the reference", cycle,
             u_stage.packets_popped, reads_checked, golden.size());
    rst_n <= 1'b0;
    wait_cycles(hold);
    // Dirty lines die with the cache, so the reference is the memory image again
    golden.delete();
    tainted.delete();
    rst_n <= 1'b1;
  endtask

  task automatic configure();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng                    = 64'h5DEE_CE66_D1CE_4E5B ^ (64'(seed) << 16);
    cycles                 = 20000;
    tiles_per_surface      = 40;
    ready_pct              = 75;
    latency_max            = 60;
    error_pct              = 0;
    cleared_pct            = 50;
    single_inject          = 0;
    double_inject          = 0;
    resets                 = 0;
    codec_pct              = 0;
    do_inval               = 1'b0;
    do_clear               = 1'b0;
    do_abort               = 1'b0;
    do_seqwrap             = 1'b0;
    do_protect             = 1'b0;
    do_wait_poison         = 1'b0;
    hiz_coupled            = 1'b0;
    single_surface         = -1;
    do_queue_flip          = 1'b0;
    queue_no_tile          = 1'b0;
    do_dirty_flip          = 1'b0;
    do_enc_first           = 1'b0;
    queue_flips            = 0;
    wait_poisons           = 0;
    wait_poison_next       = 0;
    queue_flip_lane        = 0;
    wresp_latency          = 0;
    wresp_error_pct        = 0;
    writes_outstanding_min = 0;
    packets_popped_min     = 0;
    expect_faults          = 1'b0;
    expect_evictions       = 1'b1;
    case (test_name)
      "smoke": begin
        cycles            = 2000;
        tiles_per_surface = 4;
        ready_pct         = 100;
        latency_max       = 10;
        cleared_pct       = 100;
        expect_evictions  = 1'b0;
      end
      "raw": begin
        cycles            = 4000;
        tiles_per_surface = 6;
        ready_pct         = 100;
        cleared_pct       = 0;
        expect_evictions  = 1'b0;
      end
      "evict": begin
        cycles            = 15000;
        tiles_per_surface = 120;
        ready_pct         = 90;
      end
      "random": begin
      end
      "noaccess": begin
        // Resident tiles, many packets with no tile access, and a hit-queue head that is
        // taken slowly, so packets of a tile wait in the hit queue while later ones arrive
        cycles            = 8000;
        tiles_per_surface = 4;
        ready_pct         = 100;
        latency_max       = 10;
        cleared_pct       = 100;
        no_access_pct     = 40;
        hit_pop_pct       = 20;
        miss_pop_pct      = 95;
        expect_evictions  = 1'b0;
      end
      "noevict": begin
        // The same mix over more tiles than the cache holds, so entries with pinless
        // hit-queue packets are passed over by eviction
        cycles            = 15000;
        tiles_per_surface = 120;
        ready_pct         = 90;
        no_access_pct     = 40;
        hit_pop_pct       = 25;
        miss_pop_pct      = 95;
      end
      "cullpend": begin
        // Provisional culls keep the bits of their draw and must make no tile access
        cycles            = 10000;
        tiles_per_surface = 40;
        no_access_pct     = 15;
        cull_pending_pct  = 30;
        hit_pop_pct       = 30;
        miss_pop_pct      = 95;
      end
      "queuefull": begin
        // Lanes at full rate on the lines of bank 0 fill that bank's write queue
        hot_quad          = 1'b1;
        ready_pct         = 100;
        tiles_per_surface = 24;
        void'($value$plusargs("tiles=%d", tiles_per_surface));
      end
      "wbufctl": begin
        // A slow memory keeps the encoder busy, so write-buffer entries wait to be flipped
        ready_pct            = 30;
        tiles_per_surface    = 120;
        cycles               = 30000;
        do_protect           = 1'b1;
        expect_faults        = 1'b1;
        control_length_flips = 1'b1;
      end
      "lockpool": begin
        // Early port 0 keeps its locks until its pool is full
        hold_locks = 1'b1;
      end
      "wbdepth": begin
        // Cold tiles behind 200-cycle write responses: the write-backs must overlap
        cycles                 = 12000;
        tiles_per_surface      = 400;
        ready_pct              = 100;
        latency_max            = 20;
        cleared_pct            = 100;
        wresp_latency          = 200;
        writes_outstanding_min = 12;
      end
      "protectq": begin
        // The queue flips pick packets that need no tile access, held at an entry or at none
        ready_pct         = 30;
        tiles_per_surface = 120;
        cycles            = 30000;
        do_protect        = 1'b1;
        queue_no_tile     = 1'b1;
        expect_faults     = 1'b1;
      end
      "lead": begin
        // Tiles of one unit each, more than the entries, behind 800-cycle write responses.
        // Units return early, so entries run short, and a lead of evictions must overlap.
        cycles             = 20000;
        single_surface     = 1;
        tiles_per_surface  = 400;
        ready_pct          = 100;
        latency_max        = 20;
        cleared_pct        = 100;
        wresp_latency      = 800;
        packets_popped_min = 800;
      end
      "protect": begin
        ready_pct         = 30;
        tiles_per_surface = 120;
        cycles            = 30000;
        do_protect        = 1'b1;
        expect_faults     = 1'b1;
      end
      "waitpoison": begin
        // Slow write responses keep evicted tiles leaving while packets for them wait in a new entry
        tiles_per_surface = 120;
        wresp_latency     = 150;
        do_wait_poison    = 1'b1;
        expect_faults     = 1'b1;
      end
      "pwait": begin
        // Failed write-backs behind slow write responses, with packets of the failed tiles
        // waiting while HiZ holds their poison requests behind its stalled output. Tiles of
        // one unit each, more than the entries, so entries run short while units are free.
        single_surface    = 1;
        tiles_per_surface = 300;
        wresp_latency     = 150;
        wresp_error_pct   = 10;
        hiz_coupled       = 1'b1;
        expect_faults     = 1'b1;
      end
      "pfill": begin
        // Failed fills with packets queued and HiZ holding the poison requests as above
        single_surface    = 1;
        tiles_per_surface = 300;
        error_pct         = 6;
        latency_max       = 120;
        hiz_coupled       = 1'b1;
        expect_faults     = 1'b1;
      end
      "queueflip": begin
        // Small cache and slow fills keep both queues deep, so that words wait in the RAM
        tiles_per_surface = 120;
        cycles            = 20000;
        latency_max       = 120;
        do_queue_flip     = 1'b1;
      end
      "dirtyflip": begin
        // Raw tiles written line by line, with dirty bits upset while they are resident
        tiles_per_surface = 120;
        cleared_pct       = 0;
        do_dirty_flip     = 1'b1;
      end
      "encfirst": begin
        // Write responses held back past the fault bound, and every fault record taken at once
        tiles_per_surface = 120;
        cycles            = 6000;
        ready_pct         = 100;
        wresp_latency     = 200;
        do_enc_first      = 1'b1;
        expect_faults     = 1'b1;
      end
      "wberror": begin
        tiles_per_surface = 120;
        wresp_error_pct   = 5;
        expect_faults     = 1'b1;
      end
      "ecc": begin
        single_inject = 400;
      end
      "poison": begin
        error_pct     = 4;
        codec_pct     = 5;
        double_inject = 40;
        expect_faults = 1'b1;
      end
      "reset": begin
        resets = 2;
      end
      "inval": begin
        do_inval = 1'b1;
      end
      "clear": begin
        do_clear = 1'b1;
      end
      "abortinv": begin
        do_abort = 1'b1;
      end
      "seqwrap": begin
        // A few tiles go idle while the writer count passes half the sequence space
        do_seqwrap        = 1'b1;
        tiles_per_surface = 5;
        cleared_pct       = 100;
        ready_pct         = 100;
        latency_max       = 10;
        expect_evictions  = 1'b0;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    void'($value$plusargs("cycles=%d", cycles));
  endtask

  localparam int unsigned GoodBlocksPerSurface = 2;

  task automatic build_surfaces();
    wz_format_e formats[SURFACES] = '{FMT_D24S8, FMT_D16, FMT_D32FS8, FMT_D32FS8};
    logic [1:0] log2s[SURFACES] = '{2'd2, 2'd1, 2'd2, 2'd3};
    for (int unsigned s = 0; s < SURFACES; s++) begin
      front_all_surface[s]               = '0;
      front_all_surface[s].format        = formats[s];
      front_all_surface[s].samples_log2  = (samples(log2s[s]) > MSAA_MAX) ? 2'($clog2(MSAA_MAX)) : log2s[s];
      front_all_surface[s].clear_depth   = rand32();
      front_all_surface[s].clear_stencil = 8'(rand32());
      front_all_surface[s].tiles_x_log2  = 4'd12;
      front_all_surface[s].tiles_y_log2  = 4'd12;
    end
    for (int unsigned s = 0; s < SURFACES; s++) begin
      int unsigned made;
      made = 0;
      while (made < tiles_per_surface && (single_surface < 0 || int'(s) == single_surface)) begin
        tile_id_t t;
        bit dup;
        t.surface = 2'(s);
        t.tile_x = 12'(rand32());
        t.tile_y = 12'(rand32());
        dup = 1'b0;
        foreach (pool[i]) begin
          if (pool[i] == t) dup = 1'b1;
        end
        if (!dup) begin
          pool.push_back(t);
          // The first tiles of a surface hold well-formed blocks, so every seed takes one
          if (codec_pct != 0 && (made < GoodBlocksPerSurface || chance(codec_pct))) begin
            // Well-formed blocks, blocks with one reserved residual, and plain random data
            wz_tile_state_e state;
            int unsigned kind;
            state = chance(50) ? TSTATE_C41 : TSTATE_C21;
            kind  = (made < GoodBlocksPerSurface) ? 0 : rand32() % 3;
            u_ttab.set_state(t.surface, t.tile_x, t.tile_y, state);
            if (kind < 2) write_block(t, state, kind == 1);
            if (block_well_formed(t, state)) good_blocks[tkey(t)] = 1;
            else codec_tiles[tkey(t)] = 1;
          end else begin
            u_ttab.set_state(t.surface, t.tile_x, t.tile_y, chance(cleared_pct) ? TSTATE_CLEARED : TSTATE_RAW);
          end
          made++;
        end
      end
    end
  endtask

  // Reset falls after time zero so that the asynchronous reset sees an edge
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    gen_enable                   = 1'b0;
    ctrl_cache_flush_req         = 1'b0;
    ctrl_cache_flush_inval       = 1'b0;
    front_cache_clear_valid      = 1'b0;
    front_cache_clear            = '0;
    reports_exact                = 0;
    reports_running              = 0;
    reports_unchecked            = 0;
    poison_requests              = 0;
    front_cache_surf_inval_valid = 1'b0;
    front_cache_surf_inval_idx   = '0;
    cycle                        = 0;
    errors                       = 0;
    configure();
    build_surfaces();
    $display("wz_dc_tb: test %s seed %0d DCACHE_KB %0d MSAA_MAX %0d", test_name, seed, DCACHE_KB, MSAA_MAX);

    wait_cycles(4);
    rst_n <= 1'b1;
    gen_enable = 1'b1;

    if (do_seqwrap) begin
      run_seqwrap();
    end

    for (int unsigned c = 0; c < (do_seqwrap ? 0 : cycles); c++) begin
      @(posedge clk);
      if (single_inject != 0 && (c % (cycles / single_inject + 1)) == 0) begin
        inject_single();
      end
      if (double_inject != 0 && (c % (cycles / double_inject + 1)) == 0) begin
        inject_double();
        inject_side_arrays();
      end
      if (resets != 0 && c != 0 && (c % (cycles / (resets + 1))) == 0 && c / (cycles / (resets + 1)) <= resets) begin
        apply_reset(3 + rand32() % 5);
      end
      // Flops are flipped between edges, away from their own updates
      if (do_protect && c % 97 == 0) begin
        @(negedge clk);
        inject_protect();
      end
      if (do_wait_poison && c >= wait_poison_next) begin
        @(negedge clk);
        if (inject_wait_poison()) wait_poison_next = c + 300;
      end
      if (do_queue_flip && c % 53 == 0) begin
        @(negedge clk);
        inject_queue_flip();
      end
      if (do_dirty_flip && c % 211 == 0) begin
        @(negedge clk);
        inject_dirty_flip();
      end
      if (do_clear && c == cycles / 2) begin
        clear_rectangle();
      end
      if (do_abort && c == cycles / 2) begin
        abort_invalidate();
      end
      if (do_inval && c == cycles / 2) begin
        drain();
        surface_invalidate(1);
        compare_memory("after surface invalidate", 1);
        u_ttab.clear_log();
        u_stage.inval_done_flag = 1'b1;
        gen_enable = 1'b1;
      end
    end

    drain();
    if (do_inval) begin
      // Every surface-1 tile touched since the invalidate must have been looked up again
      int unsigned inval_checked;
      inval_checked = 0;
      foreach (u_stage.touched_after[key]) begin
        tile_id_t t;
        t = tile_id_t'(key[25:0]);
        if (t.surface == 2'd1) begin
          inval_checked++;
          if (!u_ttab.looked_up(t.surface, t.tile_x, t.tile_y)) begin
            fail($sformatf("tile (%0d,%0d) of the invalidated surface hit without a new fill", t.tile_x, t.tile_y));
          end
        end
      end
      if (inval_checked == 0) begin
        fail("no tile of the invalidated surface was used again");
      end
    end
    if (do_clear || do_abort) begin
      // Every dropped tile used again must have been looked up again
      int unsigned rechecked;
      rechecked = 0;
      foreach (u_stage.touched_after[key]) begin
        tile_id_t t;
        t = tile_id_t'(key[25:0]);
        if (do_abort || clear_tiles.exists(key)) begin
          rechecked++;
          if (!u_ttab.looked_up(t.surface, t.tile_x, t.tile_y)) begin
            fail($sformatf("dropped tile (%0d,%0d,%0d) hit without a new fill", t.surface, t.tile_x, t.tile_y));
          end
        end
      end
      if (rechecked == 0) begin
        fail("no dropped tile was used again");
      end
    end
    if (do_queue_flip) begin
      wait_idle();
      check_pins_released("after the queue flips");
      if (queue_flips < 20) begin
        fail($sformatf("only %0d queue words were flipped", queue_flips));
      end
      if (corrected_seen < queue_flips) begin
        fail($sformatf("%0d corrections counted for %0d flipped queue words", corrected_seen, queue_flips));
      end
      if (faults_seen != 0 || lost.size() != 0) begin
        fail($sformatf("%0d fault records and %0d lost tiles after single-bit queue flips", faults_seen, lost.size()));
      end
      $display("wz_dc_tb: %0d queue words flipped in the cache-entry field", queue_flips);
    end
    flush();
    wait_cycles(20);
    compare_memory("after flush", -1);
    if (!cache_ctrl_idle) begin
      fail("cache not idle after the flush");
    end

    // A second flush finds every tile clean
    begin
      int unsigned writes_before;
      writes_before = mem_writes;
      flush();
      wait_cycles(20);
      if (mem_writes != writes_before) begin
        fail($sformatf("second flush wrote %0d tiles", mem_writes - writes_before));
      end
    end

    // Mismatches are excused only on tiles with a fault record
    foreach (mismatches[key]) begin
      if (!lost.exists(key)) begin
        fail($sformatf("%0d read mismatches on tile key %h without a fault record", mismatches[key], key));
      end
    end
    if (mem_errors != 0 || ttab_errors != 0) begin
      fail($sformatf("memory model errors %0d, tile table model errors %0d", mem_errors, ttab_errors));
    end
    if (poisoned_rsp != 0 && !expect_faults) begin
      fail($sformatf("%0d poisoned responses", poisoned_rsp));
    end
    // An ill-formed block that was used must have been rejected and reported, and a
    // well-formed one must have been taken at least once
    foreach (codec_tiles[key]) begin
      if (u_stage.last_seq.exists(key) && !lost.exists(key)) begin
        fail($sformatf("ill-formed block of tile key %h was used without a fault record", key));
      end
    end
    if (codec_pct != 0) begin
      int unsigned good_used;
      good_used = 0;
      foreach (good_blocks[key]) begin
        if (u_stage.last_seq.exists(key) && !lost.exists(key)) good_used++;
      end
      if (good_used == 0) fail("no well-formed block was used");
      $display("wz_dc_tb: blocks ill-formed %0d, well-formed %0d, well-formed used %0d", codec_tiles.size(),
               good_blocks.size(), good_used);
    end

    // A failed fill is logged by the memory interface only, and its tile comes back poisoned
    if (u_stage.faults_by_cause[FAULT_AXI_SLVERR] != 0 || u_stage.faults_by_cause[FAULT_AXI_DECERR] != 0) begin
      fail($sformatf(
           "cache logged %0d AXI fault records of its own",
           u_stage.faults_by_cause[FAULT_AXI_SLVERR] + u_stage.faults_by_cause[FAULT_AXI_DECERR]
           ));
    end
    foreach (u_mem.error_tiles[key]) begin
      if (!u_stage.poisoned_heads.exists(key)) begin
        fail($sformatf("tile key %h had a failed fill but never came back poisoned", key));
      end
    end
    if (expect_faults && faults_seen + u_mem.error_tiles.size() + u_mem.wb_error_tiles.size() == 0) begin
      fail("error injection produced no fault record");
    end
    // Every failed fill or write-back must reach HiZ as a poison request
    if (resets == 0) begin
      foreach (u_mem.error_tiles[key]) begin
        if (!hiz_poisoned.exists(key)) begin
          fail($sformatf("tile key %h failed a fill but HiZ was not told to poison it", key));
        end
      end
      foreach (u_mem.wb_error_tiles[key]) begin
        if (!hiz_poisoned.exists(key)) begin
          fail($sformatf("tile key %h failed a write-back but HiZ was not told to poison it", key));
        end
      end
    end
    if (hiz_coupled) begin
      if (u_stage.no_access_heads == 0) begin
        fail("no packet of a poisoned tile left the tag stage");
      end
      $display("wz_dc_tb: %0d tiles poisoned at HiZ, %0d packets of poisoned tiles with no tile access",
               hiz_poisoned.size(), u_stage.no_access_heads);
    end
    if (!expect_faults && resets == 0 && mem_writes != 0 && reports_exact == 0) begin
      fail("tiles were written back without an exact range report");
    end
    if (do_protect) begin
      if (control_length_flips && (feed_doubles == 0 || feed_double_seen == 0)) begin
        fail($sformatf("feed records: %0d double flips, %0d detected", feed_doubles, feed_double_seen));
      end
      if (control_doubles == 0 || control_double_seen == 0 || control_poison_late != 0) begin
        fail($sformatf("write-buffer control words: %0d double flips, %0d detected, %0d poisoned late",
                       control_doubles, control_double_seen, control_poison_late));
      end
      foreach (protect_tiles[key]) begin
        if (!lost.exists(key) || !hiz_poisoned.exists(key)) begin
          fail($sformatf("tile key %h with a tag parity error: logged %0d, poisoned %0d", key, lost.exists(key),
                         hiz_poisoned.exists(key)));
        end
      end
      foreach (queue_tiles[key]) begin
        if (!lost.exists(key) || !hiz_poisoned.exists(key)) begin
          fail($sformatf("tile key %h behind a queue parity error: logged %0d, poisoned %0d", key, lost.exists(key),
                         hiz_poisoned.exists(key)));
        end
      end
      if (u_stage.faults_by_cause[FAULT_ECC_STORE] == 0 || u_stage.faults_by_cause[FAULT_WB_ERROR] == 0 ||
          u_stage.faults_by_cause[FAULT_ECC_TAG] < protect_tiles.size() + 1 || beats_dropped == 0) begin
        fail($sformatf(
             "protection faults: tag or map %0d, queue %0d, write buffer %0d, beats dropped %0d",
             u_stage.faults_by_cause[FAULT_ECC_TAG],
             u_stage.faults_by_cause[FAULT_ECC_STORE],
             u_stage.faults_by_cause[FAULT_WB_ERROR],
             beats_dropped
             ));
      end
      $display("wz_dc_tb: injected tag %0d, queue %0d, map %0d, write buffer %0d", protect_done[0], protect_done[1],
               protect_done[2], protect_done[3]);
      $display("wz_dc_tb: write-buffer control flips single %0d double %0d, doubles detected %0d", control_singles,
               control_doubles, control_double_seen);
      $display("wz_dc_tb: feed record double flips %0d, detected %0d", feed_doubles, feed_double_seen);
      $display("wz_dc_tb: poison queue tiles %0d, sent to HiZ %0d, entry poisons %0d", poison_queue_pushes,
               poison_queue_direct, poison_queue_entries);
      $display("wz_dc_tb: uncorrectable words of packets with no tile access poisoned at their entry %0d",
               poison_counted_no_tile);
      if (queue_no_tile && (poison_queue_direct == 0 || poison_counted_no_tile == 0)) begin
        fail($sformatf("packets with no tile access: %0d tiles sent from the poison queue, %0d poisoned at an entry",
                       poison_queue_direct, poison_counted_no_tile));
      end
      check_unit_count();
    end
    if (do_wait_poison) begin
      $display("wz_dc_tb: %0d waiting entries poisoned", wait_poisons);
      if (wait_poisons == 0) fail("no waiting entry was poisoned");
      foreach (wait_tiles[key]) begin
        tile_id_t t;
        t = key_tile(26'(key));
        if (!lost.exists(key) || !hiz_poisoned.exists(key) || u_ttab.get_state(t.surface, t.tile_x, t.tile_y) != TSTATE_RAW) begin
          fail($sformatf("waiting tile key %h: logged %0d, HiZ poisoned %0d, state %0d", key, lost.exists(key),
                         hiz_poisoned.exists(key), u_ttab.get_state(t.surface, t.tile_x, t.tile_y)));
        end
      end
      check_unit_count();
    end
    if (do_enc_first) begin
      check_enc_first();
    end
    if (do_dirty_flip && (dirty_flips < 10 || dirty_parity_seen == 0)) begin
      fail($sformatf("%0d dirty bits upset, %0d parity errors counted", dirty_flips, dirty_parity_seen));
    end
    if (dirty_parity_seen > dirty_flips) begin
      fail($sformatf("%0d dirty-bit parity errors counted for %0d upsets", dirty_parity_seen, dirty_flips));
    end
    if (do_dirty_flip && partial_requests == 0) begin
      fail("no raw tile was written in its dirty lines only");
    end
    if (writes_outstanding_max < writes_outstanding_min) begin
      fail($sformatf("at most %0d writes were outstanding, below %0d", writes_outstanding_max, writes_outstanding_min));
    end
    if (u_stage.packets_popped < packets_popped_min) begin
      fail($sformatf("%0d packets popped, below %0d", u_stage.packets_popped, packets_popped_min));
    end
    if (expect_evictions && ttab_updates == 0) begin
      fail("no tile was written back during traffic");
    end
    if (single_inject != 0 && corrected_seen == 0) begin
      fail("no correction was counted");
    end
    // A direct offer is decided and offered as the head in the cycle it is accepted
    if (test_name == "smoke" && u_stage.min_hit_latency > 0) begin
      fail($sformatf("hit latency through the tag stage is %0d cycles, above 0", u_stage.min_hit_latency));
    end
    if (lines_checked == 0 || reads_checked == 0) begin
      fail("nothing was checked");
    end
    if (hold_locks && pool_full_waits == 0) begin
      fail("the held locks never filled the pool of early port 0");
    end
    if (no_access_pct != 0 && u_stage.pinless_heads == 0) begin
      fail("no packet with no tile access left through the hit queue");
    end
    if (cull_pending_pct != 0 && u_stage.pending_heads == 0) begin
      fail("no provisionally culled packet left the tag stage");
    end
    if ((test_name == "random" || test_name == "evict") && pair_grants == 0) begin
      fail("no paired depth and stencil lock was granted");
    end

    $display("wz_dc_tb: packets %0d popped %0d (hit %0d miss %0d) reads %0d lines %0d lookups %0d write-backs %0d",
             u_stage.packets_sent, u_stage.packets_popped, u_stage.heads_hit, u_stage.heads_miss, reads_checked,
             lines_checked, ttab_lookups, ttab_updates);
    $display("wz_dc_tb: faults by cause: bank ECC %0d, AXI %0d, tag or map parity %0d, codec %0d, failed fills %0d",
             u_stage.faults_by_cause[FAULT_ECC_DCACHE], u_stage.faults_by_cause[FAULT_AXI_SLVERR],
             u_stage.faults_by_cause[FAULT_ECC_TAG], u_stage.faults_by_cause[FAULT_CODEC_REJECT],
             u_mem.error_tiles.size());
    $display("wz_dc_tb: write responses outstanding at most %0d, write beats without strobes %0d",
             writes_outstanding_max, beats_dropped);
    $display("wz_dc_tb: range reports exact %0d running %0d unchecked %0d, poison requests %0d", reports_exact,
             reports_running, reports_unchecked, poison_requests);
    $display("wz_dc_tb: paired lock grants %0d, refusals with a full pool %0d", pair_grants, pool_full_waits);
    $display("wz_dc_tb: clean evictions %0d, partial write requests %0d, dirty bits upset %0d, parity errors %0d",
             clean_evictions, partial_requests, dirty_flips, dirty_parity_seen);
    $display("wz_dc_tb: shortest hit path %0d cycles from descriptor to head", u_stage.min_hit_latency);
    $display("wz_dc_tb: pinless hit-queue packets %0d, provisional culls %0d", u_stage.pinless_heads,
             u_stage.pending_heads);
    $display("wz_dc_tb: write-back engine clean-tile reads %0.2f lines per clock (%0d lines in %0d cycles), %0.2f lines per encoder transfer (%0d transfers)",
             (wb_clean_cycles == 0) ? 0.0 : real'(wb_clean_lines) / real'(wb_clean_cycles), wb_clean_lines,
             wb_clean_cycles, (wb_enc_transfers == 0) ? 0.0 : real'(wb_enc_lines) / real'(wb_enc_transfers),
             wb_enc_transfers);
    $display("wz_dc_tb: full write queues %0d bank cycles, reads without a lock granted in them %0d, writes %0d",
             full_queue_cycles, full_queue_reads, full_queue_writes);
    $display("wz_dc_tb: at a full queue, locked reads refused %0d requester cycles, reads without a lock granted %0d",
             full_queue_locked_waits, full_queue_free_reads);
    if (test_name == "queuefull" && (full_queue_locked_waits == 0 || full_queue_free_reads == 0)) begin
      fail("queuefull: a full write queue refused no locked read or granted no read without a lock");
    end
    $display("wz_dc_tb: write-back engine clean-tile reads of planes of 16 lines or more %0.2f lines per clock (%0d lines in %0d cycles)",
             (wb_large_cycles == 0) ? 0.0 : real'(wb_large_lines) / real'(wb_large_cycles), wb_large_lines,
             wb_large_cycles);
    $display("wz_dc_tb: memory reads %0d writes %0d corrected %0d poisoned %0d faults %0d lost tiles %0d", mem_reads,
             mem_writes, corrected_seen, poisoned_rsp, faults_seen, lost.size());
    if (errors != 0) begin
      $fatal(1, "wz_dc_tb: FAILED with %0d errors", errors);
    end
    $display("wz_dc_tb: PASSED");
    $finish;
  end

endmodule
