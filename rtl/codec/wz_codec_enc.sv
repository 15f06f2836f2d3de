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

  localparam int unsigned SlotRows = (10 * MSAA_MAX + XFER_BEATS - 1) / XFER_BEATS;
  localparam int unsigned RowW = $clog2(SlotRows);
  localparam int unsigned HighW = EVAL_W - HALF_W;
  localparam int unsigned ResW = 16;
  localparam int unsigned Stages = 4;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned ChoiceDepth = 6;

  typedef logic [31:0] value_t;
  typedef logic signed [SLOPE_W-1:0] slope_t;

  // Tile context carried down the residual pass with each transfer
  typedef struct packed {
    wz_format_e               format;
    logic [1:0]               samples_log2;
    logic                     first;
    logic                     last;
    logic [CODEC_BEATS_W-1:0] row;
    logic [FIELD_SLOT_W-1:0]  field_slot;
  } scan_tag_t;

  // Tile waiting for its format choice
  typedef struct packed {
    wz_codec_enc_tile_t             tile;
    logic                           skip;
    logic [STENCIL_W-1:0]           stencil;
    logic [PLANES-1:0][SLOPE_W-1:0] gx;
    logic [PLANES-1:0][SLOPE_W-1:0] gy;
    logic [PLANES-1:0][BASE_W-1:0]  base;
    logic [PLANES-1:0]              usable;
    logic [ENC_SLOT_W-1:0]          tile_slot;
    logic [FIELD_SLOT_W-1:0]        field_slot;
  } choice_t;

  typedef struct packed {
    logic ok41;
    logic ok_pair_a;
    logic ok_pair_b;
    logic error;
  } verdict_t;

  // Residual of one lane and plane: floored bits 15:0, and whether the bits above are all
  // zeros or all ones
  typedef struct packed {
    logic [ResW-1:0] value;
    logic            high_zero;
    logic            high_ones;
  } res_t;

  function automatic logic [FIELD_SLOT_W-1:0] next_field_slot(input logic [FIELD_SLOT_W-1:0] slot);
    return (32'(slot) == FIELD_SLOTS - 1) ? '0 : slot + 1'b1;
  endfunction

  // Whether a + b equals k modulo 2^HighW, without a carry chain: every bit's carry in
  // must be the carry that the bit below produces when its sum bit matches
  function automatic logic sum_equals(input logic [HighW-1:0] a, input logic [HighW-1:0] b, input logic [HighW-1:0] k);
    logic [HighW-2:0] carry_out;
    carry_out = (a[HighW-2:0] & b[HighW-2:0]) | ((a[HighW-2:0] ^ b[HighW-2:0]) & ~k[HighW-2:0]);
    return (a ^ b ^ k) == {carry_out, 1'b0};
  endfunction

  // Residual within the field width, leaving out the most negative code
  function automatic logic res_fits(input res_t res, input int unsigned width);
    logic [ResW-1:0] high_mask;
    high_mask = ~((ResW'(1) << (width - 1)) - 1'b1);
    return (res.high_zero && (res.value & high_mask) == '0) ||
        (res.high_ones && (res.value & high_mask) == high_mask && (res.value & ~high_mask) != '0);
  endfunction

  // ===========================================================================
  // Input side
  // ===========================================================================

  logic              [    ENC_SLOTS-1:0] slot_release;
  logic                                  in_write;
  logic              [   ENC_SLOT_W-1:0] in_write_slot;
  logic              [CODEC_BEATS_W-1:0] in_write_row;
  logic              [       XFER_W-1:0] in_write_data;
  logic                                  rec_push;
  wz_codec_enc_rec_t                     rec_in;
  logic                                  range_push;
  logic              [             63:0] range_in;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic              [    ENC_SLOTS-1:0] slot_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  in_idle;
  logic                                  rec_room;

  wz_codec_enc_in u_in (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cache_codec_enc_valid(cache_codec_enc_valid),
      .cache_codec_enc_ready(cache_codec_enc_ready),
      .cache_codec_enc_tile (cache_codec_enc_tile),
      .cache_codec_enc_lines(cache_codec_enc_lines),
      .enc_slot_release     (slot_release),
      .enc_rec_room         (rec_room),
      .enc_write            (in_write),
      .enc_write_slot       (in_write_slot),
      .enc_write_row        (in_write_row),
      .enc_write_data       (in_write_data),
      .enc_rec_valid        (rec_push),
      .enc_rec              (rec_in),
      .enc_range_valid      (range_push),
      .enc_range            (range_in),
      .enc_slot_full        (slot_full),
      .enc_in_idle          (in_idle)
  );

  // The input waits while the record queue could not take the tile it may end. Every tile
  // in flight holds a slot, so the range queue cannot overflow.
  logic                                       rec_valid;
  logic                                       rec_ready;
  wz_codec_enc_rec_t                          rec;
  logic              [$clog2(RecDepth+1)-1:0] rec_count;

  assign rec_room = 32'(rec_count) + 32'(rec_push) < RecDepth;
  logic                           range_valid;
  logic                           range_pop;
  logic [                   63:0] range_out;
  logic [$clog2(ENC_SLOTS+1)-1:0] range_count;

  // Read by the checker, which requires room for every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           rec_in_ready;
  logic                           range_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wz_fifo #(
      .WIDTH($bits(wz_codec_enc_rec_t)),
      .DEPTH(RecDepth)
  ) u_rec_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rec_push),
      .fifo_in_ready (rec_in_ready),
      .fifo_in_data  (rec_in),
      .fifo_out_valid(rec_valid),
      .fifo_out_ready(rec_ready),
      .fifo_out_data (rec),
      .fifo_count    (rec_count)
  );

  wz_fifo #(
      .WIDTH(64),
      .DEPTH(ENC_SLOTS)
  ) u_range_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (range_push),
      .fifo_in_ready (range_in_ready),
      .fifo_in_data  (range_in),
      .fifo_out_valid(range_valid),
      .fifo_out_ready(range_pop),
      .fifo_out_data (range_out),
      .fifo_count    (range_count)
  );

  // ===========================================================================
  // Fit
  // ===========================================================================

  logic              set_valid;
  logic              set_ready;
  wz_codec_enc_set_t set;
  logic              fit_idle;

  wz_codec_enc_fit u_fit (
      .clk      (clk),
      .rst_n    (rst_n),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec      (rec),
      .set_valid(set_valid),
      .set_ready(set_ready),
      .set      (set),
      .fit_idle (fit_idle)
  );

  // ===========================================================================
  // Residual pass: control
  // ===========================================================================

  logic                           scan_active_q;
  logic       [   ENC_SLOT_W-1:0] scan_slot_q;
  logic       [   ENC_SLOT_W-1:0] read_slot_q;
  logic       [ FIELD_SLOT_W-1:0] field_slot_q;
  logic       [ FIELD_SLOT_W-1:0] read_field_q;
  logic       [CODEC_BEATS_W-1:0] read_row_q;
  logic       [CODEC_BEATS_W-1:0] read_rows_q;
  wz_format_e                     read_format_q;
  logic       [              1:0] read_samples_log2_q;
  logic       [  FIELD_SLOTS-1:0] field_busy_q;
  logic       [  FIELD_SLOTS-1:0] field_release;
  logic                           scan_read;
  logic                           read_first;
  logic                           read_last;
  logic                           scan_free;
  logic                           scan_start;
  logic                           choice_room;

  assign scan_read  = scan_active_q;
  assign read_first = read_row_q == '0;
  assign read_last  = read_row_q == read_rows_q - 1'b1;

  // The next tile starts with the last read of this one. A one-transfer tile still needs
  // the beat register for its lane offsets in the cycle after its read, so the next tile
  // waits that cycle.
  assign scan_free  = !scan_active_q || (read_last && !read_first);
  assign scan_start = scan_free && set_valid && choice_room && (set.skip || !field_busy_q[field_slot_q]);
  assign set_ready  = scan_start;

  // A skipped tile goes straight to the choice without a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_slot_q   <= '0;
      field_slot_q  <= '0;
      read_row_q    <= '0;
    end else begin
      if (scan_read) begin
        read_row_q <= read_row_q + 1'b1;
        if (read_last) begin
          scan_active_q <= 1'b0;
        end
      end
      if (scan_start) begin
        scan_slot_q <= next_enc_slot(scan_slot_q);
        if (!set.skip) begin
          scan_active_q <= 1'b1;
          read_row_q    <= '0;
          field_slot_q  <= next_field_slot(field_slot_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_start && !set.skip) begin
      read_slot_q         <= scan_slot_q;
      read_field_q        <= field_slot_q;
      read_rows_q         <= depth_beats(set.tile.format, set.tile.samples_log2) >> 2;
      read_format_q       <= set.tile.format;
      read_samples_log2_q <= set.tile.samples_log2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_busy_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < FIELD_SLOTS; slot++) begin
        if (scan_start && !set.skip && field_slot_q == FIELD_SLOT_W'(slot)) begin
          field_busy_q[slot] <= 1'b1;
        end else if (field_release[slot]) begin
          field_busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Residual pass: plane registers
  // ===========================================================================

  // The beat register holds the tile being read, the lane register the tile whose
  // transfers reach the lane stage two cycles later
  slope_t [PLANES-1:0]                   beat_gx_q;
  slope_t [PLANES-1:0]                   beat_gy_q;
  eval_t  [PLANES-1:0]                   beat_base_q;
  eval_t  [PLANES-1:0][SAMPLE_LANES-1:0] beat_lane_off_q;
  eval_t  [PLANES-1:0][SAMPLE_LANES-1:0] lane_off_q;

  always_ff @(posedge clk) begin
    if (scan_start && !set.skip) begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        beat_gx_q[plane]       <= set.gx[plane];
        beat_gy_q[plane]       <= set.gy[plane];
        beat_base_q[plane]     <= set.base[plane];
        beat_lane_off_q[plane] <= set.lane_off[plane];
      end
    end
  end

  // ===========================================================================
  // Residual pass: buffer read and beat sums
  // ===========================================================================

  logic      [      Stages:1]                             pipe_valid_q;
  scan_tag_t [      Stages:1]                             pipe_tag_q;
  logic      [      Stages:2]                             pipe_error_q;
  logic      [ENC_SLOT_W-1:0]                             pipe_slot_q;
  logic      [    XFER_W-1:0]                             pipe_data_q;
  eval_t     [           2:1][XFER_BEATS-1:0][PLANES-1:0] beat_save_q;
  eval_t     [           2:1][XFER_BEATS-1:0][PLANES-1:0] beat_carry_q;
  scan_tag_t                                              read_tag;
  logic      [ ENC_SLOTS-1:0][    XFER_W-1:0]             slot_rdata;
  logic      [ ENC_SLOTS-1:0]                             slot_single;
  logic      [ ENC_SLOTS-1:0]                             slot_double;
  logic                                                   scan_corrected;
  logic                                                   side_single;

  assign read_tag.format       = read_format_q;
  assign read_tag.samples_log2 = read_samples_log2_q;
  assign read_tag.first        = read_first;
  assign read_tag.last         = read_last;
  assign read_tag.row          = read_row_q;
  assign read_tag.field_slot   = read_field_q;
  assign scan_corrected        = pipe_valid_q[1] && slot_single[pipe_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q              <= '0;
      codec_cache_enc_corrected <= '0;
    end else begin
      pipe_valid_q              <= {pipe_valid_q[Stages-1:1], scan_read};
      codec_cache_enc_corrected <= 2'(scan_corrected) + 2'(side_single);
    end
  end

  // Base and the table terms of each beat's first pixel, summed in the read cycle
  for (genvar beat = 0; beat < XFER_BEATS; beat++) begin : g_beat
    logic [CODEC_BEATS_W-1:0] index;
    logic [              5:0] pixel;
    logic [              2:0] x;
    logic [              2:0] y;

    assign index = {read_row_q[CODEC_BEATS_W-3:0], 2'(beat)};
    assign pixel = is_d16(
        read_format_q
    ) ? 6'((SAMPLE_IDX_W'(index) << 4) >> read_samples_log2_q) : 6'((SAMPLE_IDX_W'(index) << 3) >> read_samples_log2_q);
    assign x = morton_x(pixel);
    assign y = morton_y(pixel);

    for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
      always_ff @(posedge clk) begin
        if (scan_read) begin
          eval_t s1;
          eval_t c1;
          eval_t s2;
          eval_t c2;
          eval_t s3;
          eval_t c3;
          eval_t s4;
          eval_t c4;
          {s1, c1} = carry_save(beat_base_q[plane], x[0] ? EVAL_W'(beat_gx_q[plane]) <<< 4 : '0,
                                x[1] ? EVAL_W'(beat_gx_q[plane]) <<< 5 : '0);
          {s2, c2} = carry_save(
            x[2] ? EVAL_W'(beat_gx_q[plane]) <<< 6 : '0,
            y[0] ? EVAL_W'(beat_gy_q[plane]) <<< 4 : '0,
            y[1] ? EVAL_W'(beat_gy_q[plane]) <<< 5 : '0
          );
          {s3, c3} = carry_save(s1, c1, s2);
          {s4, c4} = carry_save(s3, c3, c2);
          {beat_save_q[1][beat][plane], beat_carry_q[1][beat][plane]} <= carry_save(
              s4, c4, y[2] ? EVAL_W'(beat_gy_q[plane]) <<< 6 : '0
          );
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_read) begin
      pipe_tag_q[1] <= read_tag;
      pipe_slot_q   <= read_slot_q;
    end
    if (pipe_valid_q[1]) begin
      pipe_tag_q[2]   <= pipe_tag_q[1];
      pipe_data_q     <= slot_rdata[pipe_slot_q];
      pipe_error_q[2] <= slot_double[pipe_slot_q];
      beat_save_q[2]  <= beat_save_q[1];
      beat_carry_q[2] <= beat_carry_q[1];
    end
    if (pipe_valid_q[1] && pipe_tag_q[1].first) begin
      lane_off_q <= beat_lane_off_q;
    end
    for (int unsigned stage = 3; stage <= Stages; stage++) begin
      if (pipe_valid_q[stage-1]) begin
        pipe_tag_q[stage]   <= pipe_tag_q[stage-1];
        pipe_error_q[stage] <= pipe_error_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Residual pass: 64 lanes
  // ===========================================================================

  res_t [XFER_BEATS-1:0][SAMPLE_LANES-1:0][PLANES-1:0] res_q;
  logic [XFER_BEATS-1:0][SAMPLE_LANES-1:0][PLANES-1:0] fit_q;
  logic [XFER_BEATS-1:0][SAMPLE_LANES-1:0][W32_RES41-1:0] field41_q;
  logic [XFER_BEATS-1:0][SAMPLE_LANES-1:0][W32_RES21:0] field21a_q;
  logic [XFER_BEATS-1:0][SAMPLE_LANES-1:0][W32_RES21:0] field21b_q;

  for (genvar beat = 0; beat < XFER_BEATS; beat++) begin : g_scan_beat
    for (genvar lane = 0; lane < SAMPLE_LANES; lane++) begin : g_lane
      eval_t stored;
      logic  tl_fits;
      logic  tr_fits;

      assign stored = ~(EVAL_W'(lane_depth(
          pipe_tag_q[2].format, pipe_data_q[AXI_DATA_W*beat+:AXI_DATA_W], 4'(lane)
      )) <<< FRAC_W);

      // Beat sum (two words), lane offset and the negated stored value reduced to two words
      // and added in the low half. The negation's +1 rides in the free low bit of the carry
      // word. The high half is only compared with all zeros and all ones.
      for (genvar plane = 0; plane < PLANES; plane++) begin : g_plane
        always_ff @(posedge clk) begin
          if (pipe_valid_q[2]) begin
            eval_t s1;
            eval_t c1;
            eval_t save;
            eval_t carry;
            logic [HALF_W:0] low;
            {s1, c1} = carry_save(beat_save_q[2][beat][plane], beat_carry_q[2][beat][plane], lane_off_q[plane][lane]);
            {save, carry} = carry_save(s1, c1, stored);
            carry = carry | EVAL_W'(1);
            low = (HALF_W + 1)'(save[HALF_W-1:0]) + (HALF_W + 1)'(carry[HALF_W-1:0]);
            res_q[beat][lane][plane].value <= low[HALF_W-1:FRAC_W];
            res_q[beat][lane][plane].high_zero <= low[HALF_W] ? sum_equals(
                save[EVAL_W-1:HALF_W], carry[EVAL_W-1:HALF_W], '1
            ) : sum_equals(
                save[EVAL_W-1:HALF_W], carry[EVAL_W-1:HALF_W], '0
            );
            res_q[beat][lane][plane].high_ones <= low[HALF_W] ? sum_equals(
                save[EVAL_W-1:HALF_W], carry[EVAL_W-1:HALF_W], HighW'({HighW{1'b1}} << 1)
            ) : sum_equals(
                save[EVAL_W-1:HALF_W], carry[EVAL_W-1:HALF_W], '1
            );
          end
        end
      end

      // Fields of every candidate format, kept until the choice is made
      assign tl_fits = res_fits(res_q[beat][lane][PLANE_TL], res21_w(pipe_tag_q[3].format));
      assign tr_fits = res_fits(res_q[beat][lane][PLANE_TR], res21_w(pipe_tag_q[3].format));

      always_ff @(posedge clk) begin
        if (pipe_valid_q[3]) begin
          fit_q[beat][lane][PLANE_WIDE] <= res_fits(res_q[beat][lane][PLANE_WIDE], res41_w(pipe_tag_q[3].format));
          fit_q[beat][lane][PLANE_TL] <= tl_fits;
          fit_q[beat][lane][PLANE_TR] <= tr_fits;
          fit_q[beat][lane][PLANE_BL] <= res_fits(res_q[beat][lane][PLANE_BL], res21_w(pipe_tag_q[3].format));
          fit_q[beat][lane][PLANE_BR] <= res_fits(res_q[beat][lane][PLANE_BR], res21_w(pipe_tag_q[3].format));
          field41_q[beat][lane] <= W32_RES41'(-res_q[beat][lane][PLANE_WIDE].value);
          field21a_q[beat][lane] <= {
            W32_RES21'(tl_fits ? -res_q[beat][lane][PLANE_TL].value : -res_q[beat][lane][PLANE_BR].value), !tl_fits
          };
          field21b_q[beat][lane] <= {
            W32_RES21'(tr_fits ? -res_q[beat][lane][PLANE_TR].value : -res_q[beat][lane][PLANE_BL].value), !tr_fits
          };
        end
      end
    end
  end

  // ===========================================================================
  // Residual pass: verdicts and fields
  // ===========================================================================

  logic                                         ok41_q;
  logic                                         ok_pair_a_q;
  logic                                         ok_pair_b_q;
  logic                                         scan_error_q;
  verdict_t                                     verdict_next;
  logic      [XFER_BEATS-1:0][SIDE_FIELD_W-1:0] side_row;
  /* verilator lint_off UNUSEDSIGNAL */  // the sample count is not needed past the residual
  scan_tag_t                                    out_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_tag = pipe_tag_q[Stages];

  always_comb begin
    logic ok41;
    logic ok_pair_a;
    logic ok_pair_b;
    ok41      = 1'b1;
    ok_pair_a = 1'b1;
    ok_pair_b = 1'b1;
    side_row  = '0;
    for (int unsigned k = 0; k < XFER_BEATS; k++) begin
      logic [SLICE41_W-1:0] slice41;
      logic [SLICE21_W-1:0] slice21a;
      logic [SLICE21_W-1:0] slice21b;
      slice41  = '0;
      slice21a = '0;
      slice21b = '0;
      for (int unsigned j = 0; j < SAMPLE_LANES; j++) begin
        if (is_d16(out_tag.format) || j < WORD_LANES) begin
          ok41 &= fit_q[k][j][PLANE_WIDE];
          ok_pair_a &= fit_q[k][j][PLANE_TL] || fit_q[k][j][PLANE_BR];
          ok_pair_b &= fit_q[k][j][PLANE_TR] || fit_q[k][j][PLANE_BL];
        end
        if (is_d16(out_tag.format)) begin
          slice41[D16_RES41*j+:D16_RES41] = field41_q[k][j][D16_RES41-1:0];
          slice21a[(D16_RES21+1)*j+:D16_RES21+1] = field21a_q[k][j][D16_RES21:0];
          slice21b[(D16_RES21+1)*j+:D16_RES21+1] = field21b_q[k][j][D16_RES21:0];
        end else if (j < WORD_LANES) begin
          slice41[W32_RES41*j+:W32_RES41] = field41_q[k][j];
          slice21a[(W32_RES21+1)*j+:W32_RES21+1] = field21a_q[k][j];
          slice21b[(W32_RES21+1)*j+:W32_RES21+1] = field21b_q[k][j];
        end
      end
      side_row[k] = {slice21b, slice21a, slice41};
    end
    verdict_next.ok41      = (out_tag.first || ok41_q) && ok41;
    verdict_next.ok_pair_a = (out_tag.first || ok_pair_a_q) && ok_pair_a;
    verdict_next.ok_pair_b = (out_tag.first || ok_pair_b_q) && ok_pair_b;
    verdict_next.error     = (!out_tag.first && scan_error_q) || pipe_error_q[Stages];
  end

  always_ff @(posedge clk) begin
    if (pipe_valid_q[Stages]) begin
      ok41_q       <= verdict_next.ok41;
      ok_pair_a_q  <= verdict_next.ok_pair_a;
      ok_pair_b_q  <= verdict_next.ok_pair_b;
      scan_error_q <= verdict_next.error;
    end
  end

  logic                                 verdict_valid;
  logic                                 verdict_pop;
  verdict_t                             verdict;
  logic     [$clog2(FIELD_SLOTS+1)-1:0] verdict_count;

  // Every scanned tile holds a field slot until its choice, so the queue cannot overflow
  /* verilator lint_off PINCONNECTEMPTY */
  wz_fifo #(
      .WIDTH($bits(verdict_t)),
      .DEPTH(FIELD_SLOTS)
  ) u_verdict_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (pipe_valid_q[Stages] && out_tag.last),
      .fifo_in_ready (),
      .fifo_in_data  (verdict_next),
      .fifo_out_valid(verdict_valid),
      .fifo_out_ready(verdict_pop),
      .fifo_out_data (verdict),
      .fifo_count    (verdict_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Format choice, header and range
  // ===========================================================================

  choice_t                                       choice_in;
  choice_t                                       choice;
  logic                                          choice_valid;
  logic              [$clog2(ChoiceDepth+1)-1:0] choice_count;
  logic                                          decide_ready;
  wz_tile_state_e                                decide_state;
  logic                                          decide_pair_b;
  logic              [           HIZ_CODE_W-1:0] min_code;
  logic              [           HIZ_CODE_W-1:0] max_code;
  wz_codec_plane_t                               plane_param       [PLANES];
  logic                                          job_valid;
  logic                                          job_ready;
  wz_codec_enc_job_t                             job;
  logic                                          raw_release;
  logic              [           ENC_SLOT_W-1:0] raw_release_slot;
  logic                                          side_release;
  logic              [         FIELD_SLOT_W-1:0] side_release_slot;

  assign choice_in.tile       = set.tile;
  assign choice_in.skip       = set.skip;
  assign choice_in.stencil    = set.stencil;
  assign choice_in.tile_slot  = scan_slot_q;
  assign choice_in.field_slot = field_slot_q;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_choice_in
    assign choice_in.gx[plane] = set.gx[plane];
    assign choice_in.gy[plane] = set.gy[plane];
    assign choice_in.base[plane] = BASE_W'(set.base[plane]);
    assign choice_in.usable[plane] = fits_signed(
        set.base[plane], base_w(set.tile.format)
    ) && fits_signed(
        EVAL_W'(signed'(set.gx[plane])), slope_w(set.tile.format)
    ) && fits_signed(
        EVAL_W'(signed'(set.gy[plane])), slope_w(set.tile.format)
    );
  end

  wz_fifo #(
      .WIDTH($bits(choice_t)),
      .DEPTH(ChoiceDepth)
  ) u_choice_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (scan_start),
      .fifo_in_ready (choice_room),
      .fifo_in_data  (choice_in),
      .fifo_out_valid(choice_valid),
      .fifo_out_ready(job_valid),
      .fifo_out_data (choice),
      .fifo_count    (choice_count)
  );

  assign decide_ready = choice_valid && range_valid && (choice.skip || verdict_valid);
  assign job_valid    = decide_ready && job_ready;
  assign range_pop    = job_valid;
  assign verdict_pop  = job_valid && !choice.skip;

  for (genvar plane = 0; plane < PLANES; plane++) begin : g_param
    assign plane_param[plane].base = choice.base[plane];
    assign plane_param[plane].gx   = choice.gx[plane];
    assign plane_param[plane].gy   = choice.gy[plane];
  end

  always_comb begin
    decide_state  = TSTATE_RAW;
    decide_pair_b = 1'b0;
    if (!choice.skip) begin
      if (verdict.ok41 && choice.usable[PLANE_WIDE]) begin
        decide_state = TSTATE_C41;
      end else if (verdict.ok_pair_a && choice.usable[PLANE_TL] && choice.usable[PLANE_BR]) begin
        decide_state = TSTATE_C21;
      end else if (verdict.ok_pair_b && choice.usable[PLANE_TR] && choice.usable[PLANE_BL]) begin
        decide_state  = TSTATE_C21;
        decide_pair_b = 1'b1;
      end
    end
  end

  assign min_code = hiz_floor_code(depth_value_key(choice.tile.format, range_out[31:0]));
  assign max_code = hiz_ceil_code(depth_value_key(choice.tile.format, range_out[63:32]));

  always_comb begin
    job.info.state = decide_state;
    job.info.beats = block_beats(choice.tile.format, choice.tile.samples_log2, decide_state);
    job.info.range_lo = min_code;
    job.info.range_hi = max_code;
    job.format = choice.tile.format;
    job.samples_log2 = choice.tile.samples_log2;
    job.pair_b = decide_pair_b;
    job.tile_slot = choice.tile_slot;
    job.field_slot = choice.field_slot;
    job.error = !choice.skip && verdict.error;
    if (decide_state == TSTATE_C41) begin
      job.header = header_pack(choice.tile.format, CODE_ONE_PLANE, choice.stencil, plane_param[PLANE_WIDE], '0);
    end else if (decide_pair_b) begin
      job.header = header_pack(choice.tile.format, CODE_TWO_PLANES, choice.stencil, plane_param[PLANE_TR],
                               plane_param[PLANE_BL]);
    end else begin
      job.header = header_pack(choice.tile.format, CODE_TWO_PLANES, choice.stencil, plane_param[PLANE_TL],
                               plane_param[PLANE_BR]);
    end
  end

  // A compressed tile leaves its tile slot at the choice and its field slot after its last
  // read; a raw tile the reverse
  always_comb begin
    slot_release  = '0;
    field_release = '0;
    if (job_valid && decide_state != TSTATE_RAW) begin
      slot_release[choice.tile_slot] = 1'b1;
    end
    if (job_valid && decide_state == TSTATE_RAW && !choice.skip) begin
      field_release[choice.field_slot] = 1'b1;
    end
    if (raw_release) begin
      slot_release[raw_release_slot] = 1'b1;
    end
    if (side_release) begin
      field_release[side_release_slot] = 1'b1;
    end
  end

  // ===========================================================================
  // Tile buffers
  // ===========================================================================

  logic                     raw_read;
  logic [   ENC_SLOT_W-1:0] raw_slot;
  // The buffer address takes only the row bits that a slot of this build needs
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CODEC_BEATS_W-1:0] raw_row;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   ENC_SLOT_W-1:0] raw_read_slot_q;

  // One buffer per slot, so filling, scanning and raw write-back run side by side
  for (genvar slot = 0; slot < ENC_SLOTS; slot++) begin : g_slot
    logic scan_here;
    logic raw_here;

    assign scan_here = scan_read && read_slot_q == ENC_SLOT_W'(slot);
    assign raw_here  = raw_read && raw_slot == ENC_SLOT_W'(slot);

    wz_codec_buf #(
        .DEPTH(SlotRows),
        .WIDTH(XFER_W)
    ) u_buf (
        .clk       (clk),
        .buf_write (in_write && in_write_slot == ENC_SLOT_W'(slot) && in_write_row < CODEC_BEATS_W'(SlotRows)),
        .buf_waddr (RowW'(in_write_row)),
        .buf_wdata (in_write_data),
        .buf_read  (scan_here || raw_here),
        .buf_raddr (raw_here ? RowW'(raw_row) : RowW'(read_row_q)),
        .buf_rdata (slot_rdata[slot]),
        .buf_single(slot_single[slot]),
        .buf_double(slot_double[slot])
    );
  end

  // The output side takes the next tile after its last read, so the read data is
  // selected by the slot that was read rather than by the current job
  always_ff @(posedge clk) begin
    if (raw_read) begin
      raw_read_slot_q <= raw_slot;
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
      .side_write           (pipe_valid_q[Stages]),
      .side_write_slot      (out_tag.field_slot),
      .side_write_row       (out_tag.row),
      .side_write_data      (side_row),
      .raw_read             (raw_read),
      .raw_slot             (raw_slot),
      .raw_row              (raw_row),
      .raw_rdata            (slot_rdata[raw_read_slot_q]),
      .raw_double           (slot_double[raw_read_slot_q]),
      .raw_single           (slot_single[raw_read_slot_q]),
      .raw_release          (raw_release),
      .raw_release_slot     (raw_release_slot),
      .side_release         (side_release),
      .side_release_slot    (side_release_slot),
      .side_single          (side_single),
      .codec_cache_enc_valid(codec_cache_enc_valid),
      .codec_cache_enc_ready(codec_cache_enc_ready),
      .codec_cache_enc_info (codec_cache_enc_info),
      .codec_cache_enc_beat (codec_cache_enc_beat),
      .out_idle             (out_idle)
  );

  assign codec_enc_idle = in_idle && fit_idle && (rec_count == '0) && !scan_active_q &&
      (pipe_valid_q == '0) && (choice_count == '0) && (range_count == '0) && (verdict_count == '0) && out_idle;

endmodule
