// =============================================================================
// wz_dc_miss.sv : Depth cache miss tracker, fill buffer and fill writer
// =============================================================================

// The fill buffer is a ring of lines shared by every miss entry. Space is reserved
// when a plane's read is requested and given back in request order, so a plane that
// completes early keeps its lines until the older ones drain. Each 64-bit word of the
// buffer carries SECDED, and an uncorrectable word poisons the tile. A compressed block
// leaves the buffer one beat per clock through the decoder, whose raw beats are paired
// into lines beside the lines of raw and cleared tiles. A block that breaks a rule seen
// on one beat is rejected as it arrives and never reaches the decoder.
module wz_dc_miss
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Allocation at the tag stage
    input  logic     tags_miss_alloc_valid,
    input  dc_tile_t tags_miss_alloc,
    output logic     miss_tags_alloc_avail,

    // Completion
    output logic                                miss_tags_fill_done_valid,
    output logic            [CACHE_ENTRY_W-1:0] miss_tags_fill_done_entry,
    output logic                                miss_tags_fill_done_poisoned,
    output wz_fault_cause_e                     miss_tags_fill_done_cause,
    output logic                                miss_tags_fill_done_raw,
    output logic                                cache_ctrl_tile_filled,

    // Tile table
    output logic            cache_ttab_lookup_valid,
    input  logic            ttab_cache_lookup_ready,
    output wz_ttab_lookup_t cache_ttab_lookup,
    input  logic            ttab_cache_state_valid,
    input  wz_ttab_state_t  ttab_cache_state,

    // Memory reads
    output logic          cache_mem_rd_valid,
    input  logic          mem_cache_rd_ready,
    output wz_mem_req_t   cache_mem_rd_req,
    input  logic          mem_cache_rdata_valid,
    input  wz_mem_rdata_t mem_cache_rdata,

    // Fill writes into the banks
    output logic         [CODEC_LINES-1:0] miss_arb_valid,
    output dc_bank_req_t [CODEC_LINES-1:0] miss_arb_req,
    input  logic         [CODEC_LINES-1:0] arb_miss_grant,

    // Decoder
    output logic               miss_codec_dec_valid,
    input  logic               codec_miss_dec_ready,
    output wz_codec_dec_tile_t miss_codec_dec_tile,
    output wz_codec_beat_t     miss_codec_dec_beat,
    input  logic               codec_miss_dec_valid,
    output logic               miss_codec_dec_ready,
    input  wz_codec_dec_lines_t codec_miss_dec_lines,
    input  logic               codec_miss_dec_idle,

    // Fill buffer correction
    output logic miss_ctrl_ecc_corrected,

    // Checker view
    output logic [dc_miss_entries(DCACHE_KB)-1:0]      miss_chk_active,
    output logic [dc_miss_entries(DCACHE_KB)-1:0][6:0] miss_chk_beats_expected,
    output logic [dc_miss_entries(DCACHE_KB)-1:0][6:0] miss_chk_beats_received,
    output logic                                       miss_chk_state_unexpected,
    output logic                                       miss_chk_overflow,
    output logic [dc_miss_entries(DCACHE_KB)-1:0]      miss_chk_early_free,

    output logic miss_idle
);

  localparam int unsigned Misses = dc_miss_entries(DCACHE_KB);
  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned FbLines = dc_fill_lines(DCACHE_KB);
  localparam int unsigned FbW = $clog2(FbLines);
  localparam int unsigned FbSlots = 1 << $clog2(2 * Misses);
  localparam int unsigned FbSlotW = $clog2(FbSlots);
  localparam int unsigned FbWords = AXI_DATA_W / 64;
  localparam int unsigned FbCheckW = secded_check_w(64);
  localparam int unsigned FbCodeW = 64 + FbCheckW;
  localparam int unsigned HalfW = FbWords * FbCodeW;

  // Beats of a compressed block, a quarter or a half of the depth plane
  function automatic logic [6:0] block_beats(
      input wz_format_e format, input logic [1:0] samples_log2, input wz_tile_state_e state);
    logic [6:0] depth;
    depth = 7'({plane_lines(format, samples_log2, 1'b0), 1'b0});
    return (state == TSTATE_C41) ? depth >> 2 : depth >> 1;
  endfunction

  // The ring need not be a power of two, so offsets wrap explicitly
  function automatic logic [FbW-1:0] fb_add(input logic [FbW-1:0] base, input logic [6:0] offset);
    logic [FbW+1:0] sum;
    sum = (FbW + 2)'(base) + (FbW + 2)'(offset);
    if (sum >= (FbW + 2)'(FbLines)) begin
      sum = sum - (FbW + 2)'(FbLines);
    end
    return sum[FbW-1:0];
  endfunction

  // ===========================================================================
  // Miss entries
  // ===========================================================================

  logic            [Misses-1:0]              m_valid_q;
  dc_tile_t        [Misses-1:0]              m_tile_q;
  logic            [Misses-1:0][        6:0] m_recv_q;
  logic            [Misses-1:0][        6:0] m_expect_q;
  logic            [Misses-1:0][    FbW-1:0] m_base_q;
  logic            [Misses-1:0][    FbW-1:0] m_stencil_base_q;
  logic            [Misses-1:0][FbSlotW-1:0] m_slot_q;
  logic            [Misses-1:0][FbSlotW-1:0] m_stencil_slot_q;
  logic            [Misses-1:0][        1:0] m_planes_left_q;
  logic            [Misses-1:0]              m_error_q;
  wz_fault_cause_e [Misses-1:0]              m_cause_q;
  logic            [Misses-1:0]              m_done_q;
  logic            [Misses-1:0]              m_comp_q;
  logic            [Misses-1:0]              m_one_plane_q;
  logic            [Misses-1:0]              m_reject_q;
  wz_tile_state_e  [Misses-1:0]              m_tstate_q;
  logic            [Misses-1:0]                    m_parity_q;
  logic            [Misses-1:0][CACHE_ENTRY_W-1:0] m_entry_copy_q;
  logic            [Misses-1:0]                    m_record_bad;
  logic            [Misses-1:0][CACHE_ENTRY_W-1:0] m_write_entry;

  logic                                      free_valid_q;
  logic            [ MissW-1:0]              free_miss_q;
  logic            [Misses-1:0]              free_vec;

  always_comb begin
    for (int unsigned m = 0; m < Misses; m++) begin
      free_vec[m] = !m_valid_q[m] && !(tags_miss_alloc_valid && free_miss_q == MissW'(m));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_miss_q  <= '0;
    end else begin
      free_valid_q <= |free_vec;
      free_miss_q  <= '0;
      for (int m = Misses - 1; m >= 0; m--) begin
        if (free_vec[m]) begin
          free_miss_q <= MissW'(m);
        end
      end
    end
  end

  assign miss_tags_alloc_avail = free_valid_q;

  // Line writes take the entry from the copy once the record fails its parity, so a flip
  // in the record's cache-entry field never writes into units that another entry owns
  always_comb begin
    for (int unsigned m = 0; m < Misses; m++) begin
      m_record_bad[m]  = ^{m_tile_q[m], m_parity_q[m]};
      m_write_entry[m] = m_record_bad[m] ? m_entry_copy_q[m] : m_tile_q[m].entry;
    end
  end

  // ===========================================================================
  // Tile state lookup
  // ===========================================================================

  logic                        lookup_valid;
  logic [           MissW-1:0] lookup_miss;
  logic                        pending_valid;
  logic [           MissW-1:0] pending_miss;
  logic                        lookup_room;
  logic                        pending_room;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy not needed, every FIFO holds all entries
  logic [$clog2(Misses+1)-1:0] lookup_count;
  logic [$clog2(Misses+1)-1:0] pending_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wz_fifo #(
      .WIDTH(MissW),
      .DEPTH(Misses)
  ) u_lookup_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (tags_miss_alloc_valid),
      .fifo_in_ready (lookup_room),
      .fifo_in_data  (free_miss_q),
      .fifo_out_valid(lookup_valid),
      .fifo_out_ready(ttab_cache_lookup_ready),
      .fifo_out_data (lookup_miss),
      .fifo_count    (lookup_count)
  );

  assign cache_ttab_lookup_valid       = lookup_valid;
  assign cache_ttab_lookup.cache_entry = m_tile_q[lookup_miss].entry;
  assign cache_ttab_lookup.surface     = m_tile_q[lookup_miss].surface;
  assign cache_ttab_lookup.tile_x      = m_tile_q[lookup_miss].tile_x;
  assign cache_ttab_lookup.tile_y      = m_tile_q[lookup_miss].tile_y;

  wz_fifo #(
      .WIDTH(MissW),
      .DEPTH(Misses)
  ) u_pending_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (lookup_valid && ttab_cache_lookup_ready),
      .fifo_in_ready (pending_room),
      .fifo_in_data  (lookup_miss),
      .fifo_out_valid(pending_valid),
      .fifo_out_ready(ttab_cache_state_valid),
      .fifo_out_data (pending_miss),
      .fifo_count    (pending_count)
  );

  assign miss_chk_state_unexpected = ttab_cache_state_valid &&
      (!pending_valid || ttab_cache_state.cache_entry != m_tile_q[pending_miss].entry);

  // State decides the fill
  logic state_clear;
  logic state_raw;
  logic state_comp;
  logic state_read;
  logic state_poisoned;

  assign state_poisoned = ttab_cache_state_valid && ttab_cache_state.poisoned;
  assign state_comp     = ttab_cache_state_valid && !ttab_cache_state.poisoned &&
      (ttab_cache_state.state == TSTATE_C41 || ttab_cache_state.state == TSTATE_C21);
  assign state_clear    = ttab_cache_state_valid && !ttab_cache_state.poisoned &&
      (ttab_cache_state.state == TSTATE_CLEARED);
  assign state_raw = ttab_cache_state_valid && !ttab_cache_state.poisoned && (ttab_cache_state.state == TSTATE_RAW);
  assign state_read = state_raw || state_comp;

  // ===========================================================================
  // Memory read requests
  // ===========================================================================

  logic                        read_valid;
  logic [           MissW-1:0] read_miss;
  logic                        read_pop;
  logic                        clear_valid;
  logic [           MissW-1:0] clear_miss;
  logic                        clear_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy not needed, every FIFO holds all entries
  logic [$clog2(Misses+1)-1:0] read_count;
  logic [$clog2(Misses+1)-1:0] clear_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        read_room;
  logic                        clear_room;

  wz_fifo #(
      .WIDTH(MissW),
      .DEPTH(Misses)
  ) u_read_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (state_read),
      .fifo_in_ready (read_room),
      .fifo_in_data  (pending_miss),
      .fifo_out_valid(read_valid),
      .fifo_out_ready(read_pop),
      .fifo_out_data (read_miss),
      .fifo_count    (read_count)
  );

  wz_fifo #(
      .WIDTH(MissW),
      .DEPTH(Misses)
  ) u_clear_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (state_clear),
      .fifo_in_ready (clear_room),
      .fifo_in_data  (pending_miss),
      .fifo_out_valid(clear_valid),
      .fifo_out_ready(clear_pop),
      .fifo_out_data (clear_miss),
      .fifo_count    (clear_count)
  );

  // Ring of fill buffer lines
  logic     [    FbW-1:0]      fb_tail_q;
  logic     [      FbW:0]      fb_free_q;
  logic     [FbSlots-1:0][6:0] slot_lines_q;
  logic     [FbSlots-1:0]      slot_done_q;
  logic     [FbSlotW-1:0]      slot_head_q;
  logic     [FbSlotW-1:0]      slot_tail_q;
  logic     [  FbSlotW:0]      slot_count_q;
  logic                        slot_release;
  logic                        slot_finish;
  logic     [FbSlotW-1:0]      slot_finish_idx;
  logic                        feed_finish;
  logic     [FbSlotW-1:0]      feed_finish_idx;
  logic                        skip_finish;
  logic     [FbSlotW-1:0]      skip_finish_idx;

  // Request register
  logic                        rd_req_valid_q;
  logic                        rd_stencil_q;
  logic                        rd_load;
  logic                        rd_plane_stencil;
  logic                        rd_comp;
  logic     [        6:0]      rd_beats;
  logic     [        5:0]      rd_lines;
  /* verilator lint_off UNUSEDSIGNAL */  // entry and draw index not part of the request
  dc_tile_t                    rd_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_tile = m_tile_q[read_miss];
  assign rd_plane_stencil = rd_stencil_q;
  assign rd_comp = m_comp_q[read_miss];
  assign rd_beats = rd_comp ? block_beats(
      rd_tile.format, rd_tile.samples_log2, m_tstate_q[read_miss]
  ) : 7'({plane_lines(
      rd_tile.format, rd_tile.samples_log2, rd_plane_stencil
  ), 1'b0});
  assign rd_lines = 6'((rd_beats + 7'd1) >> 1);
  assign rd_load = read_valid && (!rd_req_valid_q || mem_cache_rd_ready) &&
      (fb_free_q >= (FbW + 1)'(rd_lines)) && (slot_count_q < (FbSlotW + 1)'(FbSlots));
  assign read_pop = rd_load && (rd_comp || rd_plane_stencil || !has_stencil_plane(rd_tile.format));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_valid_q <= 1'b0;
      rd_stencil_q   <= 1'b0;
    end else begin
      if (rd_load) begin
        rd_req_valid_q <= 1'b1;
        rd_stencil_q   <= !read_pop;
      end else if (mem_cache_rd_ready) begin
        rd_req_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_load) begin
      cache_mem_rd_req.id         <= AXI_ID_W'(read_miss);
      cache_mem_rd_req.obj        <= rd_plane_stencil ? OBJ_STENCIL : OBJ_DEPTH;
      cache_mem_rd_req.surface    <= rd_tile.surface;
      cache_mem_rd_req.tile_x     <= rd_tile.tile_x;
      cache_mem_rd_req.tile_y     <= rd_tile.tile_y;
      cache_mem_rd_req.first_beat <= '0;
      cache_mem_rd_req.beats      <= rd_beats;
    end
  end

  assign cache_mem_rd_valid = rd_req_valid_q;

  assign slot_release = (slot_count_q != '0) && slot_done_q[slot_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fb_tail_q    <= '0;
      fb_free_q    <= (FbW + 1)'(FbLines);
      slot_head_q  <= '0;
      slot_tail_q  <= '0;
      slot_count_q <= '0;
      slot_done_q  <= '0;
      slot_lines_q <= '0;
    end else begin
      if (rd_load) begin
        fb_tail_q                 <= fb_add(fb_tail_q, 7'(rd_lines));
        slot_tail_q               <= slot_tail_q + 1'b1;
        slot_lines_q[slot_tail_q] <= 7'(rd_lines);
        slot_done_q[slot_tail_q]  <= 1'b0;
      end
      if (slot_finish) begin
        slot_done_q[slot_finish_idx] <= 1'b1;
      end
      if (feed_finish) begin
        slot_done_q[feed_finish_idx] <= 1'b1;
      end
      if (skip_finish) begin
        slot_done_q[skip_finish_idx] <= 1'b1;
      end
      if (slot_release) begin
        slot_head_q <= slot_head_q + 1'b1;
      end
      fb_free_q <= fb_free_q - (rd_load ? (FbW + 1)'(rd_lines) : '0) +
          (slot_release ? (FbW + 1)'(slot_lines_q[slot_head_q]) : '0);
      slot_count_q <= slot_count_q + (FbSlotW + 1)'(rd_load) - (FbSlotW + 1)'(slot_release);
    end
  end

  // ===========================================================================
  // Read data into the fill buffer
  // ===========================================================================

  logic                      beat_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // beats are counted per id, so the beat index is not used
  wz_mem_rdata_t             beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [MissW-1:0] beat_miss;
  logic          [      6:0] beat_count;
  logic          [      6:0] beat_depth_total;
  logic                      beat_stencil;
  logic          [      6:0] beat_in_plane;
  logic          [  FbW-1:0] beat_line;
  logic                      beat_plane_end;
  logic          [HalfW-1:0] beat_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= mem_cache_rdata_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_cache_rdata_valid) begin
      beat_q <= mem_cache_rdata;
    end
  end

  assign beat_miss = beat_q.id[MissW-1:0];
  assign beat_count = m_recv_q[beat_miss];
  assign beat_depth_total = m_comp_q[beat_miss] ? block_beats(
      m_tile_q[beat_miss].format, m_tile_q[beat_miss].samples_log2, m_tstate_q[beat_miss]
  ) : {plane_lines(
      m_tile_q[beat_miss].format, m_tile_q[beat_miss].samples_log2, 1'b0
  ), 1'b0};
  assign beat_stencil = !m_comp_q[beat_miss] && (beat_count >= beat_depth_total);
  assign beat_in_plane = beat_stencil ? (beat_count - beat_depth_total) : beat_count;
  assign beat_line = fb_add(
      beat_stencil ? m_stencil_base_q[beat_miss] : m_base_q[beat_miss], 7'(beat_in_plane[6:1])
  );
  // Arrival check of compressed beats
  logic beat_one_plane;
  logic beat_rule_bad;
  logic beat_reject;
  logic beat_skip;

  wz_codec_arrival u_arrival (
      .arrival_format        (m_tile_q[beat_miss].format),
      .arrival_state         (m_tstate_q[beat_miss]),
      .arrival_beat          (beat_count),
      .arrival_data          (beat_q.data),
      .arrival_one_plane_held(m_one_plane_q[beat_miss]),
      .arrival_one_plane     (beat_one_plane),
      .arrival_bad           (beat_rule_bad)
  );

  // A rejected block's last beat ends its fill, so its lines are never drained
  assign beat_reject = m_comp_q[beat_miss] && !beat_q.error && (beat_rule_bad || m_reject_q[beat_miss]);
  assign beat_skip = beat_valid_q && beat_plane_end && beat_reject;
  assign skip_finish = beat_skip;
  assign skip_finish_idx = m_slot_q[beat_miss];

  assign beat_plane_end = beat_stencil ? (beat_in_plane == 7'({plane_lines(
      m_tile_q[beat_miss].format, m_tile_q[beat_miss].samples_log2, 1'b1
  ), 1'b0} - 7'd1)) : (beat_in_plane == beat_depth_total - 7'd1);

  // Check bits per 64-bit word
  for (genvar w = 0; w < FbWords; w++) begin : g_fb_enc
    logic [FbCheckW-1:0] check;

    wz_secded_enc #(
        .DATA_W(64)
    ) u_enc (
        .enc_data (beat_q.data[w*64+:64]),
        .enc_check(check)
    );

    assign beat_word[w*FbCodeW+:FbCodeW] = {check, beat_q.data[w*64+:64]};
  end

  // Four RAMs, by the parity of the ring line and the half of the line (RAM 2p+h), so
  // that two consecutive lines are read in one cycle. The ring length is even.
  localparam int unsigned FbRows = FbLines / 2;
  localparam int unsigned FbRowW = $clog2(FbRows);

  if (FbLines % 2 != 0) begin : g_fb_error
    $error("wz_dc_miss: fill buffer of %0d lines is not even", FbLines);
  end

  logic [    3:0]                      fb_read;
  logic [FbW-1:0]                      fb_raddr;
  logic [FbW-1:0]                      fb_raddr_next;
  logic [    3:0][     HalfW-1:0]      fb_rdata;
  logic [    3:0][AXI_DATA_W-1:0]      fb_ram_fixed;
  logic [    3:0][   FbWords-1:0]      fb_ram_single;
  logic [    3:0][   FbWords-1:0]      fb_ram_double;

  for (genvar k = 0; k < 4; k++) begin : g_fb
    logic [FbRowW-1:0] raddr;

    for (genvar w = 0; w < FbWords; w++) begin : g_dec
      wz_secded_dec #(
          .DATA_W(64)
      ) u_dec (
          .dec_data      (fb_rdata[k][w*FbCodeW+:64]),
          .dec_check     (fb_rdata[k][w*FbCodeW+64+:FbCheckW]),
          .dec_data_fixed(fb_ram_fixed[k][w*64+:64]),
          .dec_single    (fb_ram_single[k][w]),
          .dec_double    (fb_ram_double[k][w])
      );
    end

    assign raddr = FbRowW'(((k / 2) == int'(fb_raddr[0])) ? (fb_raddr >> 1) : (fb_raddr_next >> 1));

    wz_ram_1r1w #(
        .DEPTH(FbRows),
        .WIDTH(HalfW)
    ) u_fb (
        .clk      (clk),
        .ram_write(beat_valid_q && (beat_line[0] == 1'(k / 2)) && (beat_in_plane[0] == 1'(k % 2))),
        .ram_waddr(FbRowW'(beat_line >> 1)),
        .ram_wdata(beat_word),
        .ram_read (fb_read[k]),
        .ram_raddr(raddr),
        .ram_rdata(fb_rdata[k])
    );
  end

  // Drain jobs, one per completed plane
  logic                          drain_valid;
  logic [               MissW:0] drain_job;
  logic                          drain_pop;
  logic                          drain_room;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy not needed, two planes per entry at most
  logic [$clog2(2*Misses+1)-1:0] drain_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wz_fifo #(
      .WIDTH(MissW + 1),
      .DEPTH(2 * Misses)
  ) u_drain_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (beat_valid_q && beat_plane_end && !beat_skip),
      .fifo_in_ready (drain_room),
      .fifo_in_data  ({beat_stencil, beat_miss}),
      .fifo_out_valid(drain_valid),
      .fifo_out_ready(drain_pop),
      .fifo_out_data (drain_job),
      .fifo_count    (drain_count)
  );

  // ===========================================================================
  // Fill writer
  // ===========================================================================

  // A raw or cleared plane moves two lines per entry, the second one line above the first
  typedef struct packed {
    wz_line_addr_t     addr;
    logic [LINE_W-1:0] data;
    logic [LINE_W-1:0] data1;
    logic              pair;
    logic              bad;
    logic              last;
    logic              drain;
    logic [MissW-1:0]  miss;
  } fill_line_t;

  logic                   job_active_q;
  logic                   job_drain_q;
  logic                   job_comp_q;
  logic                   job_stencil_q;
  logic       [MissW-1:0] job_miss_q;
  logic       [      5:0] job_line_q;
  logic       [      5:0] job_lines;
  logic                   job_start_drain;
  logic                   job_start_clear;
  logic                   job_step;
  logic                   job_two;
  logic                   job_step_end;
  logic                   job_feed;
  logic                   job_plane_end;
  logic                   job_end;
  /* verilator lint_off UNUSEDSIGNAL */  // tile coordinates not needed by the writer
  dc_tile_t               job_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                   out_valid;
  fill_line_t             out_line;
  logic                   out_room;
  logic       [      1:0] out_count;
  logic                   out_grant;
  logic                   stage_valid_q;
  fill_line_t             stage_q;
  fill_line_t             stage_line;
  logic                   stage_fb_q;
  logic                   stage_parity_q;
  logic [1:0][AXI_DATA_W-1:0] fb_first;
  logic [1:0][AXI_DATA_W-1:0] fb_second;
  logic                   fb_first_bad;
  logic                   fb_second_bad;
  logic                   fb_first_single;
  logic                   fb_second_single;
  logic       [      1:0] credit;
  logic       [      1:0] feed_credit;
  logic                   order_room;

  // A compressed job counts block beats in job_line_q, one buffer half per step
  assign job_tile = m_tile_q[job_miss_q];
  assign job_lines = job_comp_q ? 6'(block_beats(
      job_tile.format, job_tile.samples_log2, m_tstate_q[job_miss_q]
  )) : plane_lines(
      job_tile.format, job_tile.samples_log2, job_stencil_q
  );
  assign credit = out_count + 2'(stage_valid_q) - 2'(out_grant);

  assign job_start_drain = !job_active_q && drain_valid && (!m_comp_q[drain_job[MissW-1:0]] || order_room);
  assign job_start_clear = !job_active_q && !drain_valid && clear_valid;
  assign drain_pop = job_start_drain;
  assign clear_pop = job_start_clear;
  assign job_step = job_active_q && !job_comp_q && (credit < 2'd2);
  assign job_feed = job_active_q && job_comp_q && (feed_credit < 2'd2);
  assign job_plane_end = (job_line_q == job_lines - 6'd1);
  assign job_two = !job_comp_q && !job_plane_end;
  assign job_step_end = job_two ? (job_line_q + 6'd2 == job_lines) : job_plane_end;
  assign job_end = (job_feed && job_plane_end) || (job_step && job_step_end && (job_drain_q || job_stencil_q ||
      !has_stencil_plane(
      job_tile.format
  )));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q  <= 1'b0;
      job_drain_q   <= 1'b0;
      job_comp_q    <= 1'b0;
      job_stencil_q <= 1'b0;
      job_miss_q    <= '0;
      job_line_q    <= '0;
    end else begin
      if (job_start_drain) begin
        job_active_q  <= 1'b1;
        job_drain_q   <= 1'b1;
        job_comp_q    <= m_comp_q[drain_job[MissW-1:0]];
        job_stencil_q <= drain_job[MissW];
        job_miss_q    <= drain_job[MissW-1:0];
        job_line_q    <= '0;
      end else if (job_start_clear) begin
        job_active_q  <= 1'b1;
        job_drain_q   <= 1'b0;
        job_comp_q    <= 1'b0;
        job_stencil_q <= 1'b0;
        job_miss_q    <= clear_miss;
        job_line_q    <= '0;
      end else if (job_end) begin
        job_active_q <= 1'b0;
      end else if (job_step && job_step_end) begin
        job_stencil_q <= 1'b1;
        job_line_q    <= '0;
      end else if (job_step) begin
        job_line_q <= job_line_q + (job_two ? 6'd2 : 6'd1);
      end else if (job_feed) begin
        job_line_q <= job_line_q + 1'b1;
      end
    end
  end

  // Buffer read, or clear value, for the next line
  assign fb_raddr = fb_add(
      job_stencil_q ? m_stencil_base_q[job_miss_q] : m_base_q[job_miss_q],
      job_comp_q ? 7'(job_line_q[5:1]) : 7'(job_line_q)
  );
  assign fb_raddr_next = fb_add(
      job_stencil_q ? m_stencil_base_q[job_miss_q] : m_base_q[job_miss_q], 7'(job_line_q) | 7'd1
  );

  // A drain reads both halves of its lines, and a feed both halves of one line
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      fb_read[k] = ((job_step && job_drain_q) || job_feed) && (((k / 2) == 32'(fb_raddr[0])) || (job_step && job_two));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= job_step;
    end
  end

  always_ff @(posedge clk) begin
    if (job_step) begin
      stage_q.addr.cache_entry <= m_write_entry[job_miss_q];
      stage_q.addr.stencil_plane <= job_stencil_q;
      stage_q.addr.line <= LINE_IN_TILE_W'(job_line_q);
      stage_q.data <= clear_line(
          job_tile.format,
          job_stencil_q,
          front_all_surface[job_tile.surface].clear_depth,
          front_all_surface[job_tile.surface].clear_stencil
      );
      stage_q.data1 <= clear_line(
          job_tile.format,
          job_stencil_q,
          front_all_surface[job_tile.surface].clear_depth,
          front_all_surface[job_tile.surface].clear_stencil
      );
      stage_q.pair <= job_two;
      stage_q.bad <= 1'b0;
      stage_q.last <= job_drain_q ? job_step_end : job_end;
      stage_q.drain <= job_drain_q;
      stage_q.miss <= job_miss_q;
      stage_fb_q <= job_drain_q;
      stage_parity_q <= fb_raddr[0];
    end
  end

  // Buffer lines in ring order: the first from the RAMs of its parity, the second from the others
  assign fb_first         = stage_parity_q ? fb_ram_fixed[3:2] : fb_ram_fixed[1:0];
  assign fb_second        = stage_parity_q ? fb_ram_fixed[1:0] : fb_ram_fixed[3:2];
  assign fb_first_bad     = stage_parity_q ? |fb_ram_double[3:2] : |fb_ram_double[1:0];
  assign fb_second_bad    = stage_parity_q ? |fb_ram_double[1:0] : |fb_ram_double[3:2];
  assign fb_first_single  = stage_parity_q ? |fb_ram_single[3:2] : |fb_ram_single[1:0];
  assign fb_second_single = stage_parity_q ? |fb_ram_single[1:0] : |fb_ram_single[3:2];

  always_comb begin
    stage_line = stage_q;
    if (stage_fb_q) begin
      stage_line.data  = {fb_first[1], fb_first[0]};
      stage_line.data1 = {fb_second[1], fb_second[0]};
      stage_line.bad   = fb_first_bad || (stage_q.pair && fb_second_bad);
    end
  end

  wz_fifo #(
      .WIDTH($bits(fill_line_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (stage_valid_q),
      .fifo_in_ready (out_room),
      .fifo_in_data  (stage_line),
      .fifo_out_valid(out_valid),
      .fifo_out_ready(out_grant),
      .fifo_out_data (out_line),
      .fifo_count    (out_count)
  );

  // ===========================================================================
  // Decoder feed
  // ===========================================================================

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
    logic [MissW-1:0]      miss;
  } feed_beat_t;

  logic                              feed_stage_valid_q;
  logic                              feed_stage_high_q;
  logic                              feed_stage_parity_q;
  logic                              feed_stage_last_q;
  logic       [           MissW-1:0] feed_stage_miss_q;
  feed_beat_t                        feed_in;
  logic                              feed_bad;
  feed_beat_t                        feed_out;
  logic                              feed_valid;
  logic                              feed_room;
  logic       [                 1:0] feed_count;
  logic                              feed_pop;
  logic                              order_valid;
  logic       [           MissW-1:0] order_miss;
  logic                              order_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy not needed, the FIFO holds every entry
  logic       [$clog2(Misses+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign feed_credit = feed_count + 2'(feed_stage_valid_q) - 2'(feed_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_stage_valid_q <= 1'b0;
    end else begin
      feed_stage_valid_q <= job_feed;
    end
  end

  always_ff @(posedge clk) begin
    if (job_feed) begin
      feed_stage_high_q <= job_line_q[0];
      feed_stage_parity_q <= fb_raddr[0];
      feed_stage_last_q <= job_plane_end;
      feed_stage_miss_q <= job_miss_q;
    end
  end

  logic [1:0] feed_ram;

  assign feed_ram     = {feed_stage_parity_q, feed_stage_high_q};
  assign feed_in.data = fb_ram_fixed[feed_ram];
  assign feed_in.last = feed_stage_last_q;
  assign feed_in.miss = feed_stage_miss_q;
  assign feed_bad     = |fb_ram_double[feed_ram];

  wz_fifo #(
      .WIDTH($bits(feed_beat_t)),
      .DEPTH(2)
  ) u_feed_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (feed_stage_valid_q),
      .fifo_in_ready (feed_room),
      .fifo_in_data  (feed_in),
      .fifo_out_valid(feed_valid),
      .fifo_out_ready(feed_pop),
      .fifo_out_data (feed_out),
      .fifo_count    (feed_count)
  );

  assign miss_codec_dec_valid             = feed_valid;
  assign miss_codec_dec_tile.format       = m_tile_q[feed_out.miss].format;
  assign miss_codec_dec_tile.samples_log2 = m_tile_q[feed_out.miss].samples_log2;
  assign miss_codec_dec_tile.state        = m_tstate_q[feed_out.miss];
  assign miss_codec_dec_beat.data         = feed_out.data;
  assign miss_codec_dec_beat.last         = feed_out.last;
  assign feed_pop                         = feed_valid && codec_miss_dec_ready;

  // Blocks leave the decoder in the order they went in
  wz_fifo #(
      .WIDTH(MissW),
      .DEPTH(Misses)
  ) u_order_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (job_start_drain && m_comp_q[drain_job[MissW-1:0]]),
      .fifo_in_ready (order_room),
      .fifo_in_data  (drain_job[MissW-1:0]),
      .fifo_out_valid(order_valid),
      .fifo_out_ready(order_pop),
      .fifo_out_data (order_miss),
      .fifo_count    (order_count)
  );

  // A drain reads both halves and a feed one, and the two never share a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_ctrl_ecc_corrected <= 1'b0;
    end else begin
      miss_ctrl_ecc_corrected <= (stage_valid_q && stage_fb_q && (fb_first_single || (stage_q.pair && fb_second_single)) &&
          !stage_line.bad) || (feed_stage_valid_q && (|fb_ram_single[feed_ram]) && !(|fb_ram_double[feed_ram]));
    end
  end

  // ===========================================================================
  // Decoded lines, two per transfer
  // ===========================================================================

  typedef struct packed {
    wz_line_addr_t                      addr;
    logic [CODEC_LINES-1:0][LINE_W-1:0] data;
    logic                               pair;
    logic                               last;
    logic                               reject;
    logic                               error;
    logic [MissW-1:0]                   miss;
  } dec_line_t;

  logic      [5:0] dec_count_q;
  logic      [5:0] dec_depth_lines;
  logic      [LINE_IN_TILE_W-1:0] dec_in_plane;
  logic            dec_accept;
  logic            dec_push;
  dec_line_t       dec_in;
  dec_line_t       dline;
  logic            dline_valid;
  logic            dline_room;
  logic            dline_grant;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy not needed, the grant drains it
  logic      [1:0] dline_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dec_depth_lines = plane_lines(m_tile_q[order_miss].format, m_tile_q[order_miss].samples_log2, 1'b0);
  assign dec_in_plane = LINE_IN_TILE_W'(codec_miss_dec_lines.stencil_plane ? dec_count_q - dec_depth_lines :
                                                                            dec_count_q);
  // A block found bad before its last transfer is dropped from that transfer on, and its
  // fill ends once the lines already queued have left, so the fault record does not wait
  // for the rest of the expansion
  logic [Misses-1:0] m_early_q;
  logic [Misses-1:0] m_early_sent_q;
  logic              dec_bad;
  logic              early_start;
  logic              early_done_valid;
  logic [ MissW-1:0] early_done_miss;

  assign dec_bad = codec_miss_dec_lines.reject || codec_miss_dec_lines.error;
  assign miss_codec_dec_ready = order_valid && dline_room;
  assign dec_accept = codec_miss_dec_valid && miss_codec_dec_ready;
  assign early_start = dec_accept && dec_bad && !codec_miss_dec_lines.last && !m_early_q[order_miss];
  assign dec_push = dec_accept && !m_early_q[order_miss] && !early_start;
  assign order_pop = dec_accept && codec_miss_dec_lines.last;

  always_comb begin
    early_done_valid = 1'b0;
    early_done_miss  = '0;
    for (int m = Misses - 1; m >= 0; m--) begin
      if (m_early_q[m] && !m_early_sent_q[m]) begin
        early_done_valid = 1'b1;
        early_done_miss  = MissW'(m);
      end
    end
    early_done_valid = early_done_valid && !dline_valid;
  end

  assign dec_in.addr.cache_entry = m_write_entry[order_miss];
  assign dec_in.addr.stencil_plane = codec_miss_dec_lines.stencil_plane;
  assign dec_in.addr.line = dec_in_plane;
  assign dec_in.data = codec_miss_dec_lines.data;
  assign dec_in.pair = codec_miss_dec_lines.pair;
  assign dec_in.last = codec_miss_dec_lines.last;
  assign dec_in.reject = codec_miss_dec_lines.reject;
  assign dec_in.error = codec_miss_dec_lines.error;
  assign dec_in.miss = order_miss;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_count_q <= '0;
    end else if (dec_accept) begin
      dec_count_q <= codec_miss_dec_lines.last ? '0 : dec_count_q + (codec_miss_dec_lines.pair ? 6'd2 : 6'd1);
    end
  end

  wz_fifo #(
      .WIDTH($bits(dec_line_t)),
      .DEPTH(2)
  ) u_dline_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (dec_push),
      .fifo_in_ready (dline_room),
      .fifo_in_data  (dec_in),
      .fifo_out_valid(dline_valid),
      .fifo_out_ready(dline_grant),
      .fifo_out_data (dline),
      .fifo_count    (dline_count)
  );

  // ===========================================================================
  // Bank write ports
  // ===========================================================================

  // The two ports carry the two lines of either a decoder transfer or a direct entry, and
  // the two sources take turns when both wait. The lines of one transfer are granted
  // apart, and its source keeps the ports until both are in.
  logic prefer_dec_q;
  logic sel_dec;
  logic dline_sent_q [CODEC_LINES];
  logic dline_want   [CODEC_LINES];
  logic dline_line_in[CODEC_LINES];
  logic out_sent_q   [CODEC_LINES];
  logic out_want     [CODEC_LINES];
  logic out_line_in  [CODEC_LINES];
  logic out_started;
  logic dline_started;

  assign dline_want[0]    = dline_valid && !dline_sent_q[0];
  assign dline_want[1]    = dline_valid && dline.pair && !dline_sent_q[1];
  assign out_want[0]      = out_valid && !out_sent_q[0];
  assign out_want[1]      = out_valid && out_line.pair && !out_sent_q[1];
  assign out_started      = out_sent_q[0] || out_sent_q[1];
  assign dline_started    = dline_sent_q[0] || dline_sent_q[1];
  assign sel_dec          = dline_valid && !out_started && (!out_valid || prefer_dec_q || dline_started);
  assign dline_line_in[0] = dline_sent_q[0] || (arb_miss_grant[0] && sel_dec);
  assign dline_line_in[1] = !dline.pair || dline_sent_q[1] || (arb_miss_grant[1] && sel_dec);
  assign dline_grant      = dline_valid && sel_dec && dline_line_in[0] && dline_line_in[1];
  assign out_line_in[0]   = out_sent_q[0] || (arb_miss_grant[0] && !sel_dec);
  assign out_line_in[1]   = !out_line.pair || out_sent_q[1] || (arb_miss_grant[1] && !sel_dec);
  assign out_grant        = out_valid && !sel_dec && out_line_in[0] && out_line_in[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_dec_q <= 1'b0;
      for (int unsigned line = 0; line < CODEC_LINES; line++) begin
        dline_sent_q[line] <= 1'b0;
        out_sent_q[line]   <= 1'b0;
      end
    end else begin
      if (dline_grant || out_grant) begin
        prefer_dec_q <= !sel_dec;
      end
      for (int unsigned line = 0; line < CODEC_LINES; line++) begin
        dline_sent_q[line] <= dline_valid && !dline_grant && dline_line_in[line];
        out_sent_q[line]   <= out_valid && !out_grant && out_line_in[line];
      end
    end
  end

  always_comb begin
    miss_arb_valid[0]         = sel_dec ? dline_want[0] : out_want[0];
    miss_arb_req[0].write     = 1'b1;
    miss_arb_req[0].addr      = sel_dec ? dline.addr : out_line.addr;
    miss_arb_req[0].lock      = 1'b0;
    miss_arb_req[0].unlock    = 1'b0;
    miss_arb_req[0].data      = sel_dec ? dline.data[0] : out_line.data;
    miss_arb_valid[1]         = sel_dec ? dline_want[1] : out_want[1];
    miss_arb_req[1].write     = 1'b1;
    miss_arb_req[1].addr      = sel_dec ? dline.addr : out_line.addr;
    miss_arb_req[1].addr.line = miss_arb_req[1].addr.line + 1'b1;
    miss_arb_req[1].lock      = 1'b0;
    miss_arb_req[1].unlock    = 1'b0;
    miss_arb_req[1].data      = sel_dec ? dline.data[1] : out_line.data1;
  end

  // Plane and job completion at the grant of their last line
  logic             line_done;
  logic [MissW-1:0] line_miss;
  logic             dline_done;

  assign line_done = out_valid && out_grant && out_line.last;
  assign line_miss = out_line.miss;
  assign slot_finish = line_done && out_line.drain;
  assign slot_finish_idx = out_line.addr.stencil_plane ? m_stencil_slot_q[line_miss] : m_slot_q[line_miss];

  // A block's buffer lines are free once its last beat has been read for the decoder
  assign feed_finish = feed_stage_valid_q && feed_stage_last_q;
  assign feed_finish_idx = m_slot_q[feed_stage_miss_q];
  assign dline_done = dline_valid && dline_grant && dline.last;

  // ===========================================================================
  // Entry updates and completion
  // ===========================================================================

  logic             done_valid;
  logic [MissW-1:0] done_miss;

  always_comb begin
    done_valid = 1'b0;
    done_miss  = '0;
    for (int m = Misses - 1; m >= 0; m--) begin
      if (m_done_q[m]) begin
        done_valid = 1'b1;
        done_miss  = MissW'(m);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q        <= '0;
      m_tile_q         <= '0;
      m_recv_q         <= '0;
      m_expect_q       <= '0;
      m_base_q         <= '0;
      m_stencil_base_q <= '0;
      m_slot_q         <= '0;
      m_stencil_slot_q <= '0;
      m_planes_left_q  <= '0;
      m_error_q        <= '0;
      m_cause_q        <= '{default: FAULT_NONE};
      m_done_q         <= '0;
      m_comp_q         <= '0;
      m_one_plane_q    <= '0;
      m_reject_q       <= '0;
      m_tstate_q       <= '{default: TSTATE_RAW};
      m_early_q        <= '0;
      m_early_sent_q   <= '0;
    end else begin
      if (tags_miss_alloc_valid) begin
        m_valid_q[free_miss_q]       <= 1'b1;
        m_tile_q[free_miss_q]        <= tags_miss_alloc;
        m_recv_q[free_miss_q]        <= '0;
        m_expect_q[free_miss_q]      <= '0;
        m_error_q[free_miss_q]       <= 1'b0;
        m_cause_q[free_miss_q]       <= FAULT_NONE;
        m_done_q[free_miss_q]        <= 1'b0;
        m_comp_q[free_miss_q]        <= 1'b0;
        m_reject_q[free_miss_q]      <= 1'b0;
        m_planes_left_q[free_miss_q] <= 2'd1 + 2'(has_stencil_plane(tags_miss_alloc.format));
      end

      // State answers: a poisoned tile ends the miss at once, a compressed one is read as one block
      if (state_poisoned) begin
        m_done_q[pending_miss]  <= 1'b1;
        m_error_q[pending_miss] <= 1'b1;
        m_cause_q[pending_miss] <= FAULT_NONE;
      end
      if (ttab_cache_state_valid) begin
        m_tstate_q[pending_miss] <= ttab_cache_state.state;
      end
      if (state_comp) begin
        m_comp_q[pending_miss]        <= 1'b1;
        m_planes_left_q[pending_miss] <= 2'd1;
      end

      // Read issue reserves the plane's lines
      if (rd_load) begin
        m_expect_q[read_miss] <= m_expect_q[read_miss] + rd_beats;
        if (rd_plane_stencil) begin
          m_stencil_base_q[read_miss] <= fb_tail_q;
          m_stencil_slot_q[read_miss] <= slot_tail_q;
        end else begin
          m_base_q[read_miss] <= fb_tail_q;
          m_slot_q[read_miss] <= slot_tail_q;
        end
      end

      // Beats
      if (beat_valid_q) begin
        m_recv_q[beat_miss] <= m_recv_q[beat_miss] + 1'b1;
        // The memory interface logs the AXI error itself, so the tile is poisoned without a record
        if (beat_q.error && !m_error_q[beat_miss]) begin
          m_error_q[beat_miss] <= 1'b1;
          m_cause_q[beat_miss] <= FAULT_NONE;
        end
        m_one_plane_q[beat_miss] <= beat_one_plane;
        if (beat_reject) begin
          m_reject_q[beat_miss] <= 1'b1;
        end
        if (beat_skip) begin
          m_done_q[beat_miss] <= 1'b1;
          if (!m_error_q[beat_miss]) begin
            m_error_q[beat_miss] <= 1'b1;
            m_cause_q[beat_miss] <= FAULT_CODEC_REJECT;
          end
        end
      end

      // Written lines
      if (out_valid && out_grant && out_line.bad && !m_error_q[line_miss]) begin
        m_error_q[line_miss] <= 1'b1;
        m_cause_q[line_miss] <= FAULT_ECC_DCACHE;
      end
      if (line_done) begin
        if (out_line.drain) begin
          m_planes_left_q[line_miss] <= m_planes_left_q[line_miss] - 2'd1;
          if (m_planes_left_q[line_miss] == 2'd1) begin
            m_done_q[line_miss] <= 1'b1;
          end
        end else begin
          m_done_q[line_miss] <= 1'b1;
        end
      end

      // Blocks: a buffer parity error, then the decoder's verdict with the last line
      if (feed_stage_valid_q && feed_bad && !m_error_q[feed_stage_miss_q]) begin
        m_error_q[feed_stage_miss_q] <= 1'b1;
        m_cause_q[feed_stage_miss_q] <= FAULT_ECC_DCACHE;
      end
      if (dline_done) begin
        m_done_q[dline.miss] <= 1'b1;
        if ((dline.reject || dline.error) && !m_error_q[dline.miss]) begin
          m_error_q[dline.miss] <= 1'b1;
          m_cause_q[dline.miss] <= dline.error ? FAULT_ECC_DCACHE : FAULT_CODEC_REJECT;
        end
      end

      // Early end of a bad block, with its entry kept until the decoder's last beat
      if (early_start) begin
        m_early_q[order_miss] <= 1'b1;
        if (!m_error_q[order_miss]) begin
          m_error_q[order_miss] <= 1'b1;
          m_cause_q[order_miss] <= codec_miss_dec_lines.error ? FAULT_ECC_DCACHE : FAULT_CODEC_REJECT;
        end
      end
      if (early_done_valid) begin
        m_done_q[early_done_miss]       <= 1'b1;
        m_early_sent_q[early_done_miss] <= 1'b1;
      end

      if (done_valid) begin
        m_done_q[done_miss] <= 1'b0;
        if (!(m_early_q[done_miss] && order_valid && order_miss == done_miss && !order_pop)) begin
          m_valid_q[done_miss]      <= 1'b0;
          m_early_q[done_miss]      <= 1'b0;
          m_early_sent_q[done_miss] <= 1'b0;
        end
      end
      if (order_pop && m_early_q[order_miss] && m_early_sent_q[order_miss] && !m_done_q[order_miss]) begin
        m_valid_q[order_miss]      <= 1'b0;
        m_early_q[order_miss]      <= 1'b0;
        m_early_sent_q[order_miss] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Entry parity
  // ===========================================================================

  // Each entry's tile record carries a parity bit, and its cache entry is held a second time.
  // A record that fails at completion poisons the tile that the copy names, because a single
  // flip in the record leaves the copy intact.
  logic done_tile_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_parity_q <= '0;
    end else if (tags_miss_alloc_valid) begin
      m_parity_q[free_miss_q] <= ^tags_miss_alloc;
    end
  end

  // The copy has the record's own inputs, so synthesis would merge the two without keep
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_entry_copy_q <= '0;
    end else if (tags_miss_alloc_valid) begin
      m_entry_copy_q[free_miss_q] <= tags_miss_alloc.entry;
    end
  end

  assign done_tile_bad = m_record_bad[done_miss];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_tags_fill_done_valid    <= 1'b0;
      miss_tags_fill_done_entry    <= '0;
      miss_tags_fill_done_poisoned <= 1'b0;
      miss_tags_fill_done_cause    <= FAULT_NONE;
      miss_tags_fill_done_raw      <= 1'b0;
      cache_ctrl_tile_filled       <= 1'b0;
    end else begin
      miss_tags_fill_done_valid    <= done_valid;
      miss_tags_fill_done_entry    <= done_tile_bad ? m_entry_copy_q[done_miss] : m_tile_q[done_miss].entry;
      miss_tags_fill_done_poisoned <= m_error_q[done_miss] || done_tile_bad;
      miss_tags_fill_done_cause    <= done_tile_bad ? FAULT_ECC_TAG : m_cause_q[done_miss];
      miss_tags_fill_done_raw      <= m_tstate_q[done_miss] == TSTATE_RAW;
      cache_ctrl_tile_filled       <= done_valid && !m_error_q[done_miss] && !done_tile_bad;
    end
  end

  // ===========================================================================
  // Checker view and idle
  // ===========================================================================

  assign miss_chk_overflow = (tags_miss_alloc_valid && !lookup_room) ||
      (lookup_valid && ttab_cache_lookup_ready && !pending_room) || (state_read && !read_room) ||
      (state_clear && !clear_room) || (beat_valid_q && beat_plane_end && !beat_skip && !drain_room) ||
      (stage_valid_q && !out_room) || (feed_stage_valid_q && !feed_room);
  assign miss_chk_active = m_valid_q;

  // An early-ended entry whose record and last decoder beat have both passed is freed
  always_comb begin
    for (int unsigned m = 0; m < Misses; m++) begin
      miss_chk_early_free[m] = m_valid_q[m] && m_early_sent_q[m] && !m_done_q[m] &&
          !(order_valid && order_miss == MissW'(m));
    end
  end
  assign miss_chk_beats_expected = m_expect_q;
  assign miss_chk_beats_received = m_recv_q;

  assign miss_idle = !(|m_valid_q) && !rd_req_valid_q && !beat_valid_q && !job_active_q && !stage_valid_q &&
      !out_valid && (slot_count_q == '0) && !feed_stage_valid_q && !feed_valid && !order_valid &&
      !dline_valid && codec_miss_dec_idle;

`ifndef SYNTHESIS

  // Testbench access by hierarchical call
  function automatic void inject_tile_error(input int unsigned miss, input dc_tile_t flip_mask);
    if (miss >= Misses) begin
      $error("%m: inject_tile_error entry %0d outside %0d entries", miss, Misses);
    end else begin
      m_tile_q[miss] = m_tile_q[miss] ^ flip_mask;
    end
  endfunction

`endif

endmodule
