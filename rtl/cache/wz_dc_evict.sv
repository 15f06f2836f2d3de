// =============================================================================
// wz_dc_evict.sv : Depth cache write-back engine and pending writes
// =============================================================================

// The read engine streams a tile's lines through the encoder and moves on, and a
// dropped tile returns its units once its last line has left the banks. The write side
// takes each encoded tile in order. The tag entry stays evicting until every request of
// the tile has its response and the tile table has taken the chosen state, so a miss on
// the tile cannot read memory before the write.
module wz_dc_evict
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned WB_RECORDS = 32,
    parameter int unsigned JOB_DEPTH  = 4,
    parameter int unsigned LINE_DEPTH = 8,
    parameter int unsigned TILE_DEPTH = 6
) (
    input logic clk,
    input logic rst_n,

    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Jobs from the tag stage
    input  logic          tags_evict_push,
    input  dc_evict_job_t tags_evict_job,
    output logic          evict_tags_room,

    // Line reads, two consecutive lines per cycle
    output logic            [CODEC_LINES-1:0] evict_arb_valid,
    output dc_bank_req_t    [CODEC_LINES-1:0] evict_arb_req,
    input  logic            [CODEC_LINES-1:0] arb_evict_grant,
    input  logic            [CODEC_LINES-1:0] banks_evict_rsp_valid,
    input  wz_line_rd_rsp_t [CODEC_LINES-1:0] banks_evict_rsp,

    // Encoder
    output logic               evict_codec_enc_valid,
    input  logic               codec_evict_enc_ready,
    output wz_codec_enc_tile_t evict_codec_enc_tile,
    output wz_codec_lines_t    evict_codec_enc_lines,
    input  logic               codec_evict_enc_valid,
    output logic               evict_codec_enc_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // range codes and beat framing are checked, not used
    input  wz_codec_enc_info_t codec_evict_enc_info,
    input  wz_codec_enc_beat_t codec_evict_enc_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               codec_evict_enc_idle,

    // Memory writes
    output logic          cache_mem_wr_valid,
    input  logic          mem_cache_wr_ready,
    output wz_mem_req_t   cache_mem_wr_req,
    output logic          cache_mem_wdata_valid,
    input  logic          mem_cache_wdata_ready,
    output wz_mem_wdata_t cache_mem_wdata,
    input  logic          mem_cache_wresp_valid,
    input  wz_mem_wresp_t mem_cache_wresp,

    // Tile table
    output logic            evict_ttab_update_valid,
    input  logic            ttab_evict_update_ready,
    output wz_ttab_update_t evict_ttab_update,

    // Exact range of a tile written back
    output logic                     evict_report_valid,
    output logic [CACHE_ENTRY_W-1:0] evict_report_entry,
    output logic [  DEPTH_KEY_W-1:0] evict_report_min,
    output logic [  DEPTH_KEY_W-1:0] evict_report_max,

    // Early unit return, completion and poison
    output logic                                evict_tags_units_free_valid,
    output logic            [CACHE_ENTRY_W-1:0] evict_tags_units_free_entry,
    output logic                                evict_tags_done_valid,
    input  logic                                tags_evict_done_ready,
    output logic            [CACHE_ENTRY_W-1:0] evict_tags_done_entry,
    output logic                                evict_tags_done_drop,
    output logic                                evict_tags_done_raw,
    output logic                                evict_tags_poison_valid,
    output logic            [CACHE_ENTRY_W-1:0] evict_tags_poison_entry,
    output wz_fault_cause_e                     evict_tags_poison_cause,
    output logic                                evict_ctrl_ecc_corrected,
    output logic                                cache_ctrl_tile_written,

    output logic evict_chk_wresp_unexpected,
    output logic evict_chk_overflow,
    output logic evict_writing,
    output logic evict_tags_idle
);

  localparam int unsigned RecW = $clog2(WB_RECORDS);
  localparam int unsigned PendW = $clog2(DIRTY_W / 2 + 2);

  if (WB_RECORDS > (1 << AXI_ID_W) / 2) begin : g_record_error
    $error("wz_dc_evict: %0d records exceed the depth cache id range", WB_RECORDS);
  end

  typedef enum logic [2:0] {
    REC_FREE   = 3'd0,
    REC_WRITE  = 3'd1,
    REC_BURST  = 3'd2,
    REC_UPDATE = 3'd3,
    REC_POISON = 3'd4,
    REC_DONE   = 3'd5
  } record_state_e;

  typedef enum logic [2:0] {
    WR_IDLE = 3'd0,
    WR_NEXT = 3'd1,
    WR_REQ  = 3'd2,
    WR_DATA = 3'd3,
    WR_SKIP = 3'd4
  } write_state_e;

  typedef struct packed {
    logic                     pair;
    logic                     bad;
    logic                     last;
    logic [CACHE_ENTRY_W-1:0] entry;
    wz_codec_enc_tile_t       tile;
  } wb_control_t;

  localparam int unsigned ControlW = $bits(wb_control_t);
  localparam int unsigned ControlCheckW = secded_check_w(ControlW);
  localparam int unsigned PairCheckW = secded_check_w(1);

  // Feed record of one dirty tile, written as its reads start
  typedef struct packed {
    logic [6:0]               lines;
    logic [CACHE_ENTRY_W-1:0] entry;
    wz_codec_enc_tile_t       tile;
  } feed_record_t;

  localparam int unsigned FeedW = $bits(feed_record_t);
  localparam int unsigned FeedCheckW = secded_check_w(FeedW);

  // Line 0 leads the entry, so its data sits in the top bits
  typedef struct packed {
    logic [LINE_W-1:0]        data;
    logic [LINE_CHECK_W-1:0]  check;
    logic [LINE_W-1:0]        data1;
    logic [LINE_CHECK_W-1:0]  check1;
    logic                     pair;
    logic [PairCheckW-1:0]    pair_check;
    wb_control_t              control;
    logic [ControlCheckW-1:0] control_check;
  } wb_line_t;

  // Line errors of one tile, known before its first encoded beat
  typedef struct packed {
    logic line_bad;
    logic word_bad;
  } tile_flags_t;

  // ===========================================================================
  // Job queue
  // ===========================================================================

  logic                                    job_valid;
  dc_evict_job_t                           job;
  logic                                    job_pop;
  logic                                    job_clean;
  logic          [$clog2(JOB_DEPTH+1)-1:0] job_count;

  wz_fifo #(
      .WIDTH($bits(dc_evict_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (tags_evict_push),
      .fifo_in_ready (evict_tags_room),
      .fifo_in_data  (tags_evict_job),
      .fifo_out_valid(job_valid),
      .fifo_out_ready(job_pop),
      .fifo_out_data (job),
      .fifo_count    (job_count)
  );

  // Tiles between the read engine and the write side, in encoder order
  logic                                     tile_room;
  logic                                     tile_valid;
  dc_evict_job_t                            tile_job;
  logic                                     tile_pop;
  logic          [$clog2(TILE_DEPTH+1)-1:0] tile_count;

  wz_fifo #(
      .WIDTH($bits(dc_evict_job_t)),
      .DEPTH(TILE_DEPTH)
  ) u_tile_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (job_pop && !job_clean),
      .fifo_in_ready (tile_room),
      .fifo_in_data  (job),
      .fifo_out_valid(tile_valid),
      .fifo_out_ready(tile_pop),
      .fifo_out_data (tile_job),
      .fifo_count    (tile_count)
  );

  // ===========================================================================
  // Pending-write records
  // ===========================================================================

  record_state_e  [WB_RECORDS-1:0]            rec_state_q;
  dc_evict_job_t  [WB_RECORDS-1:0]            rec_job_q;
  wz_tile_state_e [WB_RECORDS-1:0]            rec_tstate_q;
  logic           [WB_RECORDS-1:0][ RecW-1:0] rec_owner_q;
  logic           [WB_RECORDS-1:0][PendW-1:0] rec_pending_q;
  logic           [WB_RECORDS-1:0]            rec_read_q;
  logic           [WB_RECORDS-1:0]            rec_wb_error_q;
  logic           [WB_RECORDS-1:0]            rec_line_bad_q;
  logic           [WB_RECORDS-1:0]            rec_parity_bad_q;
  logic                                       rec_free_valid;
  logic           [      RecW-1:0]            rec_free;

  always_comb begin
    rec_free_valid = 1'b0;
    rec_free       = '0;
    for (int r = WB_RECORDS - 1; r >= 0; r--) begin
      if (rec_state_q[r] == REC_FREE) begin
        rec_free_valid = 1'b1;
        rec_free       = RecW'(r);
      end
    end
  end

  // ===========================================================================
  // Read engine
  // ===========================================================================

  // Two consecutive lines are read per cycle, and they sit in different banks. The arbiter
  // grants the second read only beside the first, so the pair returns in one cycle.
  logic                                     eng_active_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the write side takes the dirty bits from its own queue
  dc_evict_job_t                            eng_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     eng_stencil_q;
  logic          [                     5:0] eng_line_q;
  logic          [                     5:0] eng_lines;
  logic                                     eng_tile_has_stencil;
  logic                                     eng_clean;
  logic                                     clean_pending_q;
  logic                                     clean_drop_q;
  logic                                     clean_raw_q;
  logic          [       CACHE_ENTRY_W-1:0] clean_entry_q;
  logic                                     clean_done_offer;
  logic          [                     2:0] inflight_q;
  logic          [$clog2(LINE_DEPTH+1)-1:0] line_count;
  logic                                     line_room;
  logic                                     read_ok;
  logic                                     read_two;
  logic                                     read_grant;
  logic                                     read_pair;
  logic                                     read_last_one;
  logic                                     read_last;
  logic                                     read_tile_end;
  logic                                     line_pop;
  logic                                     report_hold;
  logic                                     range_last_inflight_q;

  // A clean tile is read for its depth range only, and never enters the encoder
  assign eng_clean = eng_job_q.dirty == '0;
  assign eng_tile_has_stencil = has_stencil_plane(eng_job_q.tile.format) && !eng_clean;
  assign eng_lines = plane_lines(eng_job_q.tile.format, eng_job_q.tile.samples_log2, eng_stencil_q);
  assign job_clean = job.dirty == '0;

  // Reads of a dirty tile are issued only with room for every entry in flight, and a clean
  // tile's lines take no room. The last two depth lines of a tile also wait for the range
  // register, so one finished range is held at most.
  assign read_last_one = (eng_line_q == eng_lines - 6'd1);
  assign report_hold = !eng_stencil_q && (eng_line_q + 6'd2 >= eng_lines) &&
      (range_last_inflight_q || evict_report_valid || clean_pending_q);
  assign read_ok = eng_active_q && (eng_clean || ((32'(line_count) + 32'(inflight_q)) < (LINE_DEPTH - 1))) &&
      !report_hold;
  // A pair starts at an even line, because the encoder builds its rows from aligned line pairs.
  // An even line read alone is therefore followed by its odd partner alone.
  assign read_two = read_ok && !read_last_one && !eng_line_q[0];
  assign read_grant = read_ok && arb_evict_grant[0];
  assign read_pair = read_grant && read_two && arb_evict_grant[1];
  assign read_last = read_grant && (read_pair ? (eng_line_q + 6'd2 == eng_lines) : read_last_one);
  assign read_tile_end = read_last && (eng_stencil_q || !eng_tile_has_stencil);

  // The next tile is taken in the cycle the current one reads its last lines
  assign job_pop = (!eng_active_q || read_tile_end) && job_valid && tile_room;

  for (genvar k = 0; k < CODEC_LINES; k++) begin : g_read
    assign evict_arb_valid[k] = (k == 0) ? read_ok : read_two;
    assign evict_arb_req[k].write = 1'b0;
    assign evict_arb_req[k].addr.cache_entry = eng_job_q.tile.entry;
    assign evict_arb_req[k].addr.stencil_plane = eng_stencil_q;
    assign evict_arb_req[k].addr.line = LINE_IN_TILE_W'(eng_line_q + 6'(k));
    assign evict_arb_req[k].lock = 1'b0;
    assign evict_arb_req[k].unlock = 1'b0;
    assign evict_arb_req[k].data = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_active_q  <= 1'b0;
      eng_job_q     <= '0;
      eng_stencil_q <= 1'b0;
      eng_line_q    <= '0;
    end else begin
      if (job_pop) begin
        eng_active_q  <= 1'b1;
        eng_job_q     <= job;
        eng_stencil_q <= 1'b0;
        eng_line_q    <= '0;
      end else if (read_grant) begin
        if (!read_last) begin
          eng_line_q <= eng_line_q + (read_pair ? 6'd2 : 6'd1);
        end else if (!eng_stencil_q && eng_tile_has_stencil) begin
          eng_stencil_q <= 1'b1;
          eng_line_q    <= '0;
        end else begin
          eng_active_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Lines in flight through the banks
  // ===========================================================================

  typedef struct packed {
    logic                     pair;
    logic                     plane_last;
    logic                     tile_last;
    logic                     stencil;
    logic                     clean;
    logic                     raw_in_memory;
    logic                     drop;
    logic [CACHE_ENTRY_W-1:0] entry;
    wz_codec_enc_tile_t       tile;
  } line_tag_t;

  line_tag_t [DC_RD_LAT-1:0] pipe_q;
  line_tag_t                 pipe_in;
  line_tag_t                 pipe_out;
  logic                      rsp_valid;
  logic                      rsp_pair;
  logic                      rsp_bad;

  assign pipe_in.pair              = read_pair;
  assign pipe_in.plane_last        = read_last;
  assign pipe_in.tile_last         = read_tile_end;
  assign pipe_in.stencil           = eng_stencil_q;
  assign pipe_in.clean             = eng_clean;
  assign pipe_in.raw_in_memory     = eng_job_q.raw_in_memory;
  assign pipe_in.drop              = eng_job_q.drop;
  assign pipe_in.entry             = eng_job_q.tile.entry;
  assign pipe_in.tile.format       = eng_job_q.tile.format;
  assign pipe_in.tile.samples_log2 = eng_job_q.tile.samples_log2;
  assign pipe_in.tile.compress_en  = front_all_surface[eng_job_q.tile.surface].compress_en;
  assign pipe_out                  = pipe_q[DC_RD_LAT-1];

  assign rsp_valid                 = banks_evict_rsp_valid[0];
  assign rsp_pair                  = rsp_valid && pipe_out.pair && banks_evict_rsp_valid[1];
  assign rsp_bad                   = banks_evict_rsp[0].poisoned || (rsp_pair && banks_evict_rsp[1].poisoned);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
      pipe_q     <= '0;
    end else begin
      inflight_q <= inflight_q + 3'(read_grant) - 3'(rsp_valid);
      pipe_q     <= {pipe_q[DC_RD_LAT-2:0], pipe_in};
    end
  end

  // A dropped tile's units are free once its last line is out of the banks
  assign evict_tags_units_free_valid = rsp_valid && pipe_out.tile_last && pipe_out.drop;
  assign evict_tags_units_free_entry = pipe_out.entry;

  // ===========================================================================
  // Exact range of the depth plane
  // ===========================================================================

  typedef struct packed {
    logic                     plane_last;
    logic                     bad;
    logic                     clean;
    logic                     raw_in_memory;
    logic                     drop;
    logic [CACHE_ENTRY_W-1:0] entry;
  } range_tag_t;

  range_tag_t                                    tree_in_tag;
  range_tag_t                                    tree_out_tag;
  logic       [CODEC_LINES-1:0]                  tree_in_valid;
  logic       [CODEC_LINES-1:0]                  tree_out_valid;
  logic       [CODEC_LINES-1:0][DEPTH_KEY_W-1:0] tree_out_min;
  logic       [CODEC_LINES-1:0][DEPTH_KEY_W-1:0] tree_out_max;
  logic                                          join_valid_q;
  range_tag_t                                    join_tag_q;
  logic       [DEPTH_KEY_W-1:0]                  join_min_q;
  logic       [DEPTH_KEY_W-1:0]                  join_max_q;
  logic       [DEPTH_KEY_W-1:0]                  acc_min_q;
  logic       [DEPTH_KEY_W-1:0]                  acc_max_q;
  logic                                          acc_started_q;
  logic                                          acc_bad_q;
  logic       [            2:0]                  tree_busy_q;

  assign tree_in_tag.plane_last    = pipe_out.plane_last;
  assign tree_in_tag.bad           = rsp_bad;
  assign tree_in_tag.entry         = pipe_out.entry;
  assign tree_in_tag.clean         = pipe_out.clean;
  assign tree_in_tag.drop          = pipe_out.drop;
  assign tree_in_tag.raw_in_memory = pipe_out.raw_in_memory;
  assign tree_in_valid[0]          = rsp_valid && !pipe_out.stencil;
  assign tree_in_valid[1]          = rsp_pair && !pipe_out.stencil;

  for (genvar k = 0; k < CODEC_LINES; k++) begin : g_tree
    /* verilator lint_off UNUSEDSIGNAL */  // the second tree's tag rides with the first
    range_tag_t tag_out;
    /* verilator lint_on UNUSEDSIGNAL */

    wz_dc_range_tree #(
        .PAYLOAD_W($bits(range_tag_t))
    ) u_range_tree (
        .clk             (clk),
        .rst_n           (rst_n),
        .tree_in_valid   (tree_in_valid[k]),
        .tree_in_format  (pipe_out.tile.format),
        .tree_in_line    (banks_evict_rsp[k].data),
        .tree_in_payload (tree_in_tag),
        .tree_out_valid  (tree_out_valid[k]),
        .tree_out_min    (tree_out_min[k]),
        .tree_out_max    (tree_out_max[k]),
        .tree_out_payload(tag_out)
    );

    if (k == 0) begin : g_tag
      assign tree_out_tag = tag_out;
    end
  end

  // Both lines of a pair are joined in a stage of their own, ahead of the running range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_valid_q <= 1'b0;
    end else begin
      join_valid_q <= tree_out_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (tree_out_valid[0]) begin
      join_tag_q <= tree_out_tag;
      join_min_q <= tree_out_valid[1] ? key_min(tree_out_min[0], tree_out_min[1]) : tree_out_min[0];
      join_max_q <= tree_out_valid[1] ? key_max(tree_out_max[0], tree_out_max[1]) : tree_out_max[0];
    end
  end

  logic report_load;

  assign report_load = join_valid_q && join_tag_q.plane_last && !acc_bad_q && !join_tag_q.bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_started_q         <= 1'b0;
      acc_bad_q             <= 1'b0;
      evict_report_valid    <= 1'b0;
      tree_busy_q           <= '0;
      range_last_inflight_q <= 1'b0;
    end else begin
      if (read_last && !eng_stencil_q) begin
        range_last_inflight_q <= 1'b1;
      end else if (join_valid_q && join_tag_q.plane_last) begin
        range_last_inflight_q <= 1'b0;
      end
      tree_busy_q <= tree_busy_q + 3'(tree_in_valid[0]) - 3'(join_valid_q);
      if (join_valid_q) begin
        acc_started_q <= !join_tag_q.plane_last;
        acc_bad_q     <= !join_tag_q.plane_last && (acc_bad_q || join_tag_q.bad);
      end
      evict_report_valid <= report_load;
    end
  end

  always_ff @(posedge clk) begin
    if (join_valid_q) begin
      acc_min_q <= acc_started_q ? key_min(acc_min_q, join_min_q) : join_min_q;
      acc_max_q <= acc_started_q ? key_max(acc_max_q, join_max_q) : join_max_q;
    end
    if (report_load) begin
      evict_report_entry <= join_tag_q.entry;
      evict_report_min   <= acc_started_q ? key_min(acc_min_q, join_min_q) : join_min_q;
      evict_report_max   <= acc_started_q ? key_max(acc_max_q, join_max_q) : join_max_q;
    end
  end

  // ===========================================================================
  // Feed records
  // ===========================================================================

  // The feed takes a tile's entry, format and length from this record and a line counter.
  // The buffer entry keeps its own coded copy, so an uncorrectable error in either one is
  // covered by the other.
  feed_record_t                            feed_in;
  logic         [          FeedCheckW-1:0] feed_in_check;
  feed_record_t                            feed_out;
  logic         [          FeedCheckW-1:0] feed_out_check;
  feed_record_t                            feed_rec;
  logic                                    feed_push;
  logic                                    feed_room;
  logic                                    feed_valid;
  logic                                    feed_pop;
  logic                                    feed_single;
  logic                                    feed_double;
  logic         [$clog2(TILE_DEPTH+1)-1:0] feed_count;
  logic         [                     6:0] feed_line_q;
  logic         [                     6:0] feed_line_next;
  logic         [                     5:0] feed_depth_lines;
  logic         [                     5:0] feed_stencil_lines;

  assign feed_push = read_grant && !eng_clean && !eng_stencil_q && (eng_line_q == '0);
  assign feed_depth_lines = plane_lines(eng_job_q.tile.format, eng_job_q.tile.samples_log2, 1'b0);
  assign feed_stencil_lines = plane_lines(eng_job_q.tile.format, eng_job_q.tile.samples_log2, 1'b1);
  assign feed_in.lines = 7'(feed_depth_lines) + (eng_tile_has_stencil ? 7'(feed_stencil_lines) : 7'd0);
  assign feed_in.entry = eng_job_q.tile.entry;
  assign feed_in.tile = pipe_in.tile;

  wz_secded_enc #(
      .DATA_W(FeedW)
  ) u_feed_enc (
      .enc_data (feed_in),
      .enc_check(feed_in_check)
  );

  wz_fifo #(
      .WIDTH(FeedW + FeedCheckW),
      .DEPTH(TILE_DEPTH)
  ) u_feed_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (feed_push),
      .fifo_in_ready (feed_room),
      .fifo_in_data  ({feed_in, feed_in_check}),
      .fifo_out_valid(feed_valid),
      .fifo_out_ready(feed_pop),
      .fifo_out_data ({feed_out, feed_out_check}),
      .fifo_count    (feed_count)
  );

  wz_secded_dec #(
      .DATA_W(FeedW)
  ) u_feed_dec (
      .dec_data      (feed_out),
      .dec_check     (feed_out_check),
      .dec_data_fixed(feed_rec),
      .dec_single    (feed_single),
      .dec_double    (feed_double)
  );

  // ===========================================================================
  // Line buffer and encoder input
  // ===========================================================================

  // One entry holds the lines of one read cycle, and leaves as one encoder transfer
  wb_line_t                                                      line_in;
  wb_line_t                                                      line_out;
  logic                                                          line_out_valid;
  logic               [         CODEC_LINES-1:0][    LINE_W-1:0] line_fixed;
  logic               [         CODEC_LINES-1:0][LINE_WORDS-1:0] line_single;
  logic               [         CODEC_LINES-1:0][LINE_WORDS-1:0] line_double;
  wb_control_t                                                   line_control;
  logic                                                          control_single;
  logic                                                          control_double;
  logic                                                          pair_fixed;
  logic                                                          pair_single;
  logic                                                          pair_double;
  logic                                                          feed_pair;
  logic                                                          feed_last;
  wz_codec_enc_tile_t                                            feed_tile;
  logic               [       CACHE_ENTRY_W-1:0]                 feed_entry;
  logic                                                          line_word_bad;
  logic                                                          line_corrected;
  logic                                                          line_poison_room;
  tile_flags_t                                                   feed_flags_q;
  tile_flags_t                                                   feed_flags;
  logic                                                          flags_room;
  logic                                                          flags_valid;
  tile_flags_t                                                   flags;
  logic                                                          flags_pop;
  logic               [$clog2(TILE_DEPTH+1)-1:0]                 flags_count;

  assign line_in.data = banks_evict_rsp[0].data;
  assign line_in.data1 = banks_evict_rsp[1].data;
  assign line_in.pair = rsp_pair;
  assign line_in.control.pair = rsp_pair;
  assign line_in.control.bad = rsp_bad;
  assign line_in.control.last = pipe_out.tile_last;
  assign line_in.control.entry = pipe_out.entry;
  assign line_in.control.tile = pipe_out.tile;

  wz_secded_enc #(
      .DATA_W(ControlW)
  ) u_control_enc (
      .enc_data (line_in.control),
      .enc_check(line_in.control_check)
  );

  wz_secded_enc #(
      .DATA_W(1)
  ) u_pair_enc (
      .enc_data (rsp_pair),
      .enc_check(line_in.pair_check)
  );

  wz_secded_words_enc #(
      .WORDS (LINE_WORDS),
      .WORD_W(64)
  ) u_line_enc (
      .enc_data (banks_evict_rsp[0].data),
      .enc_check(line_in.check)
  );

  wz_secded_words_enc #(
      .WORDS (LINE_WORDS),
      .WORD_W(64)
  ) u_line_enc1 (
      .enc_data (banks_evict_rsp[1].data),
      .enc_check(line_in.check1)
  );

  wz_fifo_ram #(
      .WIDTH($bits(wb_line_t)),
      .DEPTH(LINE_DEPTH)
  ) u_line_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rsp_valid && !pipe_out.clean),
      .fifo_in_ready (line_room),
      .fifo_in_data  (line_in),
      .fifo_out_valid(line_out_valid),
      .fifo_out_ready(line_pop),
      .fifo_out_data (line_out),
      .fifo_count    (line_count)
  );

  wz_secded_words_dec #(
      .WORDS (LINE_WORDS),
      .WORD_W(64)
  ) u_line_dec (
      .dec_data      (line_out.data),
      .dec_check     (line_out.check),
      .dec_data_fixed(line_fixed[0]),
      .dec_single    (line_single[0]),
      .dec_double    (line_double[0])
  );

  wz_secded_words_dec #(
      .WORDS (LINE_WORDS),
      .WORD_W(64)
  ) u_line_dec1 (
      .dec_data      (line_out.data1),
      .dec_check     (line_out.check1),
      .dec_data_fixed(line_fixed[1]),
      .dec_single    (line_single[1]),
      .dec_double    (line_double[1])
  );

  wz_secded_dec #(
      .DATA_W(ControlW)
  ) u_control_dec (
      .dec_data      (line_out.control),
      .dec_check     (line_out.control_check),
      .dec_data_fixed(line_control),
      .dec_single    (control_single),
      .dec_double    (control_double)
  );

  wz_secded_dec #(
      .DATA_W(1)
  ) u_pair_dec (
      .dec_data      (line_out.pair),
      .dec_check     (line_out.pair_check),
      .dec_data_fixed(pair_fixed),
      .dec_single    (pair_single),
      .dec_double    (pair_double)
  );

  // Pair flag, entry, format and tile end from whichever copy passes its code
  assign feed_pair = control_double ? pair_fixed : line_control.pair;
  assign feed_line_next = feed_line_q + (feed_pair ? 7'd2 : 7'd1);
  assign feed_last = feed_double ? line_control.last : (feed_line_next >= feed_rec.lines);
  assign feed_tile = feed_double ? line_control.tile : feed_rec.tile;
  assign feed_entry = feed_double ? line_control.entry : feed_rec.entry;
  assign feed_pop = line_pop && feed_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_line_q <= '0;
    end else if (line_pop) begin
      feed_line_q <= feed_last ? 7'd0 : feed_line_next;
    end
  end

  // The second line's checks count only when the entry holds a pair
  assign line_word_bad = (|line_double[0]) || (feed_pair && (|line_double[1])) || control_double || pair_double ||
      feed_double;
  assign line_corrected = (|line_single[0]) || (feed_pair && (|line_single[1])) || control_single || pair_single ||
      (feed_single && feed_last);

  assign evict_codec_enc_valid = line_out_valid && feed_valid && line_poison_room;
  assign evict_codec_enc_tile = feed_tile;
  assign evict_codec_enc_lines.data = {feed_pair ? line_fixed[1] : LINE_W'(0), line_fixed[0]};
  assign evict_codec_enc_lines.pair = feed_pair;
  assign evict_codec_enc_lines.last = feed_last;
  assign line_pop = evict_codec_enc_valid && codec_evict_enc_ready;

  // A bad line still goes through the encoder, and the tile's beats then carry no strobe
  assign feed_flags.line_bad = feed_flags_q.line_bad || (line_control.bad && !control_double);
  assign feed_flags.word_bad = feed_flags_q.word_bad || line_word_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_flags_q <= '0;
    end else begin
      if (line_pop) begin
        feed_flags_q <= feed_last ? '0 : feed_flags;
      end
    end
  end

  // Corrected entries, counted once as they leave
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_ctrl_ecc_corrected <= 1'b0;
    end else begin
      evict_ctrl_ecc_corrected <= line_pop && line_corrected && !line_word_bad;
    end
  end

  wz_fifo #(
      .WIDTH($bits(tile_flags_t)),
      .DEPTH(TILE_DEPTH)
  ) u_flags_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (line_pop && feed_last),
      .fifo_in_ready (flags_room),
      .fifo_in_data  (feed_flags),
      .fifo_out_valid(flags_valid),
      .fifo_out_ready(flags_pop),
      .fifo_out_data (flags),
      .fifo_count    (flags_count)
  );

  assign evict_chk_overflow = (rsp_valid && !pipe_out.clean && !line_room) || (line_pop && feed_last && !flags_room) ||
      (feed_push && !feed_room) || (line_out_valid && !feed_valid);

  // ===========================================================================
  // Write side
  // ===========================================================================

  // A tile is written in segments. A compressed tile, or one that memory does not hold raw,
  // is one burst of its whole block. A tile that memory holds raw and that encodes raw again
  // is walked line by line, and each run of dirty lines is one burst while the beats of
  // clean lines are taken from the encoder and dropped.
  write_state_e                           wr_state_q;
  logic                                   wr_req_valid_q;
  logic                                   wr_stencil_q;
  logic                                   wr_split_q;
  logic                                   wr_bad_q;
  logic                                   wr_line_mode_q;
  logic                                   wr_owner_used_q;
  logic         [               RecW-1:0] wr_owner_q;
  logic         [               RecW-1:0] wr_record_q;
  logic         [  DIRTY_DEPTH_LINES-1:0] wr_mask_q;
  logic         [DIRTY_STENCIL_LINES-1:0] wr_stencil_mask_q;
  logic         [      CODEC_BEATS_W-1:0] wr_left_q;
  logic         [     MEM_BEAT_IDX_W-1:0] wr_pos_q;
  logic         [      CODEC_BEATS_W-1:0] wr_beats_q;
  logic         [      CODEC_BEATS_W-1:0] wr_count_q;
  logic                                   wr_start;
  logic                                   wr_split;
  logic                                   wr_fire;
  logic                                   wr_skip;
  logic                                   wr_take;
  logic                                   wr_seg_last;
  logic                                   wr_plane_end;
  logic                                   wr_tile_end;
  logic                                   wr_seg_write;
  logic         [      CODEC_BEATS_W-1:0] wr_seg_beats;
  logic                                   wr_seg_go;
  logic                                   wr_burst_alloc;
  logic         [      CODEC_BEATS_W-1:0] wr_depth_beats;
  logic         [      CODEC_BEATS_W-1:0] wr_stencil_beats;
  logic         [                    5:0] wr_run_lines;

  assign wr_depth_beats = CODEC_BEATS_W'({plane_lines(tile_job.tile.format, tile_job.tile.samples_log2, 1'b0), 1'b0});
  assign wr_stencil_beats = CODEC_BEATS_W'({plane_lines(tile_job.tile.format, tile_job.tile.samples_log2, 1'b1), 1'b0});

  // A raw D32F S8 tile is written as two planes, a compressed one as one block
  assign wr_split = (codec_evict_enc_info.state == TSTATE_RAW) && has_stencil_plane(tile_job.tile.format);
  assign wr_start = (wr_state_q == WR_IDLE) && codec_evict_enc_valid && tile_valid && flags_valid && rec_free_valid;

  // Length of the run of lines that share the dirty state of the first one
  always_comb begin
    logic run_open;
    wr_run_lines = '0;
    run_open     = 1'b1;
    for (int unsigned l = 0; l < DIRTY_DEPTH_LINES; l++) begin
      if (run_open && (wr_mask_q[l] == wr_mask_q[0])) begin
        wr_run_lines = wr_run_lines + 1'b1;
      end else begin
        run_open = 1'b0;
      end
    end
  end

  // Next segment of the plane
  always_comb begin
    if (wr_line_mode_q) begin
      wr_seg_write = wr_mask_q[0];
      wr_seg_beats = CODEC_BEATS_W'({wr_run_lines, 1'b0});
      if (wr_seg_beats > wr_left_q) begin
        wr_seg_beats = wr_left_q;
      end
    end else begin
      wr_seg_write = 1'b1;
      wr_seg_beats = wr_left_q;
    end
  end

  // The first burst of a tile goes out under its own record, and each later one takes another
  assign wr_burst_alloc = (wr_state_q == WR_NEXT) && (wr_left_q != '0) && wr_seg_write && wr_owner_used_q;
  assign wr_seg_go = (wr_state_q == WR_NEXT) && (wr_left_q != '0) && (!wr_burst_alloc || rec_free_valid);

  assign wr_fire = (wr_state_q == WR_DATA) && codec_evict_enc_valid && mem_cache_wdata_ready;
  assign wr_skip = (wr_state_q == WR_SKIP) && codec_evict_enc_valid;
  assign wr_take = wr_fire || wr_skip;
  assign wr_seg_last = wr_count_q == wr_beats_q - 1'b1;
  assign wr_plane_end = wr_take && (wr_left_q == CODEC_BEATS_W'(1));
  assign wr_tile_end = wr_plane_end && !(wr_split_q && !wr_stencil_q);
  assign tile_pop = wr_tile_end;
  assign flags_pop = tile_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state_q        <= WR_IDLE;
      wr_req_valid_q    <= 1'b0;
      wr_stencil_q      <= 1'b0;
      wr_split_q        <= 1'b0;
      wr_bad_q          <= 1'b0;
      wr_line_mode_q    <= 1'b0;
      wr_owner_used_q   <= 1'b0;
      wr_owner_q        <= '0;
      wr_record_q       <= '0;
      wr_mask_q         <= '0;
      wr_stencil_mask_q <= '0;
      wr_left_q         <= '0;
      wr_pos_q          <= '0;
      wr_beats_q        <= '0;
      wr_count_q        <= '0;
    end else begin
      case (wr_state_q)
        WR_IDLE: begin
          if (wr_start) begin
            wr_state_q        <= WR_NEXT;
            wr_stencil_q      <= 1'b0;
            wr_split_q        <= wr_split;
            wr_bad_q          <= flags.line_bad || flags.word_bad;
            wr_line_mode_q    <= tile_job.raw_in_memory && (codec_evict_enc_info.state == TSTATE_RAW);
            wr_owner_used_q   <= 1'b0;
            wr_owner_q        <= rec_free;
            wr_mask_q         <= tile_job.dirty[DIRTY_DEPTH_LINES-1:0];
            wr_stencil_mask_q <= tile_job.dirty[DIRTY_W-1-:DIRTY_STENCIL_LINES];
            wr_left_q         <= wr_split ? wr_depth_beats : codec_evict_enc_info.beats;
            wr_pos_q          <= '0;
          end
        end
        WR_NEXT: begin
          if (wr_seg_go) begin
            wr_beats_q <= wr_seg_beats;
            wr_count_q <= '0;
            if (wr_seg_write) begin
              wr_state_q      <= WR_REQ;
              wr_req_valid_q  <= 1'b1;
              wr_owner_used_q <= 1'b1;
              wr_record_q     <= wr_owner_used_q ? rec_free : wr_owner_q;
            end else begin
              wr_state_q <= WR_SKIP;
            end
          end
        end
        WR_REQ: begin
          if (mem_cache_wr_ready) begin
            wr_req_valid_q <= 1'b0;
            wr_state_q     <= WR_DATA;
          end
        end
        default: begin
          if (wr_take) begin
            wr_count_q <= wr_count_q + 1'b1;
            wr_left_q  <= wr_left_q - 1'b1;
            wr_pos_q   <= wr_pos_q + 1'b1;
            if (wr_pos_q[0]) begin
              wr_mask_q <= wr_mask_q >> 1;
            end
            if (wr_tile_end) begin
              wr_state_q <= WR_IDLE;
            end else if (wr_plane_end) begin
              wr_state_q   <= WR_NEXT;
              wr_stencil_q <= 1'b1;
              wr_left_q    <= wr_stencil_beats;
              wr_pos_q     <= '0;
              wr_mask_q    <= DIRTY_DEPTH_LINES'(wr_stencil_mask_q);
            end else if (wr_seg_last) begin
              wr_state_q <= WR_NEXT;
            end
          end
        end
      endcase
    end
  end

  assign cache_mem_wr_valid          = wr_req_valid_q;
  assign cache_mem_wr_req.id         = AXI_ID_W'(wr_record_q);
  assign cache_mem_wr_req.obj        = wr_stencil_q ? OBJ_STENCIL : OBJ_DEPTH;
  assign cache_mem_wr_req.surface    = tile_job.tile.surface;
  assign cache_mem_wr_req.tile_x     = tile_job.tile.tile_x;
  assign cache_mem_wr_req.tile_y     = tile_job.tile.tile_y;
  assign cache_mem_wr_req.first_beat = wr_pos_q;
  assign cache_mem_wr_req.beats      = (MEM_BEAT_IDX_W + 1)'(wr_beats_q);

  // A beat that failed a check goes out with no strobe set, so memory keeps its old image
  assign evict_codec_enc_ready       = ((wr_state_q == WR_DATA) && mem_cache_wdata_ready) || (wr_state_q == WR_SKIP);
  assign cache_mem_wdata_valid       = (wr_state_q == WR_DATA) && codec_evict_enc_valid;
  assign cache_mem_wdata.data        = codec_evict_enc_beat.data;
  assign cache_mem_wdata.strb        = (wr_bad_q || codec_evict_enc_beat.error) ? '0 : '1;
  assign cache_mem_wdata.last        = wr_seg_last;

  // ===========================================================================
  // Record progress
  // ===========================================================================

  // The tile's own record counts the bursts of the tile still unanswered, and only the last
  // response moves it on. A burst after the first holds a record of its own for its AXI ID,
  // because the memory interface takes one request per ID at a time.
  logic [      RecW-1:0] resp_record;
  logic [      RecW-1:0] resp_owner;
  logic                  resp_known;
  logic                  update_valid;
  logic [      RecW-1:0] update_record;
  logic                  update_hold_q;
  logic [      RecW-1:0] update_record_q;
  logic                  done_pick_valid;
  logic [      RecW-1:0] done_pick;
  logic                  poison_pick_valid;
  logic [      RecW-1:0] poison_pick;
  logic [WB_RECORDS-1:0] rec_ready_to_update;
  logic                  update_error;

  assign resp_record = mem_cache_wresp.id[RecW-1:0];
  assign resp_known = mem_cache_wresp_valid && (32'(mem_cache_wresp.id) < WB_RECORDS);
  assign resp_owner = (rec_state_q[resp_record] == REC_BURST) ? rec_owner_q[resp_record] : resp_record;
  assign evict_chk_wresp_unexpected = mem_cache_wresp_valid && ((32'(mem_cache_wresp.id) >= WB_RECORDS) ||
      !(rec_state_q[resp_record] inside {REC_WRITE, REC_BURST}) || rec_state_q[resp_owner] != REC_WRITE ||
      rec_pending_q[resp_owner] == '0);

  always_comb begin
    for (int unsigned r = 0; r < WB_RECORDS; r++) begin
      rec_ready_to_update[r] = (rec_state_q[r] == REC_WRITE) && rec_read_q[r] && (rec_pending_q[r] == '0);
    end
  end

  always_comb begin
    update_valid      = 1'b0;
    update_record     = '0;
    done_pick_valid   = 1'b0;
    done_pick         = '0;
    poison_pick_valid = 1'b0;
    poison_pick       = '0;
    for (int r = WB_RECORDS - 1; r >= 0; r--) begin
      if (rec_state_q[r] == REC_UPDATE && !update_hold_q) begin
        update_valid  = 1'b1;
        update_record = RecW'(r);
      end
      if (rec_state_q[r] == REC_DONE) begin
        done_pick_valid = 1'b1;
        done_pick       = RecW'(r);
      end
      if (rec_state_q[r] == REC_POISON) begin
        poison_pick_valid = 1'b1;
        poison_pick       = RecW'(r);
      end
    end
    if (update_hold_q) begin
      update_valid  = 1'b1;
      update_record = update_record_q;
    end
  end

  // The offered update stays on one record until the tile table takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_hold_q   <= 1'b0;
      update_record_q <= '0;
    end else begin
      update_hold_q   <= update_valid && !ttab_evict_update_ready;
      update_record_q <= update_record;
    end
  end

  assign evict_ttab_update_valid   = update_valid;
  assign evict_ttab_update.surface = rec_job_q[update_record].tile.surface;
  assign evict_ttab_update.tile_x  = rec_job_q[update_record].tile.tile_x;
  assign evict_ttab_update.tile_y  = rec_job_q[update_record].tile.tile_y;
  assign evict_ttab_update.state   = update_error ? TSTATE_RAW : rec_tstate_q[update_record];

  function automatic logic record_error(input logic [RecW-1:0] record);
    return rec_wb_error_q[record] || rec_line_bad_q[record] || rec_parity_bad_q[record];
  endfunction

  // A tile that is about to be poisoned is recorded as raw
  assign update_error = record_error(update_record);

  // An encoder buffer error poisons the tile at its first failing beat, so that the record
  // does not wait for the write responses. The later poison of its record then logs nothing.
  logic early_poison;
  logic early_sent_q;
  logic poison_take;

  assign early_poison = codec_evict_enc_valid && codec_evict_enc_beat.error && tile_valid && !early_sent_q;

  // A line word that fails its code poisons its tile as the line leaves the buffer, ahead of
  // the rest of the tile and of its write responses, so the record is not held back by them.
  // Requests are queued because an early poison takes the port first, and the line buffer
  // stops while the queue is full, so that a request of a second bad tile is never lost.
  logic                     line_poison_q;
  logic [CACHE_ENTRY_W-1:0] line_poison_entry_q;
  logic                     line_poison_send;
  logic                     line_poison_push;
  logic [              1:0] line_poison_count;

  assign line_poison_push = line_pop && line_word_bad && !feed_flags_q.word_bad;
  assign line_poison_send = line_poison_q && !early_poison;
  assign poison_take      = poison_pick_valid && !early_poison && !line_poison_q;

  logic [CACHE_ENTRY_W-1:0] line_poison_entry;

  assign line_poison_entry = feed_entry;

  wz_fifo #(
      .WIDTH(CACHE_ENTRY_W),
      .DEPTH(2)
  ) u_line_poison_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (line_poison_push),
      .fifo_in_ready (line_poison_room),
      .fifo_in_data  (line_poison_entry),
      .fifo_out_valid(line_poison_q),
      .fifo_out_ready(line_poison_send),
      .fifo_out_data (line_poison_entry_q),
      .fifo_count    (line_poison_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_sent_q <= 1'b0;
    end else if (tile_pop) begin
      early_sent_q <= 1'b0;
    end else if (early_poison) begin
      early_sent_q <= 1'b1;
    end
  end

  assign evict_tags_poison_valid = early_poison || line_poison_q || poison_pick_valid;
  assign evict_tags_poison_entry = early_poison ? tile_job.tile.entry :
      line_poison_q ? line_poison_entry_q : rec_job_q[poison_pick].tile.entry;
  // A failed write response poisons without a record because the memory interface has logged it
  always_comb begin
    if (early_poison || line_poison_q) begin
      evict_tags_poison_cause = FAULT_WB_ERROR;
    end else if (rec_line_bad_q[poison_pick]) begin
      evict_tags_poison_cause = FAULT_ECC_DCACHE;
    end else if (rec_parity_bad_q[poison_pick]) begin
      evict_tags_poison_cause = FAULT_WB_ERROR;
    end else begin
      evict_tags_poison_cause = FAULT_NONE;
    end
  end

  // An entry leaves only after its exact range has been taken, so the report names the right tile.
  // A clean tile finishes once its range is out, and keeps the memory format it was filled from.
  assign clean_done_offer = clean_pending_q && !evict_report_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_pending_q <= 1'b0;
      clean_drop_q    <= 1'b0;
      clean_raw_q     <= 1'b0;
      clean_entry_q   <= '0;
    end else if (join_valid_q && join_tag_q.plane_last && join_tag_q.clean) begin
      clean_pending_q <= 1'b1;
      clean_drop_q    <= join_tag_q.drop;
      clean_raw_q     <= join_tag_q.raw_in_memory;
      clean_entry_q   <= join_tag_q.entry;
    end else if (clean_done_offer && tags_evict_done_ready) begin
      clean_pending_q <= 1'b0;
    end
  end

  assign evict_tags_done_valid = clean_done_offer || (done_pick_valid && !range_last_inflight_q && !evict_report_valid);
  assign evict_tags_done_entry = clean_done_offer ? clean_entry_q : rec_job_q[done_pick].tile.entry;
  assign evict_tags_done_drop = clean_done_offer ? clean_drop_q : rec_job_q[done_pick].drop;
  assign evict_tags_done_raw = clean_done_offer ? clean_raw_q : (rec_tstate_q[done_pick] == TSTATE_RAW);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state_q             <= '{default: REC_FREE};
      rec_job_q               <= '0;
      rec_tstate_q            <= '{default: TSTATE_RAW};
      rec_owner_q             <= '0;
      rec_pending_q           <= '0;
      rec_read_q              <= '0;
      rec_wb_error_q          <= '0;
      rec_line_bad_q          <= '0;
      rec_parity_bad_q        <= '0;
      cache_ctrl_tile_written <= 1'b0;
    end else begin
      cache_ctrl_tile_written <= 1'b0;

      // Beats leaving for memory
      if (wr_fire && codec_evict_enc_beat.error) begin
        rec_parity_bad_q[wr_owner_q] <= 1'b1;
      end

      // Bursts started and answered
      for (int unsigned r = 0; r < WB_RECORDS; r++) begin
        if (RecW'(r) == wr_owner_q || (resp_known && RecW'(r) == resp_owner)) begin
          rec_pending_q[r] <= rec_pending_q[r] + PendW'(wr_seg_go && wr_seg_write && RecW'(r) == wr_owner_q) -
              PendW'(resp_known && RecW'(r) == resp_owner);
        end
      end
      if (wr_tile_end) begin
        rec_read_q[wr_owner_q] <= 1'b1;
      end
      if (resp_known) begin
        if (mem_cache_wresp.error) begin
          rec_wb_error_q[resp_owner] <= 1'b1;
        end
        if (rec_state_q[resp_record] == REC_BURST) begin
          rec_state_q[resp_record] <= REC_FREE;
        end
      end

      for (int unsigned r = 0; r < WB_RECORDS; r++) begin
        if (rec_ready_to_update[r]) begin
          rec_state_q[r] <= REC_UPDATE;
        end
      end

      if (update_valid && ttab_evict_update_ready) begin
        rec_state_q[update_record] <= update_error ? REC_POISON : REC_DONE;
        cache_ctrl_tile_written <= 1'b1;
      end
      if (poison_take) begin
        rec_state_q[poison_pick] <= REC_DONE;
      end
      if (evict_tags_done_valid && tags_evict_done_ready && !clean_done_offer) begin
        rec_state_q[done_pick] <= REC_FREE;
      end

      // A record is taken after the updates above, since only a free record is taken
      if (wr_start) begin
        rec_state_q[rec_free]      <= REC_WRITE;
        rec_job_q[rec_free]        <= tile_job;
        rec_tstate_q[rec_free]     <= codec_evict_enc_info.state;
        rec_read_q[rec_free]       <= 1'b0;
        rec_wb_error_q[rec_free]   <= 1'b0;
        rec_line_bad_q[rec_free]   <= flags.line_bad;
        rec_parity_bad_q[rec_free] <= flags.word_bad;
      end
      if (wr_burst_alloc && rec_free_valid) begin
        rec_state_q[rec_free] <= REC_BURST;
        rec_owner_q[rec_free] <= wr_owner_q;
      end
    end
  end

  // Tiles still being read or written, which a fast clear waits for
  assign evict_writing = (job_count != '0) || eng_active_q || (tile_count != '0) || (wr_state_q != WR_IDLE) ||
      (|rec_state_q) || clean_pending_q;

  assign evict_tags_idle = (job_count == '0) && !eng_active_q && (inflight_q == '0) && !line_out_valid &&
      (line_count == '0) && (tile_count == '0) && (flags_count == '0) && (feed_count == '0) &&
      (wr_state_q == WR_IDLE) && codec_evict_enc_idle && !(|rec_state_q) && (tree_busy_q == '0) && !evict_report_valid &&
      !clean_pending_q && (line_poison_count == '0);

endmodule
