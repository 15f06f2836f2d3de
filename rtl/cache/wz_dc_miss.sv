// =============================================================================
// wz_dc_miss.sv : Depth cache miss tracker, fill buffer and fill writer
// =============================================================================

// The fill buffer is a ring of lines shared by every miss entry. Space is reserved
// when a plane's read is requested and given back in request order, so a plane that
// completes early keeps its lines until the older ones drain. Each 64-bit word of the
// buffer carries a parity bit, and a failing line poisons the tile.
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
    output logic         miss_arb_valid,
    output dc_bank_req_t miss_arb_req,
    input  logic         arb_miss_grant,

    // Checker view
    output logic [dc_miss_entries(DCACHE_KB)-1:0]      miss_chk_active,
    output logic [dc_miss_entries(DCACHE_KB)-1:0][6:0] miss_chk_beats_expected,
    output logic [dc_miss_entries(DCACHE_KB)-1:0][6:0] miss_chk_beats_received,
    output logic                                       miss_chk_state_unexpected,
    output logic                                       miss_chk_overflow,

    output logic miss_idle
);

  localparam int unsigned Misses = dc_miss_entries(DCACHE_KB);
  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned FbLines = dc_fill_lines(DCACHE_KB);
  localparam int unsigned FbW = $clog2(FbLines);
  localparam int unsigned FbSlots = 1 << $clog2(2 * Misses);
  localparam int unsigned FbSlotW = $clog2(FbSlots);
  localparam int unsigned HalfW = AXI_DATA_W + AXI_DATA_W / 64;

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
  logic state_reject;
  logic state_poisoned;

  assign state_poisoned = ttab_cache_state_valid && ttab_cache_state.poisoned;
  assign state_reject   = ttab_cache_state_valid && !ttab_cache_state.poisoned &&
      (ttab_cache_state.state == TSTATE_C41 || ttab_cache_state.state == TSTATE_C21);
  assign state_clear    = ttab_cache_state_valid && !ttab_cache_state.poisoned &&
      (ttab_cache_state.state == TSTATE_CLEARED);
  assign state_raw      = ttab_cache_state_valid && !ttab_cache_state.poisoned &&
      (ttab_cache_state.state == TSTATE_RAW);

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
      .fifo_in_valid (state_raw),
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

  // Request register
  logic                        rd_req_valid_q;
  logic                        rd_stencil_q;
  logic                        rd_load;
  logic                        rd_plane_stencil;
  logic     [        5:0]      rd_lines;
  /* verilator lint_off UNUSEDSIGNAL */  // entry and draw index not part of the request
  dc_tile_t                    rd_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_tile = m_tile_q[read_miss];
  assign rd_plane_stencil = rd_stencil_q;
  assign rd_lines = plane_lines(rd_tile.format, rd_tile.samples_log2, rd_plane_stencil);
  assign rd_load = read_valid && (!rd_req_valid_q || mem_cache_rd_ready) &&
      (fb_free_q >= (FbW + 1)'(rd_lines)) && (slot_count_q < (FbSlotW + 1)'(FbSlots));
  assign read_pop = rd_load && (rd_plane_stencil || !has_stencil_plane(rd_tile.format));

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
      cache_mem_rd_req.beats      <= 7'({rd_lines, 1'b0});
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
  assign beat_depth_total = {
    plane_lines(m_tile_q[beat_miss].format, m_tile_q[beat_miss].samples_log2, 1'b0), 1'b0
  };
  assign beat_stencil = (beat_count >= beat_depth_total);
  assign beat_in_plane = beat_stencil ? (beat_count - beat_depth_total) : beat_count;
  assign beat_line = fb_add(
      beat_stencil ? m_stencil_base_q[beat_miss] : m_base_q[beat_miss], 7'(beat_in_plane[6:1])
  );
  assign beat_plane_end = beat_in_plane == 7'({plane_lines(
      m_tile_q[beat_miss].format, m_tile_q[beat_miss].samples_log2, beat_stencil
  ), 1'b0} - 7'd1);

  always_comb begin
    beat_word[AXI_DATA_W-1:0] = beat_q.data;
    for (int unsigned w = 0; w < AXI_DATA_W / 64; w++) begin
      beat_word[AXI_DATA_W+w] = ^beat_q.data[w*64+:64];
    end
  end

  // Even and odd halves of a line in separate RAMs
  logic [    1:0]            fb_read;
  logic [FbW-1:0]            fb_raddr;
  logic [    1:0][HalfW-1:0] fb_rdata;

  for (genvar h = 0; h < 2; h++) begin : g_fb
    wz_ram_1r1w #(
        .DEPTH(FbLines),
        .WIDTH(HalfW)
    ) u_fb (
        .clk      (clk),
        .ram_write(beat_valid_q && (beat_in_plane[0] == 1'(h))),
        .ram_waddr(beat_line),
        .ram_wdata(beat_word),
        .ram_read (fb_read[h]),
        .ram_raddr(fb_raddr),
        .ram_rdata(fb_rdata[h])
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
      .fifo_in_valid (beat_valid_q && beat_plane_end),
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

  typedef struct packed {
    wz_line_addr_t     addr;
    logic [LINE_W-1:0] data;
    logic              bad;
    logic              last;
    logic              drain;
    logic [MissW-1:0]  miss;
  } fill_line_t;

  logic                   job_active_q;
  logic                   job_drain_q;
  logic                   job_stencil_q;
  logic       [MissW-1:0] job_miss_q;
  logic       [      5:0] job_line_q;
  logic       [      5:0] job_lines;
  logic                   job_start_drain;
  logic                   job_start_clear;
  logic                   job_step;
  logic                   job_plane_end;
  logic                   job_end;
  /* verilator lint_off UNUSEDSIGNAL */  // tile coordinates not needed by the writer
  dc_tile_t               job_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                   out_valid;
  fill_line_t             out_line;
  logic                   out_room;
  logic       [      1:0] out_count;
  logic                   stage_valid_q;
  fill_line_t             stage_q;
  fill_line_t             stage_line;
  logic                   stage_fb_q;
  logic       [      1:0] credit;

  assign job_tile = m_tile_q[job_miss_q];
  assign job_lines = plane_lines(job_tile.format, job_tile.samples_log2, job_stencil_q);
  assign credit = out_count + 2'(stage_valid_q) - 2'(arb_miss_grant);

  assign job_start_drain = !job_active_q && drain_valid;
  assign job_start_clear = !job_active_q && !drain_valid && clear_valid;
  assign drain_pop = job_start_drain;
  assign clear_pop = job_start_clear;
  assign job_step = job_active_q && (credit < 2'd2);
  assign job_plane_end = (job_line_q == job_lines - 6'd1);
  assign job_end = job_step && job_plane_end && (job_drain_q || job_stencil_q || !has_stencil_plane(
      job_tile.format
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q  <= 1'b0;
      job_drain_q   <= 1'b0;
      job_stencil_q <= 1'b0;
      job_miss_q    <= '0;
      job_line_q    <= '0;
    end else begin
      if (job_start_drain) begin
        job_active_q  <= 1'b1;
        job_drain_q   <= 1'b1;
        job_stencil_q <= drain_job[MissW];
        job_miss_q    <= drain_job[MissW-1:0];
        job_line_q    <= '0;
      end else if (job_start_clear) begin
        job_active_q  <= 1'b1;
        job_drain_q   <= 1'b0;
        job_stencil_q <= 1'b0;
        job_miss_q    <= clear_miss;
        job_line_q    <= '0;
      end else if (job_end) begin
        job_active_q <= 1'b0;
      end else if (job_step && job_plane_end) begin
        job_stencil_q <= 1'b1;
        job_line_q    <= '0;
      end else if (job_step) begin
        job_line_q <= job_line_q + 1'b1;
      end
    end
  end

  // Buffer read, or clear value, for the next line
  assign fb_raddr = fb_add(
      job_stencil_q ? m_stencil_base_q[job_miss_q] : m_base_q[job_miss_q], 7'(job_line_q)
  );
  assign fb_read = {2{job_step && job_drain_q}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= job_step;
    end
  end

  always_ff @(posedge clk) begin
    if (job_step) begin
      stage_q.addr.cache_entry <= job_tile.entry;
      stage_q.addr.stencil_plane <= job_stencil_q;
      stage_q.addr.line <= LINE_IN_TILE_W'(job_line_q);
      stage_q.data <= clear_line(
          job_tile.format,
          job_stencil_q,
          front_all_surface[job_tile.surface].clear_depth,
          front_all_surface[job_tile.surface].clear_stencil
      );
      stage_q.bad <= 1'b0;
      stage_q.last <= job_drain_q ? job_plane_end : job_end;
      stage_q.drain <= job_drain_q;
      stage_q.miss <= job_miss_q;
      stage_fb_q <= job_drain_q;
    end
  end

  always_comb begin
    logic [    LINE_W-1:0] fb_line;
    logic [LINE_WORDS-1:0] fb_parity;
    fb_line    = {fb_rdata[1][AXI_DATA_W-1:0], fb_rdata[0][AXI_DATA_W-1:0]};
    fb_parity  = {fb_rdata[1][HalfW-1-:AXI_DATA_W/64], fb_rdata[0][HalfW-1-:AXI_DATA_W/64]};
    stage_line = stage_q;
    if (stage_fb_q) begin
      stage_line.data = fb_line;
      stage_line.bad  = (line_parity(fb_line) != fb_parity);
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
      .fifo_out_ready(arb_miss_grant),
      .fifo_out_data (out_line),
      .fifo_count    (out_count)
  );

  assign miss_arb_valid      = out_valid;
  assign miss_arb_req.write  = 1'b1;
  assign miss_arb_req.addr   = out_line.addr;
  assign miss_arb_req.lock   = 1'b0;
  assign miss_arb_req.unlock = 1'b0;
  assign miss_arb_req.data   = out_line.data;

  // Plane and job completion at the grant of their last line
  logic             line_done;
  logic [MissW-1:0] line_miss;

  assign line_done       = out_valid && arb_miss_grant && out_line.last;
  assign line_miss       = out_line.miss;
  assign slot_finish     = line_done && out_line.drain;
  assign slot_finish_idx = out_line.addr.stencil_plane ? m_stencil_slot_q[line_miss] : m_slot_q[line_miss];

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
    end else begin
      if (tags_miss_alloc_valid) begin
        m_valid_q[free_miss_q]       <= 1'b1;
        m_tile_q[free_miss_q]        <= tags_miss_alloc;
        m_recv_q[free_miss_q]        <= '0;
        m_expect_q[free_miss_q]      <= '0;
        m_error_q[free_miss_q]       <= 1'b0;
        m_cause_q[free_miss_q]       <= FAULT_NONE;
        m_done_q[free_miss_q]        <= 1'b0;
        m_planes_left_q[free_miss_q] <= 2'd1 + 2'(has_stencil_plane(tags_miss_alloc.format));
      end

      // State answers that end the miss at once
      if (state_poisoned || state_reject) begin
        m_done_q[pending_miss]  <= 1'b1;
        m_error_q[pending_miss] <= 1'b1;
        m_cause_q[pending_miss] <= state_reject ? FAULT_CODEC_REJECT : FAULT_NONE;
      end

      // Read issue reserves the plane's lines
      if (rd_load) begin
        m_expect_q[read_miss] <= m_expect_q[read_miss] + 7'({rd_lines, 1'b0});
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
      end

      // Written lines
      if (out_valid && arb_miss_grant && out_line.bad && !m_error_q[line_miss]) begin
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

      if (done_valid) begin
        m_done_q[done_miss]  <= 1'b0;
        m_valid_q[done_miss] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_tags_fill_done_valid    <= 1'b0;
      miss_tags_fill_done_entry    <= '0;
      miss_tags_fill_done_poisoned <= 1'b0;
      miss_tags_fill_done_cause    <= FAULT_NONE;
      cache_ctrl_tile_filled       <= 1'b0;
    end else begin
      miss_tags_fill_done_valid    <= done_valid;
      miss_tags_fill_done_entry    <= m_tile_q[done_miss].entry;
      miss_tags_fill_done_poisoned <= m_error_q[done_miss];
      miss_tags_fill_done_cause    <= m_cause_q[done_miss];
      cache_ctrl_tile_filled       <= done_valid && !m_error_q[done_miss];
    end
  end

  // ===========================================================================
  // Checker view and idle
  // ===========================================================================

  assign miss_chk_overflow = (tags_miss_alloc_valid && !lookup_room) ||
      (lookup_valid && ttab_cache_lookup_ready && !pending_room) || (state_raw && !read_room) ||
      (state_clear && !clear_room) || (beat_valid_q && beat_plane_end && !drain_room) ||
      (stage_valid_q && !out_room);
  assign miss_chk_active = m_valid_q;
  assign miss_chk_beats_expected = m_expect_q;
  assign miss_chk_beats_received = m_recv_q;

  assign miss_idle = !(|m_valid_q) && !rd_req_valid_q && !beat_valid_q && !job_active_q && !stage_valid_q &&
      !out_valid && (slot_count_q == '0);

endmodule
