// =============================================================================
// wz_codec_enc.sv : Tile encoder with format choice and range
// =============================================================================

module wz_codec_enc
  import wz_pkg::*;
  import wz_codec_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     cache_codec_enc_valid,
    output logic                     cache_codec_enc_ready,
    input  wz_codec_enc_tile_t       cache_codec_enc_tile,
    input  wz_codec_lines_t          cache_codec_enc_lines,
    output logic                     codec_cache_enc_valid,
    input  logic                     codec_cache_enc_ready,
    output wz_codec_enc_info_t       codec_cache_enc_info,
    output wz_codec_enc_beat_t       codec_cache_enc_beat,
    output logic               [1:0] codec_cache_enc_corrected,
    output logic                     codec_enc_idle
);

  localparam int unsigned SlotBeats = 10 * MSAA_MAX;
  localparam int unsigned BufAddrW = $clog2(SlotBeats);
  localparam int unsigned Sets = 2;

  // Fit steps: slope tables (six stages), base sums, base in two halves, field check. The
  // lane offsets are summed four lanes per step from FitSums and written two steps later.
  localparam logic [3:0] FitSums = 4'd7;
  localparam logic [3:0] FitBaseLow = 4'd8;
  localparam logic [3:0] FitBaseHigh = 4'd9;
  localparam logic [3:0] FitUsable = 4'd10;
  localparam logic [3:0] FitEnd = 4'd12;
  localparam int unsigned GroupLanes = 4;
  localparam int unsigned Groups = SAMPLE_LANES / GroupLanes;

  typedef logic [31:0] value_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;
  typedef logic signed [RES_W-1:0] res_t;

  // Per-beat context carried down the scan pipeline, so a new tile can follow at once
  typedef struct packed {
    wz_format_e               format;
    logic [1:0]               samples_log2;
    logic                     set;
    logic                     last;
    logic [CODEC_BEATS_W-1:0] beat;
  } scan_tag_t;

  // ===========================================================================
  // Input side
  // ===========================================================================

  logic               [    ENC_SLOTS-1:0]       slot_release;
  logic                                         in_write;
  logic               [   ENC_SLOT_W-1:0]       in_write_slot;
  logic               [CODEC_BEATS_W-1:0]       in_write_beat;
  logic               [   AXI_DATA_W-1:0]       in_write_data;
  logic               [    ENC_SLOTS-1:0]       slot_full;
  wz_codec_enc_tile_t                           slot_tile     [ENC_SLOTS];
  logic               [       POINTS-1:0][31:0] slot_points   [ENC_SLOTS];
  logic               [    STENCIL_W-1:0]       slot_stencil  [ENC_SLOTS];
  logic                                         slot_uniform  [ENC_SLOTS];
  value_t                                       slot_min      [ENC_SLOTS];
  value_t                                       slot_max      [ENC_SLOTS];
  logic                                         in_idle;

  wz_codec_enc_in u_in (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cache_codec_enc_valid(cache_codec_enc_valid),
      .cache_codec_enc_ready(cache_codec_enc_ready),
      .cache_codec_enc_tile (cache_codec_enc_tile),
      .cache_codec_enc_lines(cache_codec_enc_lines),
      .enc_slot_release     (slot_release),
      .enc_write            (in_write),
      .enc_write_slot       (in_write_slot),
      .enc_write_beat       (in_write_beat),
      .enc_write_data       (in_write_data),
      .enc_slot_full        (slot_full),
      .enc_slot_tile        (slot_tile),
      .enc_slot_points      (slot_points),
      .enc_slot_stencil     (slot_stencil),
      .enc_slot_uniform     (slot_uniform),
      .enc_slot_min         (slot_min),
      .enc_slot_max         (slot_max),
      .enc_in_idle          (in_idle)
  );

  // ===========================================================================
  // Set ownership
  // ===========================================================================

  // A set holds one tile's planes from its fit to its format choice. Fit, scan and choice
  // take tiles in slot order, each on its own set, so the fit of one tile overlaps the scan
  // of the one before.
  logic               [      Sets-1:0] set_ready_q;
  logic               [      Sets-1:0] set_skip_q;
  logic               [      Sets-1:0] set_scanned_q;
  logic               [      Sets-1:0] set_done_q;
  logic                                side_busy;
  logic                                side_busy_slot;

  // ===========================================================================
  // Fit side
  // ===========================================================================

  logic                                fit_active_q;
  logic                                fit_set_q;
  logic               [ENC_SLOT_W-1:0] fit_slot_q;
  logic               [           3:0] fit_step_q;
  logic                                fit_start;
  logic                                fit_skip;
  logic                                fit_end;
  logic               [    PLANES-1:0] tab_done       [Sets];
  wz_codec_enc_tile_t                  fit_tile;

  assign fit_tile = slot_tile[fit_slot_q];
  assign fit_skip = !fit_tile.compress_en || !slot_uniform[fit_slot_q];

  // The set's field slot must also be out of the output side's hands
  assign fit_start = !fit_active_q && slot_full[fit_slot_q] && !set_ready_q[fit_set_q] &&
      !(side_busy && side_busy_slot == fit_set_q);
  assign fit_end = (fit_start && fit_skip) || (fit_active_q && fit_step_q == FitEnd && &tab_done[fit_set_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fit_active_q <= 1'b0;
      fit_set_q    <= 1'b0;
      fit_slot_q   <= '0;
      fit_step_q   <= '0;
    end else begin
      if (fit_start && !fit_skip) begin
        fit_active_q <= 1'b1;
        fit_step_q   <= '0;
      end else if (fit_active_q && fit_step_q != FitEnd) begin
        fit_step_q <= fit_step_q + 1'b1;
      end
      if (fit_end) begin
        fit_active_q <= 1'b0;
        fit_set_q    <= !fit_set_q;
        fit_slot_q   <= next_enc_slot(fit_slot_q);
      end
    end
  end

  slope_t [PLANES-1:0] gx_q           [  Sets];
  slope_t [PLANES-1:0] gy_q           [  Sets];
  eval_t  [PLANES-1:0] base_q         [  Sets];
  logic   [PLANES-1:0] usable_q       [  Sets];
  table_t [PLANES-1:0] tab_x          [  Sets];
  table_t [PLANES-1:0] tab_y          [  Sets];
  table_t [PLANES-1:0] tab_s          [  Sets];
  eval_t               fit_save_q     [PLANES];
  eval_t               fit_carry_q    [PLANES];
  logic   [HALF_W-1:0] fit_low_q      [PLANES];
  logic                fit_low_carry_q[PLANES];

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
    logic        [        5:0] ref_pixel;
    logic        [        5:0] x_pixel;
    logic        [        5:0] y_pixel;
    value_t                    ref_value;
    value_t                    x_value;
    value_t                    y_value;
    logic signed [SLOPE_W-1:0] x_diff;
    logic signed [SLOPE_W-1:0] y_diff;
    eval_t                     fit_save;
    eval_t                     fit_carry;
    logic        [   HALF_W:0] fit_low;

    assign ref_pixel = point_pixel(wz_codec_plane_e'(plane), 2'd0);
    assign x_pixel = point_pixel(wz_codec_plane_e'(plane), 2'd1);
    assign y_pixel = point_pixel(wz_codec_plane_e'(plane), 2'd2);
    assign ref_value = slot_points[fit_slot_q][3*plane];
    assign x_value = slot_points[fit_slot_q][3*plane+1];
    assign y_value = slot_points[fit_slot_q][3*plane+2];

    // The partner to the right or below is the minuend
    assign x_diff = (morton_x(
        x_pixel
    ) > morton_x(
        ref_pixel
    )) ? SLOPE_W'(x_value) - SLOPE_W'(ref_value) : SLOPE_W'(ref_value) - SLOPE_W'(x_value);
    assign y_diff = (morton_y(
        y_pixel
    ) > morton_y(
        ref_pixel
    )) ? SLOPE_W'(y_value) - SLOPE_W'(ref_value) : SLOPE_W'(ref_value) - SLOPE_W'(y_value);

    for (genvar set = 0; set < Sets; set++) begin : g_set
      always_ff @(posedge clk) begin
        if (fit_start && fit_set_q == 1'(set)) begin
          gx_q[set][plane] <= (plane == PLANE_WIDE) ? x_diff : x_diff <<< 1;
          gy_q[set][plane] <= (plane == PLANE_WIDE) ? y_diff : y_diff <<< 1;
        end
      end

      wz_codec_plane_tab u_tab (
          .clk             (clk),
          .rst_n           (rst_n),
          .tab_load        (fit_active_q && fit_set_q == 1'(set) && fit_step_q == 4'd0),
          .tab_samples_log2(fit_tile.samples_log2),
          .tab_gx          (gx_q[set][plane]),
          .tab_gy          (gy_q[set][plane]),
          .tab_x           (tab_x[set][plane]),
          .tab_y           (tab_y[set][plane]),
          .tab_s           (tab_s[set][plane]),
          .tab_done        (tab_done[set][plane])
      );

      always_ff @(posedge clk) begin
        if (fit_active_q && fit_set_q == 1'(set) && fit_step_q == FitBaseHigh) begin
          base_q[set][plane] <= {
            fit_save_q[plane][EVAL_W-1:HALF_W] + fit_carry_q[plane][EVAL_W-1:HALF_W] +
                                 (EVAL_W - HALF_W)'(fit_low_carry_q[plane]),
            fit_low_q[plane]
          };
        end
        if (fit_active_q && fit_set_q == 1'(set) && fit_step_q == FitUsable) begin
          usable_q[set][plane] <= fits_signed(base_q[set][plane], base_w(fit_tile.format)) &&
              fits_signed(EVAL_W'(signed'(gx_q[set][plane])), slope_w(fit_tile.format)) &&
              fits_signed(EVAL_W'(signed'(gy_q[set][plane])), slope_w(fit_tile.format));
        end
      end
    end

    // Base puts the reference sample at 64 * value + 32 before the floor. The three
    // table terms are subtracted as inverted words, and their +3 rides in a constant word
    // and the free low bit of the carry word.
    always_comb begin
      eval_t s1;
      eval_t c1;
      eval_t s2;
      eval_t c2;
      {s1, c1} = carry_save(
        (EVAL_W'(ref_value) <<< FRAC_W) | EVAL_W'(32),
        ~tab_x[fit_set_q][plane][morton_x(
          ref_pixel
        )],
        ~tab_y[fit_set_q][plane][morton_y(
          ref_pixel)]
      );
      {s2, c2} = carry_save(s1, c1, ~tab_s[fit_set_q][plane][0]);
      {fit_save, fit_carry} = carry_save(s2, c2, EVAL_W'(2));
    end

    // The 44-bit add takes two steps, low half first
    assign fit_low = (HALF_W + 1)'(fit_save_q[plane][HALF_W-1:0]) +
        (HALF_W + 1)'(fit_carry_q[plane][HALF_W-1:0]);

    always_ff @(posedge clk) begin
      if (fit_active_q && fit_step_q == FitSums) begin
        fit_save_q[plane]  <= fit_save;
        fit_carry_q[plane] <= fit_carry | EVAL_W'(1);
      end
      if (fit_active_q && fit_step_q == FitBaseLow) begin
        fit_low_q[plane]       <= fit_low[HALF_W-1:0];
        fit_low_carry_q[plane] <= fit_low[HALF_W];
      end
    end
  end

  // ===========================================================================
  // Fit side: lane offsets
  // ===========================================================================

  // A lane's offset is the part of the plane sum that depends on the lane alone: the
  // pixel bits below the beat's first pixel and the sample slot. The beat's own part is
  // added once per beat on the scan side.
  logic                                                  group_valid_q      [2];
  logic  [       1:0]                                    group_index_q      [2];
  logic                                                  group_set_q        [2];
  eval_t [PLANES-1:0][GroupLanes-1:0]                    group_save_q;
  eval_t [PLANES-1:0][GroupLanes-1:0]                    group_carry_q;
  logic  [PLANES-1:0][GroupLanes-1:0][       HALF_W-1:0] group_low_q;
  logic  [PLANES-1:0][GroupLanes-1:0]                    group_low_carry_q;
  logic  [PLANES-1:0][GroupLanes-1:0][EVAL_W-HALF_W-1:0] group_save_high_q;
  logic  [PLANES-1:0][GroupLanes-1:0][EVAL_W-HALF_W-1:0] group_carry_high_q;
  logic                                                  group_issue;
  logic  [       1:0]                                    group_issue_index;

  assign group_issue = fit_active_q && fit_step_q >= FitSums && fit_step_q < FitSums + 4'(Groups);
  assign group_issue_index = 2'(fit_step_q - FitSums);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= '{default: 1'b0};
    end else begin
      group_valid_q[0] <= group_issue;
      group_valid_q[1] <= group_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (group_issue) begin
      group_index_q[0] <= group_issue_index;
      group_set_q[0]   <= fit_set_q;
    end
    if (group_valid_q[0]) begin
      group_index_q[1] <= group_index_q[0];
      group_set_q[1]   <= group_set_q[0];
    end
  end

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_group_plane
    for (genvar i = 0; i < GroupLanes; i++) begin : g_group_lane
      logic [     3:0] lane;
      logic [     5:0] pixel_low;
      logic [     2:0] slot;
      logic [HALF_W:0] low;

      assign lane = {group_issue_index, 2'(i)};
      assign pixel_low = is_d16(
          fit_tile.format
      ) ? 6'(lane >> fit_tile.samples_log2) : 6'(lane[2:0] >> fit_tile.samples_log2);
      assign slot = sample_slot(lane[2:0], fit_tile.samples_log2);

      always_ff @(posedge clk) begin
        if (group_issue) begin
          {group_save_q[plane][i], group_carry_q[plane][i]} <= carry_save(
              tab_x[fit_set_q][plane][morton_x(
                  pixel_low
              )],
              tab_y[fit_set_q][plane][morton_y(
                  pixel_low
              )],
              tab_s[fit_set_q][plane][slot]
          );
        end
      end

      // The 44-bit add takes two steps, low half first
      assign low = (HALF_W + 1)'(group_save_q[plane][i][HALF_W-1:0]) +
          (HALF_W + 1)'(group_carry_q[plane][i][HALF_W-1:0]);

      always_ff @(posedge clk) begin
        if (group_valid_q[0]) begin
          group_low_q[plane][i]        <= low[HALF_W-1:0];
          group_low_carry_q[plane][i]  <= low[HALF_W];
          group_save_high_q[plane][i]  <= group_save_q[plane][i][EVAL_W-1:HALF_W];
          group_carry_high_q[plane][i] <= group_carry_q[plane][i][EVAL_W-1:HALF_W];
        end
      end
    end
  end

  // ===========================================================================
  // Scan side: control
  // ===========================================================================

  logic                                   scan_active_q;
  logic                                   scan_set_q;
  logic               [   ENC_SLOT_W-1:0] scan_slot_q;
  logic               [CODEC_BEATS_W-1:0] read_beat_q;
  logic                                   scan_start;
  logic                                   scan_read;
  logic                                   read_last;
  /* verilator lint_off UNUSEDSIGNAL */  // the enable was used by the fit
  wz_codec_enc_tile_t                     scan_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scan_tile  = slot_tile[scan_slot_q];
  assign scan_start = !scan_active_q && set_ready_q[scan_set_q] && !set_scanned_q[scan_set_q];
  assign scan_read  = scan_active_q;
  assign read_last  = read_beat_q == depth_beats(scan_tile.format, scan_tile.samples_log2) - 1'b1;

  // A skipped tile is marked scanned without a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_set_q    <= 1'b0;
      scan_slot_q   <= '0;
      read_beat_q   <= '0;
    end else begin
      if (scan_start && !set_skip_q[scan_set_q]) begin
        scan_active_q <= 1'b1;
        read_beat_q   <= '0;
      end else if (scan_read) begin
        read_beat_q <= read_beat_q + 1'b1;
      end
      if ((scan_start && set_skip_q[scan_set_q]) || (scan_read && read_last)) begin
        scan_active_q <= 1'b0;
        scan_set_q    <= !scan_set_q;
        scan_slot_q   <= next_enc_slot(scan_slot_q);
      end
    end
  end

  // ===========================================================================
  // Scan side: buffer read and correction
  // ===========================================================================

  logic [    ENC_SLOTS-1:0][AXI_DATA_W-1:0] slot_rdata;
  logic [    ENC_SLOTS-1:0]                 slot_single;
  logic [    ENC_SLOTS-1:0]                 slot_double;
  logic [   AXI_DATA_W-1:0]                 raw_rdata;
  logic                                     raw_double;
  logic                                     raw_single;
  logic                                     side_single;
  logic                                     raw_read;
  logic [   ENC_SLOT_W-1:0]                 raw_slot;
  // The buffer address takes only the beat bits that a slot of this build needs
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CODEC_BEATS_W-1:0]                 raw_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     raw_release;
  logic [   ENC_SLOT_W-1:0]                 raw_release_slot;
  logic [   ENC_SLOT_W-1:0]                 scan_read_slot_q;

  // One buffer per slot, so filling, scanning and raw write-back run side by side
  for (genvar slot = 0; slot < ENC_SLOTS; slot++) begin : g_slot
    logic scan_here;
    logic raw_here;

    assign scan_here = scan_read && scan_slot_q == ENC_SLOT_W'(slot);
    assign raw_here  = raw_read && raw_slot == ENC_SLOT_W'(slot);

    wz_codec_buf #(
        .DEPTH(SlotBeats)
    ) u_buf (
        .clk(clk),
        .buf_write (in_write && in_write_slot == ENC_SLOT_W'(slot) && in_write_beat < CODEC_BEATS_W'(SlotBeats)),
        .buf_waddr(BufAddrW'(in_write_beat)),
        .buf_wdata(in_write_data),
        .buf_read(scan_here || raw_here),
        .buf_raddr(raw_here ? BufAddrW'(raw_beat) : BufAddrW'(read_beat_q)),
        .buf_rdata(slot_rdata[slot]),
        .buf_single(slot_single[slot]),
        .buf_double(slot_double[slot])
    );
  end

  // The output side takes the next tile after its last read, so the read data is
  // selected by the slot that was read rather than by the current job
  logic [ENC_SLOT_W-1:0] raw_read_slot_q;

  always_ff @(posedge clk) begin
    if (raw_read) begin
      raw_read_slot_q <= raw_slot;
    end
  end

  assign raw_rdata  = slot_rdata[raw_read_slot_q];
  assign raw_double = slot_double[raw_read_slot_q];
  assign raw_single = slot_single[raw_read_slot_q];

  // Stage valid bits: p1 buffer read, p2 corrected, p3 carry-save sums, p4 low half,
  // p5 residual, p6 fields
  logic      [           6:1] pipe_valid_q;
  logic      [           6:2] pipe_error_q;
  scan_tag_t [           6:1] pipe_tag_q;
  logic      [AXI_DATA_W-1:0] pipe_data_q;
  logic                       scan_corrected;
  scan_tag_t                  read_tag;

  assign read_tag.format       = scan_tile.format;
  assign read_tag.samples_log2 = scan_tile.samples_log2;
  assign read_tag.set          = scan_set_q;
  assign read_tag.last         = read_last;
  assign read_tag.beat         = read_beat_q;
  assign scan_corrected        = pipe_valid_q[1] && slot_single[scan_read_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q              <= '0;
      codec_cache_enc_corrected <= '0;
    end else begin
      pipe_valid_q              <= {pipe_valid_q[5:1], scan_read};
      codec_cache_enc_corrected <= 2'(scan_corrected) + 2'(side_single);
    end
  end

  always_ff @(posedge clk) begin
    if (scan_read) begin
      pipe_tag_q[1]    <= read_tag;
      scan_read_slot_q <= scan_slot_q;
    end
    if (pipe_valid_q[1]) begin
      pipe_tag_q[2]   <= pipe_tag_q[1];
      pipe_data_q     <= slot_rdata[scan_read_slot_q];
      pipe_error_q[2] <= slot_double[scan_read_slot_q];
    end
    for (int unsigned stage = 3; stage <= 6; stage++) begin
      if (pipe_valid_q[stage-1]) begin
        pipe_tag_q[stage]   <= pipe_tag_q[stage-1];
        pipe_error_q[stage] <= pipe_error_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Scan side: beat sums
  // ===========================================================================

  // Base and the table terms of the beat's first pixel, once per beat and plane
  eval_t [PLANES-1:0] beat_save_q;
  eval_t [PLANES-1:0] beat_carry_q;
  logic  [       5:0] beat_pixel;

  assign beat_pixel = is_d16(
      pipe_tag_q[1].format
  ) ? 6'((SAMPLE_IDX_W'(pipe_tag_q[1].beat) << 4) >> pipe_tag_q[1].samples_log2) :
      6'((SAMPLE_IDX_W'(pipe_tag_q[1].beat) << 3) >> pipe_tag_q[1].samples_log2);

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_beat
    always_ff @(posedge clk) begin
      if (pipe_valid_q[1]) begin
        {beat_save_q[plane], beat_carry_q[plane]} <= carry_save(
            base_q[pipe_tag_q[1].set][plane],
            tab_x[pipe_tag_q[1].set][plane][morton_x(
                beat_pixel
            )],
            tab_y[pipe_tag_q[1].set][plane][morton_y(
                beat_pixel)]
        );
      end
    end
  end

  // ===========================================================================
  // Scan side: plane evaluation per lane
  // ===========================================================================

  logic                    fit_q     [      PLANES] [SAMPLE_LANES];
  logic [   W32_RES41-1:0] field41_q [SAMPLE_LANES];
  logic [     W32_RES21:0] field21a_q[SAMPLE_LANES];
  logic [     W32_RES21:0] field21b_q[SAMPLE_LANES];
  logic [SAMPLE_LANES-1:0] lane_on_q;

  for (genvar lane = 0; lane < SAMPLE_LANES; lane++) begin : g_lane
    logic                                     set;
    logic                                     tl_fits;
    logic                                     tr_fits;
    logic  [W32_RES41-1:0]                    negated41;
    logic  [W32_RES21-1:0]                    negated21a;
    logic  [W32_RES21-1:0]                    negated21b;
    eval_t                                    stored;
    eval_t [   PLANES-1:0]                    save_q;
    eval_t [   PLANES-1:0]                    carry_q;
    logic  [   PLANES-1:0][       HALF_W-1:0] low_q;
    logic  [   PLANES-1:0]                    low_carry_q;
    logic  [   PLANES-1:0][EVAL_W-HALF_W-1:0] save_high_q;
    logic  [   PLANES-1:0][EVAL_W-HALF_W-1:0] carry_high_q;
    res_t  [   PLANES-1:0]                    diff_q;

    assign set    = pipe_tag_q[2].set;
    assign stored = ~(EVAL_W'(lane_depth(pipe_tag_q[2].format, pipe_data_q, 4'(lane))) <<< FRAC_W);

    for (genvar plane = 0; plane < PLANES; plane++) begin : g_eval
      eval_t save;
      eval_t carry;
      logic [HALF_W:0] low;
      eval_t lane_off_q[Sets];

      // Offset of this lane, written by the fit's last group stage
      for (genvar set_index = 0; set_index < Sets; set_index++) begin : g_off
        always_ff @(posedge clk) begin
          if (group_valid_q[1] && group_set_q[1] == 1'(set_index) &&
              group_index_q[1] == 2'(lane / GroupLanes)) begin
            lane_off_q[set_index] <= {
              group_save_high_q[plane][lane%GroupLanes] + group_carry_high_q[plane][lane%GroupLanes] +
                  (EVAL_W - HALF_W)'(group_low_carry_q[plane][lane%GroupLanes]),
              group_low_q[plane][lane%GroupLanes]
            };
          end
        end
      end

      // Beat sum (two words), lane offset and the negated stored value reduced to two words.
      // The negation's +1 rides in the free low bit of the shifted carry word.
      always_comb begin
        eval_t s1;
        eval_t c1;
        {s1, c1} = carry_save(beat_save_q[plane], beat_carry_q[plane], lane_off_q[set]);
        {save, carry} = carry_save(s1, c1, stored);
      end

      always_ff @(posedge clk) begin
        if (pipe_valid_q[2]) begin
          save_q[plane]  <= save;
          carry_q[plane] <= carry | EVAL_W'(1);
        end
      end

      // The 44-bit add takes two stages, low half first
      assign low = (HALF_W + 1)'(save_q[plane][HALF_W-1:0]) +
          (HALF_W + 1)'(carry_q[plane][HALF_W-1:0]);

      always_ff @(posedge clk) begin
        if (pipe_valid_q[3]) begin
          low_q[plane]        <= low[HALF_W-1:0];
          low_carry_q[plane]  <= low[HALF_W];
          save_high_q[plane]  <= save_q[plane][EVAL_W-1:HALF_W];
          carry_high_q[plane] <= carry_q[plane][EVAL_W-1:HALF_W];
        end
      end

      // Predicted minus stored value, floored: the residual negated
      always_ff @(posedge clk) begin
        if (pipe_valid_q[4]) begin
          diff_q[plane] <= RES_W'(signed'({save_high_q[plane] + carry_high_q[plane] +
                                                 (EVAL_W - HALF_W)'(low_carry_q[plane]),
                                                 low_q[plane]}) >>> FRAC_W);
        end
      end

      always_ff @(posedge clk) begin
        if (pipe_valid_q[5]) begin
          if (plane == PLANE_WIDE) begin
            fit_q[plane][lane] <=
                fits_residual(EVAL_W'(diff_q[plane]), res41_w(pipe_tag_q[5].format));
          end else begin
            fit_q[plane][lane] <=
                fits_residual(EVAL_W'(diff_q[plane]), res21_w(pipe_tag_q[5].format));
          end
        end
      end
    end

    // Fields of every candidate format, kept until the choice is made
    assign tl_fits = fits_residual(EVAL_W'(diff_q[PLANE_TL]), res21_w(pipe_tag_q[5].format));
    assign tr_fits = fits_residual(EVAL_W'(diff_q[PLANE_TR]), res21_w(pipe_tag_q[5].format));
    assign negated41 = W32_RES41'(-diff_q[PLANE_WIDE]);
    assign negated21a = W32_RES21'(tl_fits ? -diff_q[PLANE_TL] : -diff_q[PLANE_BR]);
    assign negated21b = W32_RES21'(tr_fits ? -diff_q[PLANE_TR] : -diff_q[PLANE_BL]);

    always_ff @(posedge clk) begin
      if (pipe_valid_q[5]) begin
        field41_q[lane]  <= negated41;
        field21a_q[lane] <= {negated21a, !tl_fits};
        field21b_q[lane] <= {negated21b, !tr_fits};
        lane_on_q[lane]  <= is_d16(pipe_tag_q[5].format) || lane < WORD_LANES;
      end
    end
  end

  // ===========================================================================
  // Scan side: verdicts and held fields
  // ===========================================================================

  logic      [     Sets-1:0] ok41_q;
  logic      [     Sets-1:0] ok_pair_a_q;
  logic      [     Sets-1:0] ok_pair_b_q;
  logic      [     Sets-1:0] scan_error_q;
  logic                      beat_ok41;
  logic                      beat_ok_pair_a;
  logic                      beat_ok_pair_b;
  logic      [SLICE41_W-1:0] slice41;
  logic      [SLICE21_W-1:0] slice21a;
  logic      [SLICE21_W-1:0] slice21b;
  /* verilator lint_off UNUSEDSIGNAL */  // the sample count is not needed past the residual
  scan_tag_t                 out_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_tag = pipe_tag_q[6];

  always_comb begin
    beat_ok41      = 1'b1;
    beat_ok_pair_a = 1'b1;
    beat_ok_pair_b = 1'b1;
    slice41        = '0;
    slice21a       = '0;
    slice21b       = '0;
    for (int unsigned j = 0; j < SAMPLE_LANES; j++) begin
      if (lane_on_q[j]) begin
        beat_ok41 &= fit_q[PLANE_WIDE][j];
        beat_ok_pair_a &= fit_q[PLANE_TL][j] || fit_q[PLANE_BR][j];
        beat_ok_pair_b &= fit_q[PLANE_TR][j] || fit_q[PLANE_BL][j];
      end
      if (is_d16(out_tag.format)) begin
        slice41[D16_RES41*j+:D16_RES41] = field41_q[j][D16_RES41-1:0];
        slice21a[(D16_RES21+1)*j+:D16_RES21+1] = field21a_q[j][D16_RES21:0];
        slice21b[(D16_RES21+1)*j+:D16_RES21+1] = field21b_q[j][D16_RES21:0];
      end else if (j < WORD_LANES) begin
        slice41[W32_RES41*j+:W32_RES41] = field41_q[j];
        slice21a[(W32_RES21+1)*j+:W32_RES21+1] = field21a_q[j];
        slice21b[(W32_RES21+1)*j+:W32_RES21+1] = field21b_q[j];
      end
    end
  end

  // Verdicts start at the set's first beat
  always_ff @(posedge clk) begin
    if (pipe_valid_q[6]) begin
      ok41_q[out_tag.set] <= (out_tag.beat == '0 || ok41_q[out_tag.set]) && beat_ok41;
      ok_pair_a_q[out_tag.set]  <= (out_tag.beat == '0 || ok_pair_a_q[out_tag.set]) && beat_ok_pair_a;
      ok_pair_b_q[out_tag.set]  <= (out_tag.beat == '0 || ok_pair_b_q[out_tag.set]) && beat_ok_pair_b;
      scan_error_q[out_tag.set] <= (out_tag.beat != '0 && scan_error_q[out_tag.set]) || pipe_error_q[6];
    end
  end

  // ===========================================================================
  // Format choice, header and range
  // ===========================================================================

  logic                                decide_set_q;
  logic               [ENC_SLOT_W-1:0] decide_slot_q;
  logic                                decide_ready;
  logic                                decide_skip;
  /* verilator lint_off UNUSEDSIGNAL */  // the enable was used by the fit
  wz_codec_enc_tile_t                  decide_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_tile_state_e                      decide_state;
  logic                                decide_pair_b;
  logic               [HIZ_CODE_W-1:0] min_code;
  logic               [HIZ_CODE_W-1:0] max_code;
  wz_codec_plane_t                     plane_param   [PLANES];
  logic                                job_valid;
  logic                                job_ready;
  wz_codec_enc_job_t                   job;

  assign decide_tile = slot_tile[decide_slot_q];
  assign decide_skip = set_skip_q[decide_set_q];
  assign decide_ready = set_scanned_q[decide_set_q] && (decide_skip || set_done_q[decide_set_q]);
  assign job_valid = decide_ready && job_ready;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_param
    assign plane_param[plane].base = BASE_W'(base_q[decide_set_q][plane]);
    assign plane_param[plane].gx   = gx_q[decide_set_q][plane];
    assign plane_param[plane].gy   = gy_q[decide_set_q][plane];
  end

  always_comb begin
    decide_state  = TSTATE_RAW;
    decide_pair_b = 1'b0;
    if (!decide_skip) begin
      if (ok41_q[decide_set_q] && usable_q[decide_set_q][PLANE_WIDE]) begin
        decide_state = TSTATE_C41;
      end else if (ok_pair_a_q[decide_set_q] && usable_q[decide_set_q][PLANE_TL] &&
                   usable_q[decide_set_q][PLANE_BR]) begin
        decide_state = TSTATE_C21;
      end else if (ok_pair_b_q[decide_set_q] && usable_q[decide_set_q][PLANE_TR] &&
                   usable_q[decide_set_q][PLANE_BL]) begin
        decide_state  = TSTATE_C21;
        decide_pair_b = 1'b1;
      end
    end
  end

  assign min_code = hiz_floor_code(depth_value_key(decide_tile.format, slot_min[decide_slot_q]));
  assign max_code = hiz_ceil_code(depth_value_key(decide_tile.format, slot_max[decide_slot_q]));

  always_comb begin
    job.info.state = decide_state;
    job.info.beats = block_beats(decide_tile.format, decide_tile.samples_log2, decide_state);
    job.info.range_lo = min_code;
    job.info.range_hi = max_code;
    job.format = decide_tile.format;
    job.samples_log2 = decide_tile.samples_log2;
    job.pair_b = decide_pair_b;
    job.tile_slot = decide_slot_q;
    job.side_slot = decide_set_q;
    job.error = !decide_skip && scan_error_q[decide_set_q];
    if (decide_state == TSTATE_C41) begin
      job.header = header_pack(decide_tile.format, CODE_ONE_PLANE, slot_stencil[decide_slot_q],
                               plane_param[PLANE_WIDE], '0);
    end else if (decide_pair_b) begin
      job.header = header_pack(
        decide_tile.format,
        CODE_TWO_PLANES,
        slot_stencil[decide_slot_q],
        plane_param[PLANE_TR],
        plane_param[PLANE_BL]
      );
    end else begin
      job.header = header_pack(
        decide_tile.format,
        CODE_TWO_PLANES,
        slot_stencil[decide_slot_q],
        plane_param[PLANE_TL],
        plane_param[PLANE_BR]
      );
    end
  end

  // A compressed tile leaves its slot once its fields are held, a raw one after its last beat
  // The output side can free a raw tile's slot in the cycle a compressed one is chosen
  always_comb begin
    slot_release = '0;
    if (job_valid && job.info.state != TSTATE_RAW) begin
      slot_release[decide_slot_q] = 1'b1;
    end
    if (raw_release) begin
      slot_release[raw_release_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_set_q  <= 1'b0;
      decide_slot_q <= '0;
      set_ready_q   <= '0;
      set_skip_q    <= '0;
      set_scanned_q <= '0;
      set_done_q    <= '0;
    end else begin
      if (fit_end) begin
        set_ready_q[fit_set_q] <= 1'b1;
        set_skip_q[fit_set_q]  <= fit_skip && fit_start;
      end
      if (scan_start) begin
        set_scanned_q[scan_set_q] <= 1'b1;
      end
      if (pipe_valid_q[6] && out_tag.last) begin
        set_done_q[out_tag.set] <= 1'b1;
      end
      if (job_valid) begin
        set_ready_q[decide_set_q]   <= 1'b0;
        set_scanned_q[decide_set_q] <= 1'b0;
        set_done_q[decide_set_q]    <= 1'b0;
        decide_set_q                <= !decide_set_q;
        decide_slot_q               <= next_enc_slot(decide_slot_q);
      end
    end
  end

  // ===========================================================================
  // Output side
  // ===========================================================================

  logic out_idle;

  wz_codec_enc_out #(
      .MSAA_MAX(MSAA_MAX)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_valid            (job_valid),
      .job_ready            (job_ready),
      .job                  (job),
      .side_write           (pipe_valid_q[6]),
      .side_write_slot      (out_tag.set),
      .side_write_beat      (out_tag.beat),
      .side_write_data      ({slice21b, slice21a, slice41}),
      .raw_read             (raw_read),
      .raw_slot             (raw_slot),
      .raw_beat             (raw_beat),
      .raw_rdata            (raw_rdata),
      .raw_double           (raw_double),
      .raw_single           (raw_single),
      .raw_release          (raw_release),
      .raw_release_slot     (raw_release_slot),
      .side_single          (side_single),
      .side_busy            (side_busy),
      .side_busy_slot       (side_busy_slot),
      .codec_cache_enc_valid(codec_cache_enc_valid),
      .codec_cache_enc_ready(codec_cache_enc_ready),
      .codec_cache_enc_info (codec_cache_enc_info),
      .codec_cache_enc_beat (codec_cache_enc_beat),
      .out_idle             (out_idle)
  );

  assign codec_enc_idle = in_idle && !fit_active_q && (set_ready_q == '0) && !scan_active_q &&
      (pipe_valid_q == '0) && out_idle;

endmodule
