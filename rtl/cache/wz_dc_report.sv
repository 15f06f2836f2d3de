// =============================================================================
// wz_dc_report.sv : Per-tile running ranges and HiZ range reports
// =============================================================================

// Lane writes are whole lines, so the running range of a tile covers every value it
// holds once each of its depth lines has been written since the last report. Stencil
// plane writes, fills and scrubs do not count.
module wz_dc_report
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Descriptors that reached a tile with their record numbers, and the HiZ writer count
    input logic                           tags_report_touch_valid,
    input logic                           tags_report_touch_alloc,
    input logic       [CACHE_ENTRY_W-1:0] tags_report_touch_entry,
    input wz_format_e                     tags_report_touch_format,
    input logic       [              1:0] tags_report_touch_samples_log2,
    input logic       [    HIZ_SEQ_W-1:0] tags_report_touch_seq,
    input logic                           tags_report_touch_direct,
    input logic       [   HIZ_CODE_W-1:0] tags_report_touch_direct_lo,
    input logic       [   HIZ_CODE_W-1:0] tags_report_touch_direct_hi,
    input logic       [    HIZ_SEQ_W-1:0] hiz_cache_writer_count,

    // Entry status
    input logic         [dc_units(DCACHE_KB)-1:0] tags_all_reportable,
    input logic         [dc_units(DCACHE_KB)-1:0] tags_all_installed,
    input logic         [dc_units(DCACHE_KB)-1:0] tags_all_free,
    input logic         [dc_units(DCACHE_KB)-1:0] tags_all_poisoned,
    input wz_tile_ref_t [dc_units(DCACHE_KB)-1:0] tags_all_tile,

    // Granted lane writes
    input logic            [2*LANES-1:0] lane_report_write_valid,
    input wz_line_wr_req_t [2*LANES-1:0] lane_report_write,

    // Exact range of a tile written back
    input logic                     evict_report_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // entry field is wider than a small build needs
    input logic [CACHE_ENTRY_W-1:0] evict_report_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [  DEPTH_KEY_W-1:0] evict_report_min,
    input logic [  DEPTH_KEY_W-1:0] evict_report_max,

    // HiZ
    output logic           cache_hiz_report_valid,
    input  logic           hiz_cache_report_ready,
    output wz_hiz_report_t cache_hiz_report,

    // Entries that hold a reference number, so that an eviction would send a report
    output logic [dc_units(DCACHE_KB)-1:0] report_tags_seq_valid,
    output logic [dc_units(DCACHE_KB)-1:0] report_chk_seq_valid,
    output logic [dc_units(DCACHE_KB)-1:0][HIZ_SEQ_W-1:0] report_chk_seq_age,
    output logic report_idle
);

  localparam int unsigned Entries = dc_units(DCACHE_KB);
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned Lanes = 2 * LANES;
  localparam int unsigned MaxLines = 1 << LINE_IN_TILE_W;
  localparam logic [HIZ_SEQ_W-1:0] SeqHalf = HIZ_SEQ_W'(1) << (HIZ_SEQ_W - 1);

  typedef struct packed {
    logic [EntryW-1:0]         entry;
    logic [LINE_IN_TILE_W-1:0] line;
  } lane_tag_t;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  logic       [Entries-1:0]                 ent_seq_valid_q;
  logic       [Entries-1:0][ HIZ_SEQ_W-1:0] ent_seq_q;
  logic       [Entries-1:0]                 ent_started_q;
  logic       [Entries-1:0][HIZ_CODE_W-1:0] ent_lo_q;
  logic       [Entries-1:0][HIZ_CODE_W-1:0] ent_hi_q;
  logic       [Entries-1:0][  MaxLines-1:0] ent_written_q;
  logic       [Entries-1:0][  MaxLines-1:0] ent_needed_q;
  wz_format_e [Entries-1:0]                 ent_format_q;
  logic       [Entries-1:0]                 ent_direct_q;
  logic       [Entries-1:0][HIZ_CODE_W-1:0] ent_direct_lo_q;
  logic       [Entries-1:0][HIZ_CODE_W-1:0] ent_direct_hi_q;
  logic       [Entries-1:0][ HIZ_SEQ_W-1:0] ent_seq_age;

  for (genvar e = 0; e < Entries; e++) begin : g_age
    assign ent_seq_age[e] = hiz_cache_writer_count - ent_seq_q[e];
  end

  // ===========================================================================
  // Lane ranges: format lookup, line tree, then codes merged across lanes
  // ===========================================================================

  logic      [Lanes-1:0]                              tree_out_valid;
  logic      [Lanes-1:0][DEPTH_KEY_W-1:0]             tree_out_min;
  logic      [Lanes-1:0][DEPTH_KEY_W-1:0]             tree_out_max;
  lane_tag_t [Lanes-1:0]                              tree_out_tag;
  logic      [Lanes-1:0]                              lane_valid;
  lane_tag_t [Lanes-1:0]                              lane_tag;
  logic      [Lanes-1:0][            1:0][EntryW-1:0] tree_entry_q;
  logic      [Lanes-1:0][            1:0]             tree_valid_q;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    assign lane_valid[l] = lane_report_write_valid[l] && !lane_report_write[l].addr.stencil_plane;
    assign lane_tag[l].entry = lane_report_write[l].addr.cache_entry[EntryW-1:0];
    assign lane_tag[l].line = lane_report_write[l].addr.line;

    wz_dc_range_tree #(
        .PAYLOAD_W($bits(lane_tag_t))
    ) u_tree (
        .clk             (clk),
        .rst_n           (rst_n),
        .tree_in_valid   (lane_valid[l]),
        .tree_in_format  (ent_format_q[lane_tag[l].entry]),
        .tree_in_line    (lane_report_write[l].data),
        .tree_in_payload (lane_tag[l]),
        .tree_out_valid  (tree_out_valid[l]),
        .tree_out_min    (tree_out_min[l]),
        .tree_out_max    (tree_out_max[l]),
        .tree_out_payload(tree_out_tag[l])
    );

    // Copy of the tree's progress, for the in-flight check
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_valid_q[l] <= '0;
        tree_entry_q[l] <= '0;
      end else begin
        tree_valid_q[l] <= {tree_valid_q[l][0], lane_valid[l]};
        tree_entry_q[l] <= {tree_entry_q[l][0], lane_tag[l].entry};
      end
    end
  end

  logic [Lanes-1:0]                 merge_valid_q;
  logic [Lanes-1:0]                 merge_lead_q;
  logic [Lanes-1:0][    EntryW-1:0] merge_entry_q;
  logic [Lanes-1:0][HIZ_CODE_W-1:0] merge_lo_q;
  logic [Lanes-1:0][HIZ_CODE_W-1:0] merge_hi_q;
  logic [Lanes-1:0][  MaxLines-1:0] merge_lines_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q <= '0;
      merge_lead_q  <= '0;
    end else begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        merge_valid_q[l] <= tree_out_valid[l];
        merge_lead_q[l]  <= tree_out_valid[l];
        for (int unsigned k = 0; k < l; k++) begin
          if (tree_out_valid[k] && tree_out_tag[k].entry == tree_out_tag[l].entry) begin
            merge_lead_q[l] <= 1'b0;
          end
        end
      end
    end
  end

  // The lead lane of an entry carries the codes and lines of every lane on that entry
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < Lanes; l++) begin
      logic [HIZ_CODE_W-1:0] lo;
      logic [HIZ_CODE_W-1:0] hi;
      logic [  MaxLines-1:0] lines;
      lo    = hiz_floor_code(tree_out_min[l]);
      hi    = hiz_ceil_code(tree_out_max[l]);
      lines = MaxLines'(1) << tree_out_tag[l].line;
      for (int unsigned k = 0; k < Lanes; k++) begin
        if (k != l && tree_out_valid[k] && tree_out_tag[k].entry == tree_out_tag[l].entry) begin
          lo    = (hiz_floor_code(tree_out_min[k]) < lo) ? hiz_floor_code(tree_out_min[k]) : lo;
          hi    = (hiz_ceil_code(tree_out_max[k]) > hi) ? hiz_ceil_code(tree_out_max[k]) : hi;
          lines = lines | (MaxLines'(1) << tree_out_tag[k].line);
        end
      end
      merge_entry_q[l] <= tree_out_tag[l].entry;
      merge_lo_q[l]    <= lo;
      merge_hi_q[l]    <= hi;
      merge_lines_q[l] <= lines;
    end
  end

  // Entries with a lane write still on its way into the entry state
  logic [Entries-1:0] update_inflight;

  always_comb begin
    update_inflight = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (lane_valid[l]) update_inflight[lane_tag[l].entry] = 1'b1;
      if (tree_valid_q[l][0]) update_inflight[tree_entry_q[l][0]] = 1'b1;
      if (tree_valid_q[l][1]) update_inflight[tree_entry_q[l][1]] = 1'b1;
      if (tree_out_valid[l]) update_inflight[tree_out_tag[l].entry] = 1'b1;
      if (merge_valid_q[l]) update_inflight[merge_entry_q[l]] = 1'b1;
    end
  end

  // ===========================================================================
  // Running report choice
  // ===========================================================================

  logic [Entries-1:0] ent_ready;
  logic               pick_valid_q;
  logic [ EntryW-1:0] pick_q;
  logic               pick_ok;
  logic               running_take;
  logic               direct_take;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      ent_ready[e] = tags_all_reportable[e] && !tags_all_poisoned[e] && ent_seq_valid_q[e] && ent_started_q[e] &&
          ((ent_written_q[e] & ent_needed_q[e]) == ent_needed_q[e]) && !update_inflight[e];
    end
  end

  // Lowest ready entry, leaving out the one taken in this cycle
  function automatic logic [EntryW:0] first_ready(
      input logic [Entries-1:0] ready, input logic taken, input logic [EntryW-1:0] taken_entry);
    logic [EntryW:0] choice;
    choice = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (ready[e] && !(taken && taken_entry == EntryW'(e))) choice = {1'b1, EntryW'(e)};
    end
    return choice;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
    end else begin
      {pick_valid_q, pick_q} <= first_ready(ent_ready, running_take, pick_q);
    end
  end

  // The registered choice is checked again against the entry as it is now
  assign pick_ok = pick_valid_q && ent_ready[pick_q];

  // ===========================================================================
  // Direct report choice
  // ===========================================================================

  // A direct range waits until its tile is installed and not poisoned, because a fill that
  // is rejected or fails leaves the writer's range unwritten
  logic [Entries-1:0] direct_ready;
  logic               direct_pick_valid_q;
  logic [ EntryW-1:0] direct_pick_q;
  logic               direct_pick_ok;

  assign direct_ready = ent_direct_q & ent_seq_valid_q & tags_all_installed & ~tags_all_poisoned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_pick_valid_q <= 1'b0;
      direct_pick_q       <= '0;
    end else begin
      {direct_pick_valid_q, direct_pick_q} <= first_ready(direct_ready, direct_take, direct_pick_q);
    end
  end

  assign direct_pick_ok = direct_pick_valid_q && direct_ready[direct_pick_q];

  // ===========================================================================
  // Exact report queue
  // ===========================================================================

  // Every exact report is queued with its tile and reference number, so its entry can be
  // reused at once. The queue is sized so that it cannot fill. While it holds a report, HiZ
  // takes no new descriptor, so only the descriptors already between HiZ and the tag stage
  // can take entries, and each eviction empties an entry that was resident or taken since.
  localparam int unsigned ReportDepth = Entries + REPORT_BACKLOG;

  typedef struct packed {
    wz_tile_ref_t          tile;
    logic [HIZ_CODE_W-1:0] range_lo;
    logic [HIZ_CODE_W-1:0] range_hi;
    logic [HIZ_SEQ_W-1:0]  seq;
  } exact_word_t;

  logic                                    exact_capture;
  logic                                    exact_sendable;
  logic        [               EntryW-1:0] exact_entry;
  exact_word_t                             exact_in;
  /* verilator lint_off UNUSEDSIGNAL */  // the queue is deep enough never to refuse, which the checker asserts
  logic                                    exact_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    exact_valid;
  exact_word_t                             exact_head;
  logic                                    exact_take;
  logic        [$clog2(ReportDepth+1)-1:0] exact_count;

  assign exact_entry       = evict_report_entry[EntryW-1:0];
  assign exact_sendable    = ent_seq_valid_q[exact_entry] && !tags_all_poisoned[exact_entry];
  assign exact_capture     = evict_report_valid && exact_sendable;

  assign exact_in.tile     = tags_all_tile[exact_entry];
  assign exact_in.range_lo = hiz_floor_code(evict_report_min);
  assign exact_in.range_hi = hiz_ceil_code(evict_report_max);
  assign exact_in.seq      = ent_seq_q[exact_entry];

  wz_fifo_ram #(
      .WIDTH($bits(exact_word_t)),
      .DEPTH(ReportDepth)
  ) u_exact_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (exact_capture),
      .fifo_in_ready (exact_room),
      .fifo_in_data  (exact_in),
      .fifo_out_valid(exact_valid),
      .fifo_out_ready(exact_take),
      .fifo_out_data (exact_head),
      .fifo_count    (exact_count)
  );

  // ===========================================================================
  // Report port
  // ===========================================================================

  // An offered report stays until taken. Exact reports go first, then direct ones, and
  // running reports, which are optional, wait behind both.
  logic           offer_valid_q;
  wz_hiz_report_t offer_q;

  assign direct_take = direct_pick_ok && !exact_valid && (!offer_valid_q || hiz_cache_report_ready);
  assign running_take = pick_ok && !exact_valid && !direct_pick_ok && (!offer_valid_q || hiz_cache_report_ready);
  assign exact_take = exact_valid && !offer_valid_q && hiz_cache_report_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (direct_take || running_take) begin
      offer_valid_q <= 1'b1;
    end else if (hiz_cache_report_ready) begin
      offer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (direct_take) begin
      offer_q.tile     <= tags_all_tile[direct_pick_q];
      offer_q.range_lo <= ent_direct_lo_q[direct_pick_q];
      offer_q.range_hi <= ent_direct_hi_q[direct_pick_q];
      offer_q.seq      <= ent_seq_q[direct_pick_q];
      offer_q.exact    <= 1'b0;
    end else if (running_take) begin
      offer_q.tile     <= tags_all_tile[pick_q];
      offer_q.range_lo <= ent_lo_q[pick_q];
      offer_q.range_hi <= ent_hi_q[pick_q];
      offer_q.seq      <= ent_seq_q[pick_q];
      offer_q.exact    <= 1'b0;
    end
  end

  assign cache_hiz_report_valid = offer_valid_q || exact_valid;

  always_comb begin
    if (offer_valid_q) begin
      cache_hiz_report = offer_q;
    end else begin
      cache_hiz_report.tile     = exact_head.tile;
      cache_hiz_report.range_lo = exact_head.range_lo;
      cache_hiz_report.range_hi = exact_head.range_hi;
      cache_hiz_report.seq      = exact_head.seq;
      cache_hiz_report.exact    = 1'b1;
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic [HIZ_SEQ_W-1:0] touch_seq_age;

  assign touch_seq_age = hiz_cache_writer_count - tags_report_touch_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_seq_valid_q <= '0;
      ent_seq_q       <= '0;
      ent_started_q   <= '0;
      ent_lo_q        <= '0;
      ent_hi_q        <= '0;
      ent_written_q   <= '0;
      ent_needed_q    <= '0;
      ent_format_q    <= '{default: FMT_D16};
      ent_direct_q    <= '0;
      ent_direct_lo_q <= '0;
      ent_direct_hi_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        logic                  lead;
        logic [HIZ_CODE_W-1:0] lo;
        logic [HIZ_CODE_W-1:0] hi;
        logic [  MaxLines-1:0] lines;
        lead  = 1'b0;
        lo    = '0;
        hi    = '0;
        lines = '0;
        for (int unsigned l = 0; l < Lanes; l++) begin
          if (merge_valid_q[l] && merge_lead_q[l] && merge_entry_q[l] == EntryW'(e)) begin
            lead  = 1'b1;
            lo    = merge_lo_q[l];
            hi    = merge_hi_q[l];
            lines = merge_lines_q[l];
          end
        end

        // Reference number dropped once the writer count has moved half the space on
        if (ent_seq_valid_q[e] && ent_seq_age[e] >= SeqHalf) begin
          ent_seq_valid_q[e] <= 1'b0;
        end

        // A direct range is sent once, and given up with its number or its tile
        if ((direct_take && direct_pick_q == EntryW'(e)) || !ent_seq_valid_q[e] || tags_all_poisoned[e] ||
            tags_all_free[e]) begin
          ent_direct_q[e] <= 1'b0;
        end

        // A report starts a new running range
        if ((evict_report_valid && exact_entry == EntryW'(e)) || (running_take && pick_q == EntryW'(e))) begin
          ent_started_q[e] <= 1'b0;
          ent_written_q[e] <= '0;
        end

        if (lead) begin
          ent_started_q[e] <= 1'b1;
          ent_lo_q[e]      <= (ent_started_q[e] && ent_lo_q[e] < lo) ? ent_lo_q[e] : lo;
          ent_hi_q[e]      <= (ent_started_q[e] && ent_hi_q[e] > hi) ? ent_hi_q[e] : hi;
          ent_written_q[e] <= ent_written_q[e] | lines;
        end

        // A number equal to the writer count is not taken, because the next writer takes it
        // again, and neither is one half the space old, which a record without a number gives
        if (tags_report_touch_valid && tags_report_touch_entry == CACHE_ENTRY_W'(e)) begin
          ent_seq_valid_q[e] <= (touch_seq_age != '0) && (touch_seq_age < SeqHalf);
          ent_seq_q[e]       <= tags_report_touch_seq;

          // The newest direct writer replaces a pending range, and any other number voids it
          if (tags_report_touch_direct) begin
            ent_direct_q[e]    <= (touch_seq_age != '0) && (touch_seq_age < SeqHalf);
            ent_direct_lo_q[e] <= tags_report_touch_direct_lo;
            ent_direct_hi_q[e] <= tags_report_touch_direct_hi;
          end else if (tags_report_touch_alloc || tags_report_touch_seq != ent_seq_q[e]) begin
            ent_direct_q[e] <= 1'b0;
          end
          if (tags_report_touch_alloc) begin
            ent_started_q[e] <= 1'b0;
            ent_written_q[e] <= '0;
            ent_format_q[e] <= tags_report_touch_format;
            ent_needed_q[e] <= MaxLines'((64'(1) << plane_lines(
                tags_report_touch_format, tags_report_touch_samples_log2, 1'b0
            )) - 1);
          end
        end
      end
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_chk
    assign report_chk_seq_valid[e] = ent_seq_valid_q[e];
    assign report_tags_seq_valid[e] = ent_seq_valid_q[e];
    assign report_chk_seq_age[e] = ent_seq_age[e];
  end

  assign report_idle = !cache_hiz_report_valid && !evict_report_valid && (exact_count == '0) && !(|direct_ready);

endmodule
